// =============================================================================
// jk_pe_transform_checker.sv
// Assertions bound to partition 2
// =============================================================================

`include "jk_defs.vh"

module jk_pe_transform_checker (
    input wire                           clk,
    input wire                           unit_rst_n,
    input wire                           slice_start,
    input wire [                   13:0] slice_ctus,
    input wire [      `JK_BIN_CAP_W-1:0] bin_cap,
    // Handshakes
    input wire                           s_cu_valid,
    input wire                           s_cu_ready,
    input wire [      `JK_CU_DESC_W-1:0] s_cu_data,
    input wire                           m_token_valid,
    input wire                           m_token_ready,
    input wire [        `JK_TOKEN_W-1:0] m_token_data,
    input wire                           request_valid,
    input wire                           request_ready,
    input wire [     `JK_BIN_KIND_W-1:0] request_kind,
    input wire [`JK_CONTEXT_INDEX_W-1:0] request_context,
    input wire [                    2:0] request_count,
    input wire                           result_valid,
    // Internal state
    input wire                           issue_ok,
    input wire                           allowed,
    input wire                           tag_valid,
    input wire                           tag_push_ready,
    input wire [                    2:0] slot_count_reg,
    input wire                           allocate,
    input wire                           ctu_finish,
    input wire [                    2:0] request_bins,
    input wire                           error_valid,
    input wire                           ctu_done_valid
);

  // Checks run once the unit's own reset has been seen, because the unit's
  // reset copy powers up unknown
  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!unit_rst_n) reset_seen_reg <= 1'b1;
  end

  // Disables read this reset as sampled at the edge. A simulator that
  // reads the live net there already sees the unit's reset copy released
  // while the unit's outputs still hold their values from before the reset.
  wire rst_n = unit_rst_n && reset_seen_reg;
  default disable iff (!$sampled(rst_n));

  localparam [2:0] SLOTS = 3'd4;
  localparam [6:0] CONTEXTS = `JK_CONTEXTS_2;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_token_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      m_token_valid && !m_token_ready |=> m_token_valid && $stable(
      m_token_data
  ));

  a_cu_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      s_cu_valid && !s_cu_ready |=> s_cu_valid && $stable(
      s_cu_data
  ));

  // A request may only be withdrawn when the partition halts
  a_request_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      request_valid && !request_ready |=> !issue_ok ||
      (request_valid && $stable(
      request_kind
  ) && $stable(
      request_context
  ) && $stable(
      request_count
  )));

  // ===========================================================================
  // Requests and results
  // ===========================================================================
  a_context_range :
  assert property (@(posedge clk)
      request_valid && (request_kind == `JK_BIN_CONTEXT) |-> request_context < CONTEXTS);

  a_bypass_count :
  assert property (@(posedge clk)
      request_valid && (request_kind == `JK_BIN_BYPASS) |->
      (request_count >= 3'd1) && (request_count <= 3'd4));

  a_tag_room :
  assert property (@(posedge clk) request_valid |-> tag_push_ready);

  a_result_tagged :
  assert property (@(posedge clk) result_valid |-> tag_valid);

  // Bins of the current CTU, counted apart from the design's own count
  reg [20:0] ctu_bins_reg;
  reg [`JK_BIN_CAP_W-1:0] cap_reg;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      ctu_bins_reg <= 21'd0;
      cap_reg      <= bin_cap;
    end else if (ctu_finish) begin
      ctu_bins_reg <= 21'd0;
    end else if (request_valid && request_ready) begin
      ctu_bins_reg <= ctu_bins_reg + {18'd0, request_bins};
    end
  end

  a_cap_respected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      request_valid && request_ready |-> ctu_bins_reg + {18'd0, request_bins} <= {1'b0, cap_reg});

  // ===========================================================================
  // Token slots and TU records
  // ===========================================================================
  a_slot_bound :
  assert property (@(posedge clk) slot_count_reg <= SLOTS);

  a_slot_free :
  assert property (@(posedge clk)
      allocate |-> (slot_count_reg < SLOTS) && allowed);

  wire [1:0] token_kind = m_token_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB];
  wire [1:0] tu_component = m_token_data[`JK_TU_COMPONENT_MSB:`JK_TU_COMPONENT_LSB];
  wire [1:0] tu_size = m_token_data[`JK_TU_SIZE_MSB:`JK_TU_SIZE_LSB];
  wire [5:0] tu_side = 6'd4 << tu_size;
  wire [4:0] tu_last_x = m_token_data[`JK_TU_LAST_X_MSB:`JK_TU_LAST_X_LSB];
  wire [4:0] tu_last_y = m_token_data[`JK_TU_LAST_Y_MSB:`JK_TU_LAST_Y_LSB];

  a_token_kind :
  assert property (@(posedge clk)
      m_token_valid |-> (token_kind == `JK_TOKEN_TU) || (token_kind == `JK_TOKEN_CTU_END));

  a_tu_record :
  assert property (@(posedge clk)
      m_token_valid && (token_kind == `JK_TOKEN_TU) |->
      (m_token_data[`JK_RECORD_TYPE_MSB:`JK_RECORD_TYPE_LSB] == `JK_RECORD_TU) &&
      (tu_component <= `JK_COMPONENT_CR) && ({1'b0, tu_last_x} < tu_side) &&
      ({1'b0, tu_last_y} < tu_side) && (m_token_data[37:0] == 38'd0));

  // ===========================================================================
  // Progress and errors
  // ===========================================================================
  a_finish_allowed :
  assert property (@(posedge clk) ctu_finish |-> allowed);

  reg [13:0] ctus_done_reg;
  reg        error_seen_reg;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      ctus_done_reg  <= 14'd0;
      error_seen_reg <= 1'b0;
    end else begin
      if (ctu_done_valid) ctus_done_reg <= ctus_done_reg + 14'd1;
      if (error_valid) error_seen_reg <= 1'b1;
    end
  end

  a_ctus_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      ctu_done_valid |-> ctus_done_reg < slice_ctus);

  a_one_error :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      error_valid |-> !error_seen_reg);

endmodule

bind jk_pe_transform jk_pe_transform_checker checker_instance (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .slice_start    (slice_start),
    .slice_ctus     (slice_ctus),
    .bin_cap        (bin_cap),
    .s_cu_valid     (s_cu_valid),
    .s_cu_ready     (s_cu_ready),
    .s_cu_data      (s_cu_data),
    .m_token_valid  (m_token_valid),
    .m_token_ready  (m_token_ready),
    .m_token_data   (m_token_data),
    .request_valid  (request_valid),
    .request_ready  (request_ready),
    .request_kind   (request_kind),
    .request_context(request_context),
    .request_count  (request_count),
    .result_valid   (result_valid),
    .issue_ok       (issue_ok),
    .allowed        (allowed),
    .tag_valid      (tag_valid),
    .tag_push_ready (tag_push_ready),
    .slot_count_reg (slot_count),
    .allocate       (allocate),
    .ctu_finish     (ctu_finish),
    .request_bins   (request_bins),
    .error_valid    (error_valid),
    .ctu_done_valid (ctu_done_valid)
);

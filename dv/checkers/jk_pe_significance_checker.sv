// =============================================================================
// jk_pe_significance_checker.sv
// Assertions bound to partition 3
// =============================================================================

`include "jk_defs.vh"

module jk_pe_significance_checker (
    input wire                           clk,
    input wire                           unit_rst_n,
    input wire                           slice_start,
    input wire [                   13:0] slice_ctus,
    input wire [      `JK_BIN_CAP_W-1:0] bin_cap,
    // Handshakes
    input wire                           s_token_valid,
    input wire                           s_token_ready,
    input wire [        `JK_TOKEN_W-1:0] s_token_data,
    input wire                           m_token_valid,
    input wire                           m_token_ready,
    input wire [        `JK_TOKEN_W-1:0] m_token_data,
    input wire                           request_valid,
    input wire                           request_ready,
    input wire [     `JK_BIN_KIND_W-1:0] request_kind,
    input wire [`JK_CONTEXT_INDEX_W-1:0] request_context,
    input wire                           result_valid,
    // Internal state
    input wire                           issue_ok,
    input wire                           allowed,
    input wire                           tag_valid,
    input wire                           tag_push_ready,
    input wire [                    2:0] slot_count_reg,
    input wire                           allocate,
    input wire                           ctu_finish,
    input wire [                    1:0] tu_size_reg,
    input wire [                    5:0] group_reg,
    // State, its copies and the resolved state of the context modeler
    input wire [                    3:0] state_reg,
    input wire                           significance_state_reg,
    input wire                           flag_wait_state_reg,
    input wire [                    3:0] eff_state,
    input wire                           eff_neighbor,
    input wire                           eff_zero,
    input wire                           eff_first,
    input wire [                    3:0] eff_position,
    input wire [`JK_CONTEXT_INDEX_W-1:0] set_base_reg,
    input wire                           tu_chroma_reg,
    input wire [                   15:3] current_map,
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
  localparam [6:0] CONTEXTS = `JK_CONTEXTS_3;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_token_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      m_token_valid && !m_token_ready |=> m_token_valid && $stable(
      m_token_data
  ));

  a_input_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      s_token_valid && !s_token_ready |=> s_token_valid && $stable(
      s_token_data
  ));

  a_request_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      request_valid && !request_ready |=> !issue_ok ||
      (request_valid && $stable(
      request_kind
  ) && $stable(
      request_context
  )));

  // ===========================================================================
  // Requests and results
  // ===========================================================================
  a_context_range :
  assert property (@(posedge clk)
      request_valid && (request_kind == `JK_BIN_CONTEXT) |-> request_context < CONTEXTS);

  // The context formed from the registers is that of the resolved state
  localparam [3:0] STATE_FLAG_WAIT = 4'd4;
  localparam [3:0] STATE_SIGNIFICANCE = 4'd5;

  a_state_copies :
  assert property (@(posedge clk)
      (significance_state_reg == (state_reg == STATE_SIGNIFICANCE)) &&
      (flag_wait_state_reg == (state_reg == STATE_FLAG_WAIT)));

  wire [`JK_CONTEXT_INDEX_W-1:0] resolved_significance;

  jk_pe_significance_template resolved_template (
      .set_base     (set_base_reg),
      .neighbor     (eff_neighbor),
      .group_zero   (eff_zero),
      .first        (eff_first),
      .flag_position(eff_position),
      .group_map    (current_map),
      .flag_context (resolved_significance)
  );

  wire [`JK_CONTEXT_INDEX_W-1:0] resolved_context = (eff_state == STATE_SIGNIFICANCE) ?
      resolved_significance : {5'd0, tu_chroma_reg, eff_neighbor};

  a_context_resolved :
  assert property (@(posedge clk)
      request_valid && (request_kind == `JK_BIN_CONTEXT) |-> request_context == resolved_context);

  a_no_bypass :
  assert property (@(posedge clk)
      request_valid |-> request_kind != `JK_BIN_BYPASS);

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
    end else if (request_valid && request_ready && (request_kind != `JK_BIN_INIT)) begin
      ctu_bins_reg <= ctu_bins_reg + 21'd1;
    end
  end

  a_cap_respected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      request_valid && request_ready && (request_kind != `JK_BIN_INIT) |-> ctu_bins_reg + 21'd1 <= {1'b0, cap_reg});

  // ===========================================================================
  // TU records and groups
  // ===========================================================================
  wire [1:0] in_kind = s_token_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB];
  wire [1:0] in_size = s_token_data[`JK_TU_SIZE_MSB:`JK_TU_SIZE_LSB];
  wire [5:0] in_side = 6'd4 << in_size;
  wire [4:0] in_last_x = s_token_data[`JK_TU_LAST_X_MSB:`JK_TU_LAST_X_LSB];
  wire [4:0] in_last_y = s_token_data[`JK_TU_LAST_Y_MSB:`JK_TU_LAST_Y_LSB];

  a_input_kind :
  assert property (@(posedge clk)
      s_token_valid |-> (in_kind == `JK_TOKEN_TU) || (in_kind == `JK_TOKEN_CTU_END));

  a_input_last_inside :
  assert property (@(posedge clk)
      s_token_valid && (in_kind == `JK_TOKEN_TU) |->
      ({1'b0, in_last_x} < in_side) && ({1'b0, in_last_y} < in_side));

  // The current group lies in the TU
  wire [6:0] group_count = 7'd1 << {tu_size_reg, 1'b0};
  a_group_inside :
  assert property (@(posedge clk)
      request_valid && (request_kind == `JK_BIN_CONTEXT) |-> {1'b0, group_reg} < group_count);

  // Every group token lies below the group count of the TU passed before it
  wire [1:0] out_kind = m_token_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB];
  wire [5:0] out_group = m_token_data[`JK_GROUP_INDEX_MSB:`JK_GROUP_INDEX_LSB];
  wire [15:0] out_map = m_token_data[`JK_GROUP_MAP_MSB:`JK_GROUP_MAP_LSB];
  reg [6:0] out_group_count_reg;
  reg [5:0] out_previous_group_reg;
  reg out_first_reg;
  reg out_in_tu_reg;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      out_group_count_reg    <= 7'd0;
      out_previous_group_reg <= 6'd0;
      out_first_reg          <= 1'b0;
      out_in_tu_reg          <= 1'b0;
    end else if (m_token_valid && m_token_ready) begin
      if (out_kind == `JK_TOKEN_TU) begin
        out_group_count_reg <= 7'd1 << {m_token_data[`JK_TU_SIZE_MSB:`JK_TU_SIZE_LSB], 1'b0};
        out_first_reg <= 1'b1;
        out_in_tu_reg <= 1'b1;
      end else if (out_kind == `JK_TOKEN_GROUP) begin
        out_previous_group_reg <= out_group;
        out_first_reg <= 1'b0;
        out_in_tu_reg <= out_group != 6'd0;
      end
    end
  end

  a_group_token :
  assert property (@(posedge clk)
      m_token_valid && (out_kind == `JK_TOKEN_GROUP) |->
      out_in_tu_reg && ({1'b0, out_group} < out_group_count_reg) &&
      (out_first_reg || (out_group < out_previous_group_reg)) &&
      (m_token_data[63:22] == 42'd0));

  // Only group 0 may carry an empty map
  a_group_nonempty :
  assert property (@(posedge clk)
      m_token_valid && (out_kind == `JK_TOKEN_GROUP) && (out_group != 6'd0) |->
      out_map != 16'd0);

  a_tu_closed :
  assert property (@(posedge clk)
      m_token_valid && (out_kind != `JK_TOKEN_GROUP) |-> !out_in_tu_reg);

  // ===========================================================================
  // Token slots and progress
  // ===========================================================================
  a_slot_bound :
  assert property (@(posedge clk) slot_count_reg <= SLOTS);

  a_slot_free :
  assert property (@(posedge clk)
      allocate |-> (slot_count_reg < SLOTS) && allowed);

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

bind jk_pe_significance jk_pe_significance_checker checker_instance (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .slice_start    (slice_start),
    .slice_ctus     (slice_ctus),
    .bin_cap        (bin_cap),
    .s_token_valid  (s_token_valid),
    .s_token_ready  (s_token_ready),
    .s_token_data   (s_token_data),
    .m_token_valid  (m_token_valid),
    .m_token_ready  (m_token_ready),
    .m_token_data   (m_token_data),
    .request_valid  (request_valid),
    .request_ready  (request_ready),
    .request_kind   (request_kind),
    .request_context(request_context),
    .result_valid   (result_valid),
    .issue_ok       (issue_ok),
    .allowed        (allowed),
    .tag_valid      (tag_valid),
    .tag_push_ready (tag_push_ready),
    .slot_count_reg (slot_count),
    .allocate       (allocate),
    .ctu_finish     (ctu_finish),
    .tu_size_reg    (tu_size_reg),
    .group_reg      (group_reg),
    .state_reg      (state_reg),
    .significance_state_reg(significance_state_reg),
    .flag_wait_state_reg(flag_wait_state_reg),
    .eff_state      (eff_state),
    .eff_neighbor   (eff_neighbor),
    .eff_zero       (eff_zero),
    .eff_first      (eff_first),
    .eff_position   (eff_position),
    .set_base_reg   (set_base_reg),
    .tu_chroma_reg  (tu_chroma_reg),
    .current_map    (current_map),
    .error_valid    (error_valid),
    .ctu_done_valid (ctu_done_valid)
);

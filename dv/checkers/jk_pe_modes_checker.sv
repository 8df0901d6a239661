// =============================================================================
// jk_pe_modes_checker.sv
// Assertions bound to the tree and modes partition
// =============================================================================

`include "jk_defs.vh"

module jk_pe_modes_checker #(
    parameter int UnitFifoDepth = 4
) (
    input logic                     clk,
    input logic                     unit_rst_n,
    input logic                     slice_start,
    // Data ports
    input logic                     s_above_valid,
    input logic                     s_above_ready,
    input logic [             63:0] s_above_data,
    input logic                     m_below_valid,
    input logic                     m_below_ready,
    input logic [             63:0] m_below_data,
    input logic                     m_cu_valid,
    input logic                     m_cu_ready,
    input logic [`JK_CU_DESC_W-1:0] m_cu_data,
    // Reports
    input logic                     error_valid,
    input logic                     ctu_done_valid,
    input logic                     slice_done,
    // Internals
    input logic                     request_valid,
    input logic                     request_ready,
    input logic [              1:0] request_kind,
    input logic                     result_valid,
    input logic                     unit_done,
    input logic                     unit_push_ready,
    input logic [`JK_CU_DESC_W-1:0] unit_data,
    input logic [              2:0] unit_credit,
    input logic [              2:0] unit_fifo_count,
    input logic [              3:0] width_left,
    input logic [              3:0] height_left,
    input logic                     ctu_begin,
    input logic                     ctu_start_allowed,
    input logic                     first_frame_row,
    input logic                     stopped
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

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  assert_above_held :
  assert property (s_above_valid && !s_above_ready |=> s_above_valid && $stable(s_above_data))
  else $error("s_above dropped or changed before it was taken");

  assert_below_held :
  assert property (m_below_valid && !m_below_ready |=> m_below_valid && $stable(m_below_data))
  else $error("m_below dropped or changed before it was taken");

  assert_cu_held :
  assert property (m_cu_valid && !m_cu_ready |=> m_cu_valid && $stable(m_cu_data))
  else $error("m_cu dropped or changed before it was taken");

  // ===========================================================================
  // Descriptor FIFO and its reserved space
  // ===========================================================================
  assert_unit_push_room :
  assert property (unit_done |-> unit_push_ready)
  else $error("CU descriptor pushed into a full FIFO");

  assert_unit_credit :
  assert property ({1'b0, unit_credit} + {1'b0, unit_fifo_count} <= 4'(UnitFifoDepth))
  else
    $error(
        "CU descriptor credits %0d and occupancy %0d pass the FIFO depth",
        unit_credit,
        unit_fifo_count
    );

  assert_no_push_stopped :
  assert property (stopped |-> !unit_done && !request_valid)
  else $error("stopped partition pushed a CU or requested a bin");

  // ===========================================================================
  // CU descriptors: aligned, inside the CTU and inside the picture
  // ===========================================================================
  logic [2:0] unit_x;
  logic [2:0] unit_y;
  logic [3:0] unit_size8;
  assign unit_x = unit_data[`JK_CU_DESC_X_MSB:`JK_CU_DESC_X_LSB];
  assign unit_y = unit_data[`JK_CU_DESC_Y_MSB:`JK_CU_DESC_Y_LSB];
  assign unit_size8 = 4'd1 << unit_data[`JK_CU_DESC_SIZE_MSB:`JK_CU_DESC_SIZE_LSB];

  assert_unit_aligned :
  assert property (unit_done |-> ((4'(unit_x) & (unit_size8 - 4'd1)) == 4'd0) &&
                                 ((4'(unit_y) & (unit_size8 - 4'd1)) == 4'd0))
  else $error("CU at (%0d, %0d) not aligned to its size %0d", unit_x, unit_y, unit_size8);

  assert_unit_inside :
  assert property (unit_done |-> (4'(unit_x) + unit_size8 <= width_left) &&
                                 (4'(unit_y) + unit_size8 <= height_left))
  else
    $error(
        "CU at (%0d, %0d) size %0d passes the picture (%0d, %0d blocks)",
        unit_x,
        unit_y,
        unit_size8,
        width_left,
        height_left
    );

  assert_unit_mode :
  assert property (unit_done |-> !(unit_data[`JK_CU_DESC_SKIP] && unit_data[`JK_CU_DESC_INTRA]))
  else $error("CU both skip and intra");

  // ===========================================================================
  // CTU start: run-ahead permission and the properties above
  // ===========================================================================
  assert_start_allowed :
  assert property (ctu_begin |-> ctu_start_allowed && (first_frame_row || s_above_valid))
  else $error("CTU started without permission or without the properties above");

  assert_above_pop :
  assert property (s_above_valid && s_above_ready |-> stopped || (ctu_begin && !first_frame_row))
  else $error("above properties taken outside a CTU start");

  // ===========================================================================
  // Reports
  // ===========================================================================
  logic error_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || slice_start) error_seen <= 1'b0;
    else if (error_valid) error_seen <= 1'b1;
  end

  assert_one_error :
  assert property (error_valid |-> !error_seen)
  else $error("second error in one slice");

  assert_done_quiet :
  assert property (slice_done |-> !m_cu_valid && !m_below_valid && !ctu_done_valid)
  else $error("slice_done with output pending");

  assert_request_kind :
  assert property (request_valid |-> request_kind != `JK_BIN_BYPASS)
  else $error("partition 0 asked for a bypass bin");

  // Every bin of partition 0 waits for the result before it
  logic request_pending;
  always_ff @(posedge clk) begin
    if (!rst_n) request_pending <= 1'b0;
    else if (request_valid && request_ready) request_pending <= 1'b1;
    else if (result_valid) request_pending <= 1'b0;
  end

  assert_one_in_flight :
  assert property (request_valid && request_pending |-> result_valid)
  else $error("partition 0 issued a bin with another in flight");

endmodule

bind jk_pe_modes jk_pe_modes_checker checker_instance (
    .clk              (clk),
    .unit_rst_n       (rst_n),
    .slice_start      (slice_start),
    .s_above_valid    (s_above_valid),
    .s_above_ready    (s_above_ready),
    .s_above_data     (s_above_data),
    .m_below_valid    (m_below_valid),
    .m_below_ready    (m_below_ready),
    .m_below_data     (m_below_data),
    .m_cu_valid       (m_cu_valid),
    .m_cu_ready       (m_cu_ready),
    .m_cu_data        (m_cu_data),
    .error_valid      (error_valid),
    .ctu_done_valid   (ctu_done_valid),
    .slice_done       (slice_done),
    .request_valid    (request_valid),
    .request_ready    (request_ready),
    .request_kind     (request_kind),
    .result_valid     (result_valid),
    .unit_done        (unit_done),
    .unit_push_ready  (unit_push_ready),
    .unit_data        (unit_data),
    .unit_credit      (unit_credit_reg),
    .unit_fifo_count  (unit_fifo_count),
    .width_left       (width_left_reg),
    .height_left      (height_left_reg),
    .ctu_begin        (ctu_begin),
    .ctu_start_allowed(ctu_start_allowed),
    .first_frame_row  (first_frame_row),
    .stopped          (state_reg == STATE_DONE)
);

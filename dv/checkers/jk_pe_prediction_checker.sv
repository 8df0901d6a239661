// =============================================================================
// jk_pe_prediction_checker.sv
// Assertions bound to the prediction partition
// =============================================================================

`include "jk_defs.vh"

module jk_pe_prediction_checker #(
    parameter int RecordFifoDepth = 8
) (
    input logic                     clk,
    input logic                     unit_rst_n,
    input logic                     slice_start,
    // Data ports
    input logic                     s_cu_valid,
    input logic                     s_cu_ready,
    input logic [`JK_CU_DESC_W-1:0] s_cu_data,
    input logic                     m_record_valid,
    input logic                     m_record_ready,
    input logic [ `JK_RECORD_W-1:0] m_record_data,
    input logic                     m_record_end,
    // Reports
    input logic                     error_valid,
    input logic                     ctu_done_valid,
    input logic                     slice_done,
    // Internals
    input logic                     request_valid,
    input logic                     request_ready,
    input logic [              1:0] request_kind,
    input logic [              2:0] request_count,
    input logic                     unit_push,
    input logic                     ctu_push,
    input logic                     marker_push,
    input logic                     record_stage_valid,
    input logic                     record_push_ready,
    input logic [ `JK_RECORD_W-1:0] record_push_data,
    input logic [              3:0] record_credit,
    input logic [              3:0] record_fifo_count,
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
  assert_cu_held :
  assert property (s_cu_valid && !s_cu_ready |=> s_cu_valid && $stable(s_cu_data))
  else $error("s_cu dropped or changed before it was taken");

  assert_record_held :
  assert property (m_record_valid && !m_record_ready |=> m_record_valid && $stable(
      m_record_data
  ) && $stable(
      m_record_end
  ))
  else $error("m_record dropped or changed before it was taken");

  // ===========================================================================
  // Record FIFO and its reserved space
  // ===========================================================================
  assert_one_push :
  assert property ($onehot0({unit_push, ctu_push, marker_push}))
  else $error("two record pushes in one cycle");

  assert_push_room :
  assert property (record_stage_valid |-> record_push_ready)
  else $error("record pushed into a full FIFO");

  assert_record_credit :
  assert property ({1'b0, record_credit} + {1'b0, record_fifo_count} +
                   {4'd0, record_stage_valid} <= 5'(RecordFifoDepth))
  else
    $error(
        "record credits %0d and occupancy %0d pass the FIFO depth", record_credit, record_fifo_count
    );

  assert_record_type :
  assert property (unit_push |-> record_push_data[63:60] == `JK_RECORD_CU)
  else $error("CU push without a CU record type");

  assert_ctu_type :
  assert property (ctu_push |-> record_push_data[63:60] == `JK_RECORD_CTU)
  else $error("CTU push without a CTU record type");

  assert_bypass_count :
  assert property (request_valid && (request_kind == `JK_BIN_BYPASS) |->
                   (request_count >= 3'd1) && (request_count <= 3'd4))
  else $error("bypass request of %0d bins", request_count);

  assert_no_push_stopped :
  assert property (stopped |-> !unit_push && !ctu_push && !marker_push && !request_valid)
  else $error("stopped partition pushed a record or requested a bin");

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
  assert property (slice_done |-> !m_record_valid && !ctu_done_valid)
  else $error("slice_done with output pending");

endmodule

bind jk_pe_prediction jk_pe_prediction_checker checker_instance (
    .clk               (clk),
    .unit_rst_n        (rst_n),
    .slice_start       (slice_start),
    .s_cu_valid        (s_cu_valid),
    .s_cu_ready        (s_cu_ready),
    .s_cu_data         (s_cu_data),
    .m_record_valid    (m_record_valid),
    .m_record_ready    (m_record_ready),
    .m_record_data     (m_record_data),
    .m_record_end      (m_record_end),
    .error_valid       (error_valid),
    .ctu_done_valid    (ctu_done_valid),
    .slice_done        (slice_done),
    .request_valid     (request_valid),
    .request_ready     (request_ready),
    .request_kind      (request_kind),
    .request_count     (request_count),
    .unit_push         (unit_push),
    .ctu_push          (ctu_open),
    .marker_push       (push_marker),
    .record_stage_valid(record_stage_valid_reg),
    .record_push_ready (record_push_ready),
    .record_push_data  (record_push_data[63:0]),
    .record_credit     (record_credit_reg),
    .record_fifo_count (record_fifo_count),
    .stopped           (done)
);

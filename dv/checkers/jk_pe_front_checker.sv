// =============================================================================
// jk_pe_front_checker.sv
// Assertions bound to the partition front end
// =============================================================================

`include "jk_defs.vh"

module jk_pe_front_checker #(
    parameter int TagDepth = 4
) (
    input logic                       clk,
    input logic                       unit_rst_n,
    input logic                       slice_start,
    // Requests and results
    input logic                       s_bin_valid,
    input logic                       s_bin_ready,
    input logic [ `JK_BIN_KIND_W-1:0] s_bin_kind,
    input logic [                2:0] s_bin_count,
    input logic                       m_bin_valid,
    input logic                       m_bin_error,
    input logic [                2:0] bins_decoded,
    // Internals
    input logic [                2:0] tag_count,
    input logic                       tag_pop,
    input logic                       decoder_stopped,
    input logic [                2:0] request_bins,
    input logic [                2:0] cap_headroom,
    input logic                       cap_reload,
    input logic                       ctu_advance,
    input logic [               13:0] ctus_left,
    input logic [   `JK_COLUMN_W-1:0] column,
    input logic [                7:0] columns_last,
    // Stop point
    input logic [`JK_PARTITION_W-1:0] partition,
    input logic                       stop_registered,
    input logic                       stop_valid,
    input logic [      `JK_ROW_W-1:0] stop_row,
    input logic [   `JK_COLUMN_W-1:0] stop_column,
    input logic [`JK_PARTITION_W-1:0] stop_rank,
    input logic [      `JK_ROW_W-1:0] row,
    input logic                       allowed,
    // Decoder restore
    input logic                       decoder_restore_valid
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

  logic request_fire;
  assign request_fire = s_bin_valid && s_bin_ready;

  logic started;
  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (slice_start) started <= 1'b1;
  end

  // ===========================================================================
  // Requests
  // ===========================================================================
  assert_bypass_count :
  assert property (s_bin_valid && (s_bin_kind == `JK_BIN_BYPASS) |->
                   (s_bin_count >= 3'd1) && (s_bin_count <= 3'd4))
  else $error("bypass request of %0d bins", s_bin_count);

  assert_single_count :
  assert property (s_bin_valid && (s_bin_kind != `JK_BIN_BYPASS) && (s_bin_kind != `JK_BIN_INIT)
                   |-> s_bin_count == 3'd1)
  else $error("context or terminate request of %0d bins", s_bin_count);

  assert_cap_kept :
  assert property (request_fire && !slice_start && !cap_reload |-> request_bins <= cap_headroom)
  else $error("request of %0d bins with %0d left under the cap", request_bins, cap_headroom);

  // ===========================================================================
  // Tag queue
  // ===========================================================================
  assert_tag_room :
  assert property (request_fire |-> 32'(tag_count) < TagDepth)
  else $error("request with the tag queue full");

  // One request decodes while the result of the one before is out
  assert_tag_bound :
  assert property (tag_count <= 3'd2)
  else $error("%0d requests in flight", tag_count);

  assert_result_paired :
  assert property (m_bin_valid |-> tag_count != 3'd0)
  else $error("result without a tag");

  assert_drop_stopped :
  assert property (tag_pop && !m_bin_valid |-> decoder_stopped)
  else $error("tag dropped while the decoder runs");

  assert_bins_counted :
  assert property (bins_decoded != 3'd0 |-> m_bin_valid && !m_bin_error && (bins_decoded <= 3'd4))
  else $error("%0d bins counted without a good result", bins_decoded);

  // ===========================================================================
  // Decoder restore
  // ===========================================================================
  // A restore comes before the partition issues its first request, so no
  // request of the partition is in flight to the decoder
  assert_restore_idle :
  assert property (decoder_restore_valid |-> tag_count == 3'd0)
  else $error("decoder restored with %0d requests in flight", tag_count);

  // ===========================================================================
  // CTU position
  // ===========================================================================
  assert_column_inside :
  assert property (started |-> {1'b0, column} <= columns_last)
  else $error("column %0d past the last column %0d", column, columns_last);

  assert_advance_inside :
  assert property (started && ctu_advance && !slice_start |-> ctus_left != 14'd0)
  else $error("CTU advanced past the end of the slice");

  // ===========================================================================
  // Stop point
  // ===========================================================================
  // The stop point as the partition saw it one cycle earlier, compared here
  // with the registered position
  logic                       stop_valid_late;
  logic [      `JK_ROW_W-1:0] stop_row_late;
  logic [   `JK_COLUMN_W-1:0] stop_column_late;
  logic [`JK_PARTITION_W-1:0] stop_rank_late;
  always_ff @(posedge clk) begin
    stop_valid_late  <= rst_n && !slice_start && stop_valid;
    stop_row_late    <= stop_row;
    stop_column_late <= stop_column;
    stop_rank_late   <= stop_rank;
  end

  logic [`JK_ROW_W-1:0] stop_row_seen;
  logic [`JK_COLUMN_W-1:0] stop_column_seen;
  logic [`JK_PARTITION_W-1:0] stop_rank_seen;
  logic stop_valid_seen;
  assign stop_valid_seen = stop_registered ? stop_valid_late : stop_valid;
  assign stop_row_seen = stop_registered ? stop_row_late : stop_row;
  assign stop_column_seen = stop_registered ? stop_column_late : stop_column;
  assign stop_rank_seen = stop_registered ? stop_rank_late : stop_rank;

  logic before_stop;
  assign before_stop = (row < stop_row_seen) ||
      ((row == stop_row_seen) && ((column < stop_column_seen) ||
      ((column == stop_column_seen) && (partition < stop_rank_seen))));

  assert_stop_compare :
  assert property (started |-> allowed == (!stop_valid_seen || before_stop))
  else
    $error(
        "stop point (%0d, %0d, %0d) at (%0d, %0d) gives allowed %0b",
        stop_row_seen,
        stop_column_seen,
        stop_rank_seen,
        row,
        column,
        allowed
    );

endmodule

bind jk_pe_front jk_pe_front_checker checker_instance (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .slice_start    (slice_start),
    .s_bin_valid    (s_bin_valid),
    .s_bin_ready    (s_bin_ready),
    .s_bin_kind     (s_bin_kind),
    .s_bin_count    (s_bin_count),
    .m_bin_valid    (m_bin_valid),
    .m_bin_error    (m_bin_error),
    .bins_decoded   (bins_decoded),
    .tag_count      (tag_count_reg),
    .tag_pop        (tag_pop),
    .decoder_stopped(decoder_stopped_reg),
    .request_bins   (request_bins),
    .cap_headroom   (cap_headroom),
    .cap_reload     (cap_reload),
    .ctu_advance    (ctu_advance),
    .ctus_left      (ctus_left_reg),
    .column         (column_reg),
    .columns_last   (columns_last_reg),
    .partition      (PARTITION),
    .stop_registered(STOP_REGISTERED != 0),
    .stop_valid     (stop_valid),
    .stop_row       (stop_row),
    .stop_column    (stop_column),
    .stop_rank      (stop_rank),
    .row            (row_reg),
    .allowed        (allowed),
    .decoder_restore_valid(decoder_restore_valid)
);

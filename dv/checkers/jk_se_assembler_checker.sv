// =============================================================================
// jk_se_assembler_checker.sv
// Assertions on record assembly and commit
// =============================================================================

`include "jk_defs.vh"

module jk_se_assembler_checker (
    input wire                        clk,
    input wire                        unit_rst_n,
    input wire                        slice_start,
    input wire                        slice_skip,
    input wire [                 2:0] state_reg,
    input wire [`JK_PARTITIONS*4-1:0] ahead_reg,
    input wire                        all_finished,
    input wire                        stop_reached,
    input wire                        commit_now,
    input wire                        take_record,
    input wire                        take_over,
    input wire                        region_has_room,
    input wire [                31:0] passed_bytes_reg,
    input wire [                31:0] remaining_reg,
    input wire [                31:0] region_bytes,
    input wire                        s_prediction_valid,
    input wire                        s_prediction_ready,
    input wire                        s_level_valid,
    input wire                        s_level_ready,
    input wire                        budget_valid,
    input wire                        m_lane_end,
    input wire                        lane_end_sent_reg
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

  localparam [2:0] STATE_PREDICTION = 3'd1;
  localparam [2:0] STATE_LEVEL = 3'd2;
  localparam [2:0] STATE_COMMIT = 3'd3;
  localparam [2:0] STATE_DISCARD = 3'd4;
  localparam [2:0] STATE_END = 3'd5;

  state_legal :
  assert property (state_reg <= STATE_END)
  else $error("jk_se_assembler: state %0d", state_reg);

  for (genvar p = 0; p < `JK_PARTITIONS; p++) begin : g_ahead
    ahead_bound :
    assert property (ahead_reg[4*p+:4] <= 4'd5)
    else
      $error("jk_se_assembler: partition %0d is %0d CTUs past the commits", p, ahead_reg[4*p+:4]);
  end

  commit_ready :
  assert property (commit_now |-> state_reg == STATE_COMMIT && all_finished && !stop_reached)
  else $error("jk_se_assembler: commit without every partition, or past the stop point");

  bytes_balance :
  assert property ((state_reg == STATE_PREDICTION) || (state_reg == STATE_LEVEL) ||
                   (state_reg == STATE_COMMIT) |-> passed_bytes_reg + remaining_reg == region_bytes)
  else $error("jk_se_assembler: passed and remaining bytes do not add up to the region");

  record_with_room :
  assert property (take_record |-> region_has_room)
  else $error("jk_se_assembler: record passed with the region full");

  over_is_budget :
  assert property (take_over |=> budget_valid && state_reg == STATE_DISCARD)
  else $error("jk_se_assembler: record over the region without BUDGET");

  pop_prediction_valid :
  assert property (s_prediction_ready && (state_reg == STATE_PREDICTION) |-> s_prediction_valid)
  else $error("jk_se_assembler: partition 1 record taken while none offered");

  pop_level_valid :
  assert property (s_level_ready && (state_reg == STATE_LEVEL) |-> s_level_valid)
  else $error("jk_se_assembler: partition 4 record taken while none offered");

  lane_end_reset :
  assert property (!$past(rst_n) |-> !m_lane_end && lane_end_sent_reg)
  else $error("jk_se_assembler: lane end not at its reset value after a reset");

  lane_end_once :
  assert property (m_lane_end && $past(rst_n) |-> $past(!lane_end_sent_reg) && lane_end_sent_reg)
  else $error("jk_se_assembler: second lane end in one slice");

  discard_sticky :
  assert property (state_reg == STATE_DISCARD && !slice_start && !slice_skip |=>
                   state_reg == STATE_DISCARD)
  else $error("jk_se_assembler: left the discard state within the slice");

endmodule

bind jk_se_assembler jk_se_assembler_checker jk_se_assembler_checker_instance (
    .clk               (clk),
    .unit_rst_n        (rst_n),
    .slice_start       (slice_start),
    .slice_skip        (slice_skip),
    .state_reg         (state_reg),
    .ahead_reg         (ahead_reg),
    .all_finished      (all_finished),
    .stop_reached      (stop_reached),
    .commit_now        (commit_now),
    .take_record       (take_record),
    .take_over         (take_over),
    .region_has_room   (region_has_room),
    .passed_bytes_reg  (passed_bytes_reg),
    .remaining_reg     (remaining_reg),
    .region_bytes      (region_bytes),
    .s_prediction_valid(s_prediction_valid),
    .s_prediction_ready(s_prediction_ready),
    .s_level_valid     (s_level_valid),
    .s_level_ready     (s_level_ready),
    .budget_valid      (budget_valid),
    .m_lane_end        (m_lane_end),
    .lane_end_sent_reg (lane_end_sent_reg)
);

// =============================================================================
// jk_sched_frame_checker.sv
// Assertions on gang control, release and broadcast
// =============================================================================

module jk_sched_frame_checker #(
    parameter NUM_ENGINES = 8,
    parameter SLOTS       = 16
) (
    input wire                   clk,
    input wire                   unit_rst_n,
    input wire [NUM_ENGINES-1:0] engine_owned,
    input wire [NUM_ENGINES-1:0] engine_release,
    input wire [NUM_ENGINES-1:0] frame_abort,
    input wire [NUM_ENGINES-1:0] frame_stop_valid,
    input wire [NUM_ENGINES-1:0] gang_ready,
    input wire [NUM_ENGINES-1:0] slice_done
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

  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_engine
      // A reset of one edge is already past when the next edge reads the
      // owner table and the slice ends from before it, so that edge checks
      // the reset values of the broadcasts instead
      assert property (@(posedge clk)
          !$past(rst_n) |-> !frame_abort[e] && !frame_stop_valid[e] && !gang_ready[e])
      else
        $error(
            "engine %0d after a reset: abort %b, stop %b, gang ready %b",
            e,
            $sampled(frame_abort[e]),
            $sampled(frame_stop_valid[e]),
            $sampled(gang_ready[e])
        );

      // Only engines of a live gang are released, aborted or stopped
      assert property (@(posedge clk) engine_release[e] |-> engine_owned[e])
      else $error("engine %0d released while free", e);
      assert property (@(posedge clk) frame_abort[e] && $past(rst_n) |-> $past(engine_owned[e]))
      else $error("engine %0d aborted while free", e);
      assert property (@(posedge clk)
          frame_stop_valid[e] && $past(rst_n) |-> $past(engine_owned[e]))
      else $error("stop broadcast to free engine %0d", e);

      // A gang is ready only once its first engine has stopped
      assert property (@(posedge clk) gang_ready[e] && $past(rst_n) |-> $past(slice_done[e]))
      else $error("gang at engine %0d ready before its engines stopped", e);
      // and is released only after it was ready
      assert property (@(posedge clk) gang_ready[e] |=> !engine_release[e])
      else $error("gang at engine %0d released in the cycle after it was ready", e);
    end
  endgenerate

endmodule

bind jk_sched_frame jk_sched_frame_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .SLOTS      (SLOTS)
) assertions (
    .clk             (clk),
    .unit_rst_n      (rst_n),
    .engine_owned    (engine_owned),
    .engine_release  (engine_release),
    .frame_abort     (frame_abort),
    .frame_stop_valid(frame_stop_valid),
    .gang_ready      (gang_ready),
    .slice_done      (slice_done)
);

// =============================================================================
// jk_sched_share_monitor.sv
// Grant, charge and cut counts of each channel
// =============================================================================

// Taken in by adding this file to a test's file list. With +share_trace it
// also prints the deficits at every grant.
module jk_sched_share_monitor #(
    parameter NUM_CHANNELS = 16,
    parameter DEFICIT_W    = 72,
    parameter CHARGE_W     = 11,
    parameter ADDEND_W     = 19
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              run,
    input wire [          NUM_CHANNELS-1:0] channel_enable,
    input wire                              replenish,
    input wire [          NUM_CHANNELS-1:0] backlogged,
    input wire [          NUM_CHANNELS-1:0] holding,
    input wire [          NUM_CHANNELS-1:0] ring_blocked,
    input wire [          NUM_CHANNELS-1:0] over_quantum,
    input wire [NUM_CHANNELS*DEFICIT_W-1:0] deficit,
    input wire [             DEFICIT_W-1:0] capped        [0:NUM_CHANNELS-1],
    input wire [              CHARGE_W-1:0] charge        [0:NUM_CHANNELS-1],
    input wire [              ADDEND_W-1:0] grant         [0:NUM_CHANNELS-1],
    input wire                              reserve_valid,
    input wire [                       3:0] reserve_channel
);

  longint grants     [NUM_CHANNELS];
  longint granted    [NUM_CHANNELS];
  longint missed     [NUM_CHANNELS];
  longint missed_ring[NUM_CHANNELS];
  longint charged    [NUM_CHANNELS];
  longint cuts       [NUM_CHANNELS];
  longint cut_total  [NUM_CHANNELS];
  longint hold_free  [NUM_CHANNELS];
  longint refills;
  longint cycles;
  longint clock_count;
  bit     trace;

  initial trace = $test$plusargs("share_trace");

  always @(posedge clk) clock_count <= rst_n ? clock_count + 1 : 0;

  // Counts while RUN is 1, for enabled channels only
  always @(posedge clk) begin
    if (rst_n && run) begin
      cycles++;
      if (replenish) refills++;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!channel_enable[c]) continue;
        charged[c] += longint'(charge[c]);
        if (replenish && backlogged[c]) begin
          grants[c]++;
          granted[c] += longint'(grant[c]);
        end
        if (replenish && !backlogged[c]) begin
          missed[c]++;
          if (ring_blocked[c]) missed_ring[c]++;
        end
        if (!backlogged[c] && over_quantum[c]) begin
          cuts[c]++;
          cut_total[c] += longint'($signed(deficit[c*DEFICIT_W+:DEFICIT_W])) -
              longint'($signed(capped[c]));
        end
        if (holding[c] && !(reserve_valid && int'(reserve_channel) == c)) hold_free[c]++;
      end
    end
  end

  // Grant trace
  always @(posedge clk) begin
    if (rst_n && run && replenish && trace) begin
      string line;
      line = $sformatf("share trace: cycle %0d grant backlogged %b holding %b deficits",
                       clock_count, backlogged, holding);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (channel_enable[c])
          line = {line, $sformatf(" %0d", longint'($signed(deficit[c*DEFICIT_W+:DEFICIT_W])))};
      end
      $display("%s", line);
    end
  end

  final begin
    $display("share monitor: %0d grants in %0d cycles", refills, cycles);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (grants[c] == 0 && charged[c] == 0) continue;
      $display(
          "share monitor: channel %0d grants %0d (%0d engine-cycles), missed %0d (ring %0d), charged %0d, cuts %0d removing %0d, credit held without the reservation %0d cycles",
          c, grants[c], granted[c], missed[c], missed_ring[c], charged[c], cuts[c], cut_total[c],
          hold_free[c]);
    end
  end

endmodule

bind jk_sched_share jk_sched_share_monitor #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .DEFICIT_W   (DEFICIT_W),
    .CHARGE_W    (CHARGE_W),
    .ADDEND_W    (ADDEND_W)
) share_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .channel_enable (channel_enable),
    .replenish      (replenish_reg),
    .backlogged     (backlogged_reg),
    .holding        (holding),
    .ring_blocked   (ring_blocked),
    .over_quantum   (over_quantum),
    .deficit        (deficit),
    .capped         (capped),
    .charge         (charge),
    .grant          (grant),
    .reserve_valid  (reserve_valid),
    .reserve_channel(reserve_channel)
);

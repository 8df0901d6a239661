// =============================================================================
// jk_sched_proof.sv
// Proof properties of the scheduler's gangs and reservation
// =============================================================================

module jk_sched_proof #(
    parameter NUM_ENGINES  = 4,
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [  NUM_ENGINES-1:0] engine_owned,
    input wire [NUM_ENGINES*3-1:0] engine_gang_base,
    input wire [NUM_ENGINES*2-1:0] engine_gang_size_log2,
    input wire                     reserve_valid,
    input wire [              3:0] reserve_channel,
    input wire [              7:0] reserve_mask,
    input wire                     slot_allocate,
    input wire                     slot_allocate_desc,
    input wire [              3:0] slot_allocate_channel,
    input wire [              2:0] slot_allocate_base,
    input wire [              1:0] slot_allocate_slices_log2,
    input wire                     holder_ready,
    input wire [              1:0] holder_size,
    input wire                     run,
    input wire                     holder_enable,
    input wire                     holder_stopped,
    input wire                     holder_head_ready,
    input wire                     holder_ring_blocked,
    input wire [             31:0] holder_allocation,
    input wire [             31:0] holder_consumer,
    input wire [             31:0] holder_total,
    input wire [              4:0] holder_ring_log2,
    input wire                     holder_resumable,
    input wire                     resume_place
);

  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  // Gang blocks, reservation and the reserved head's wait, as the checker
  // has them
  `include "jk_sched_reference.svh"

  // ---------------------------------------------------------------------------
  // Gang exclusivity and reservation
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      gang_exclusive : assert (&rule_gang_whole);
      placed_on_free : assert (rule_placed_on_free);
      // One aligned block, present exactly while reserved, held by one channel
      reserve_block : assert (rule_reserve_block);
      // A reservation is never replaced by another while it stands
      reserve_single : assert (rule_reserve_single);
      // No other frame is placed on a reserved engine
      reserve_kept : assert (rule_reserve_kept);
      // Dropped in the cycle after its holder can't start for a reason other
      // than engines, and only then or at its head's start
      reserve_release : assert (rule_reserve_release);
      reserve_drop : assert (rule_reserve_drop);
    end
  end

  // ---------------------------------------------------------------------------
  // Progress: consecutive cycles in which the holder may be admitted and an
  // aligned block of its size is free
  // ---------------------------------------------------------------------------
`ifdef JK_FORMAL_PROGRESS
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      reserve_progress : assert (rule_reserve_progress);
      // Released within NUM_CHANNELS + 4 cycles of any cause of its holder
      reserve_release_bound : assert (rule_reserve_release_bound);
    end
  end
`endif

`ifdef JK_FORMAL_COVER
  // ---------------------------------------------------------------------------
  // Reachability of the proved states
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      cover_wide_gang :
      cover (engine_owned == {NUM_ENGINES{1'b1}} && engine_gang_size_log2[1:0] != 2'd0);
    end
  end
`endif

`ifdef JK_FORMAL_TAKEOVER
  // ---------------------------------------------------------------------------
  // Reachability of a takeover and of the wait counted after it
  // ---------------------------------------------------------------------------
  reg taken_over_reg;
  always @(posedge clk) begin
    if (!rst_n || !reserve_valid) begin
      taken_over_reg <= 1'b0;
    end else if (reference_takeover) begin
      taken_over_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
`ifdef JK_FORMAL_TAKEOVER_WAIT
      cover_takeover_wait : cover (taken_over_reg && reference_free_wait_reg != 5'd0);
`else
      cover_takeover : cover (reference_takeover);
`endif
    end
  end
`endif

`ifdef JK_FORMAL_RELEASE
  // ---------------------------------------------------------------------------
  // Release of a reservation by each cause that the harness can give
  // ---------------------------------------------------------------------------
  reg run_last;
  reg holder_enable_last;
  reg holder_ring_blocked_last;
  always @(posedge clk) begin
    run_last                 <= run;
    holder_enable_last       <= holder_enable;
    holder_ring_blocked_last <= holder_ring_blocked;
  end
  wire released = reference_reserve_valid_last && !reserve_valid && !reference_holder_start_last;

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      cover_release_run : cover (released && !run_last);
      cover_release_disable : cover (released && run_last && !holder_enable_last);
      cover_release_ring : cover (released && run_last && holder_enable_last &&
                                  holder_ring_blocked_last);
    end
  end
`endif

endmodule

bind jk_sched jk_sched_proof #(
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS)
) proof (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .engine_owned             (engine_owned),
    .engine_gang_base         (engine_gang_base),
    .engine_gang_size_log2    (engine_gang_size_log2),
    .reserve_valid            (reserve_valid),
    .reserve_channel          (reserve_channel),
    .reserve_mask             (reserve_mask),
    .slot_allocate            (slot_allocate),
    .slot_allocate_desc       (slot_allocate_desc),
    .slot_allocate_channel    (slot_allocate_channel),
    .slot_allocate_base       (slot_allocate_base),
    .slot_allocate_slices_log2(slot_allocate_slices_log2),
    .holder_ready             (admit.channel_ready[reserve_channel]),
    .holder_size              (admit.own_slices_log2[reserve_channel*2+:2]),
    .run                      (run),
    .holder_enable            (channel_enable[reserve_channel]),
    .holder_stopped           (channel_stopped[reserve_channel]),
    .holder_head_ready        (head_ready[reserve_channel]),
    .holder_ring_blocked      (ring_blocked[reserve_channel]),
    .holder_allocation        (admit.commit.allocation_reg[reserve_channel]),
    .holder_consumer          (out_consumer[reserve_channel*32+:32]),
    .holder_total             (head_total[reserve_channel*32+:32]),
    .holder_ring_log2         (ring_size_log2[reserve_channel*5+:5]),
    .holder_resumable         (channel_resumable[reserve_channel]),
    .resume_place             (resume_fire)
);

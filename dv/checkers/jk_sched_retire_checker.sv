// =============================================================================
// jk_sched_retire_checker.sv
// Assertions on frame slots, completions and visibility
// =============================================================================

module jk_sched_retire_checker #(
    parameter SLOTS        = 16,
    parameter SLOT_W       = 4,
    parameter NUM_CHANNELS = 16
) (
    input wire                       clk,
    input wire                       unit_rst_n,
    input wire                       slot_allocate,
    input wire [         SLOT_W-1:0] slot_allocate_index,
    input wire [          SLOTS-1:0] slot_valid_reg,
    input wire                       completion_done,
    input wire                       answer_valid,
    input wire                       issue_accept,
    input wire                       answer_s_ready,
    input wire                       visible_found,
    input wire [         SLOT_W-1:0] visible_slot,
    input wire [                2:0] issue_state,
    input wire [                2:0] answer_state,
    input wire [                2:0] apply_state,
    input wire [                3:0] apply_channel,
    input wire [               31:0] apply_start,
    input wire [               31:0] apply_end,
    input wire [               31:0] apply_producer,
    input wire [NUM_CHANNELS*32-1:0] out_producer,
    input wire [   NUM_CHANNELS-1:0] out_producer_write,
    input wire [   NUM_CHANNELS-1:0] channel_slot_held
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

  // Slot states of jk_sched_retire
  localparam [2:0] SlotReady = 3'd1;
  localparam [2:0] SlotIssued = 3'd2;
  localparam [2:0] SlotRetired = 3'd3;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  // Slots are taken only when free and freed only when taken
  assert property (slot_allocate |-> !slot_valid_reg[slot_allocate_index])
  else $error("frame slot %0d allocated twice", slot_allocate_index);
  assert property (visible_found |-> slot_valid_reg[visible_slot])
  else $error("free frame slot %0d made visible", visible_slot);

  // Answer FIFO: no pop when empty, no push when full
  assert property (completion_done |-> answer_valid)
  else $error("completion answered with none outstanding");
  assert property (issue_accept |-> answer_s_ready)
  else $error("completion issued with the answer FIFO full");

  // Several entries are in flight, and each answer is for the oldest one
  // still issued: an entry is handed over only from a ready slot, and the
  // slot at the front of the answer FIFO is always waiting for its answer
  issue_from_ready :
  assert property (issue_accept |-> issue_state == SlotReady)
  else $error("completion entry handed over from a slot in state %0d", issue_state);

  answer_to_issued :
  assert property (completion_done |-> answer_state == SlotIssued)
  else $error("completion answer for a slot in state %0d", answer_state);

  // Visibility: only a retired frame, and the next of its channel, so that
  // the producer index moves from the start of the frame's reservation to
  // its end and never passes a frame that is not written
  visible_retired :
  assert property (visible_found |-> apply_state == SlotRetired)
  else $error("frame slot %0d made visible in state %0d", visible_slot, apply_state);

  // A software write of OUT_PRODUCER with frames in flight breaks the chain
  // until the channel is empty again
  logic [NUM_CHANNELS-1:0] chain_known;
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!rst_n || !channel_slot_held[c]) chain_known[c] <= 1'b1;
      else if (out_producer_write[c]) chain_known[c] <= 1'b0;
    end
  end

  visible_contiguous :
  assert property (visible_found && chain_known[apply_channel] |-> apply_start == apply_producer)
  else
    $error(
        "channel %0d made a frame at %h visible with the producer index at %h",
        apply_channel,
        apply_start,
        apply_producer
    );

  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin : g_channel
      // A reset of one edge is already past when the next edge compares the
      // index with its value before the reset, so that edge checks the reset
      // value instead of a move
      producer_reset_to_zero :
      assert property (!$past(rst_n) |-> out_producer[c*32+:32] == 32'd0)
      else $error("channel %0d producer index at %h after a reset", c, out_producer[c*32+:32]);

      producer_moves_on_visibility :
      assert property ($changed(
          out_producer[c*32+:32]
      ) && $past(
          rst_n
      ) |-> $past(
          out_producer_write[c] || (visible_found && apply_channel == c)
      ))
      else $error("channel %0d producer index moved with no frame made visible", c);

      producer_to_frame_end :
      assert property ($past(
          rst_n && visible_found && apply_channel == c && !out_producer_write[c]
      ) |-> out_producer[c*32+:32] == $past(
          apply_end
      ))
      else $error("channel %0d producer index not at the end of the visible frame", c);
    end
  endgenerate

endmodule

bind jk_sched_retire jk_sched_retire_checker #(
    .SLOTS       (SLOTS),
    .SLOT_W      (SLOT_W),
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk                (clk),
    .unit_rst_n         (rst_n),
    .slot_allocate      (slot_allocate),
    .slot_allocate_index(slot_allocate_index),
    .slot_valid_reg     (slot_valid_reg),
    .completion_done    (completion_done),
    .answer_valid       (answer_valid),
    .issue_accept       (issue_accept),
    .answer_s_ready     (answer_s_ready),
    .visible_found      (apply_valid_reg),
    .visible_slot       (apply_slot_reg),
    .issue_state        (slot_state_reg[issue_slot_reg]),
    .answer_state       (slot_state_reg[answer_slot]),
    .apply_state        (slot_state_reg[apply_slot_reg]),
    .apply_channel      (4'(apply_channel)),
    .apply_start        (slot_start_reg[apply_slot_reg]),
    .apply_end          (apply_end_reg),
    .apply_producer     (producer_reg[apply_channel]),
    .out_producer       (out_producer),
    .out_producer_write (out_producer_write),
    .channel_slot_held  (channel_slot_held)
);

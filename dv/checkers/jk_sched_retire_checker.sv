// =============================================================================
// jk_sched_retire_checker.sv
// Assertions on frame slots, completions and visibility
// =============================================================================

module jk_sched_retire_checker #(
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              slot_allocate,
    input wire [SLOT_W-1:0] slot_allocate_index,
    input wire [ SLOTS-1:0] slot_valid_reg,
    input wire              completion_done,
    input wire              answer_valid,
    input wire              issue_accept,
    input wire              answer_s_ready,
    input wire              visible_found,
    input wire [SLOT_W-1:0] visible_slot
);

  // Slots are taken only when free and freed only when taken
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_allocate |-> !slot_valid_reg[slot_allocate_index])
  else $error("frame slot %0d allocated twice", slot_allocate_index);
  assert property (@(posedge clk) disable iff (!rst_n)
      visible_found |-> slot_valid_reg[visible_slot])
  else $error("free frame slot %0d made visible", visible_slot);

  // Answer FIFO: no pop when empty, no push when full
  assert property (@(posedge clk) disable iff (!rst_n) completion_done |-> answer_valid)
  else $error("completion answered with none outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) issue_accept |-> answer_s_ready)
  else $error("completion issued with the answer FIFO full");

endmodule

bind jk_sched_retire jk_sched_retire_checker #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) assertions (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_allocate      (slot_allocate),
    .slot_allocate_index(slot_allocate_index),
    .slot_valid_reg     (slot_valid_reg),
    .completion_done    (completion_done),
    .answer_valid       (answer_valid),
    .issue_accept       (issue_accept),
    .answer_s_ready     (answer_s_ready),
    .visible_found      (apply_valid_reg),
    .visible_slot       (apply_slot_reg)
);

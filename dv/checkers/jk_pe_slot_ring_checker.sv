// =============================================================================
// jk_pe_slot_ring_checker.sv
// Assertions bound to the token slot ring
// =============================================================================

module jk_pe_slot_ring_checker #(
    parameter SLOT_W = 2
) (
    input wire                     clk,
    input wire                     unit_rst_n,
    input wire                     slice_start,
    input wire                     halted,
    input wire                     allocate,
    input wire [(1 << SLOT_W)-1:0] slot_complete,
    input wire [(1 << SLOT_W)-1:0] slot_live,
    input wire                     slot_trim,
    input wire                     token_pop,
    input wire [       SLOT_W-1:0] slot_head_reg,
    input wire [       SLOT_W-1:0] slot_tail_reg,
    input wire [         SLOT_W:0] slot_count_reg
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

  localparam SLOT_COUNT = 1 << SLOT_W;
  localparam [SLOT_W:0] SLOTS = SLOT_COUNT;

  // ===========================================================================
  // Ring invariants
  // ===========================================================================
  a_count_bound :
  assert property (@(posedge clk) slot_count_reg <= SLOTS);

  a_tail_follows_head :
  assert property (@(posedge clk)
      slot_tail_reg == slot_head_reg + slot_count_reg[SLOT_W-1:0]);

  // Live slots run from the head, as many as the count
  wire [2*SLOT_COUNT-1:0] live_from_head = {slot_live, slot_live} >> slot_head_reg;
  wire [  SLOT_COUNT-1:0] live_expected = ~({SLOT_COUNT{1'b1}} << slot_count_reg);
  a_live_contiguous :
  assert property (@(posedge clk)
      live_from_head[SLOT_COUNT-1:0] == live_expected);

  // ===========================================================================
  // Allocation, pop and trim
  // ===========================================================================
  a_allocate_room :
  assert property (@(posedge clk) allocate |-> slot_count_reg < SLOTS);

  a_pop_live :
  assert property (@(posedge clk)
      token_pop |-> (slot_count_reg != {(SLOT_W + 1) {1'b0}}) && slot_complete[slot_head_reg]);

  a_trim_halted :
  assert property (@(posedge clk)
      slot_trim |-> halted && (slot_count_reg != {(SLOT_W + 1) {1'b0}}));

  // Nothing is taken while trimming, or the tail would move both ways
  a_trim_alone :
  assert property (@(posedge clk) slot_trim |-> !allocate);

  // The slot given back is the newest one
  a_trim_newest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || $sampled(slice_start))
      slot_trim && !token_pop |=> slot_tail_reg == $past(
      slot_tail_reg
  ) - 1'b1);

endmodule

bind jk_pe_slot_ring jk_pe_slot_ring_checker #(
    .SLOT_W(SLOT_W)
) checker_instance (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .slice_start   (slice_start),
    .halted        (halted),
    .allocate      (allocate),
    .slot_complete (slot_complete),
    .slot_live     (slot_live),
    .slot_trim     (slot_trim),
    .token_pop     (token_pop),
    .slot_head_reg (slot_head_reg),
    .slot_tail_reg (slot_tail_reg),
    .slot_count_reg(slot_count_reg)
);

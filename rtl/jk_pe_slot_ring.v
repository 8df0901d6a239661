// =============================================================================
// jk_pe_slot_ring.v
// Token slot ring shared by partitions 2 and 3
// =============================================================================

module jk_pe_slot_ring #(
    parameter SLOT_W = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     slice_start,
    input  wire                     halted,
    input  wire                     allocate,
    input  wire [(1 << SLOT_W)-1:0] slot_complete,
    output wire [       SLOT_W-1:0] slot_head,
    output wire [       SLOT_W-1:0] slot_tail,
    output wire [         SLOT_W:0] slot_count,
    output wire                     head_valid,
    input  wire                     head_ready
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam SLOT_COUNT = 1 << SLOT_W;
  localparam COUNT_W = SLOT_W + 1;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [    SLOT_W-1:0] slot_head_reg;
  reg  [    SLOT_W-1:0] slot_tail_reg;
  reg  [   COUNT_W-1:0] slot_count_reg;

  // ===========================================================================
  // Live slots
  // ===========================================================================
  wire                  token_pop = head_valid && head_ready;
  wire [SLOT_COUNT-1:0] slot_live;
  genvar slot;
  generate
    for (slot = 0; slot < SLOT_COUNT; slot = slot + 1) begin : g_live
      wire [SLOT_W-1:0] distance = slot[SLOT_W-1:0] - slot_head_reg;
      assign slot_live[slot] = {1'b0, distance} < slot_count_reg;
    end
  endgenerate

  // A halted partition keeps only the finished tokens ahead of the first
  // unfinished one. The rest belong to the abandoned CTU and are given back
  // from the tail, one a cycle.
  wire slot_trim = halted && ((slot_live & ~slot_complete) != {SLOT_COUNT{1'b0}});

  // ===========================================================================
  // Head, tail and count
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      slot_head_reg  <= {SLOT_W{1'b0}};
      slot_tail_reg  <= {SLOT_W{1'b0}};
      slot_count_reg <= {COUNT_W{1'b0}};
    end else begin
      slot_head_reg <= slot_head_reg + {{(SLOT_W - 1) {1'b0}}, token_pop};
      slot_tail_reg <= slot_tail_reg + {{(SLOT_W - 1) {1'b0}}, allocate} -
          {{(SLOT_W - 1) {1'b0}}, slot_trim};
      slot_count_reg <= slot_count_reg + {{SLOT_W{1'b0}}, allocate} -
          {{SLOT_W{1'b0}}, token_pop} - {{SLOT_W{1'b0}}, slot_trim};
    end
  end

  assign slot_head  = slot_head_reg;
  assign slot_tail  = slot_tail_reg;
  assign slot_count = slot_count_reg;
  assign head_valid = (slot_count_reg != {COUNT_W{1'b0}}) && slot_complete[slot_head_reg];

endmodule

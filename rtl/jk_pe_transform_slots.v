// =============================================================================
// jk_pe_transform_slots.v
// Token slots of partition 2, filled in place
// =============================================================================

`include "jk_defs.vh"

module jk_pe_transform_slots (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   slice_start,
    input  wire                   halted,
    // Allocation in syntax order
    input  wire                   allocate,
    input  wire                   allocate_end,
    output wire [            1:0] slot_tail,
    output wire [            2:0] slot_count,
    // TU written by the FSM
    input  wire                   tu_write,
    input  wire [            1:0] tu_slot,
    input  wire [           21:0] tu_payload,
    input  wire                   tu_finished,
    // Suffix bins returned by the decoder
    input  wire                   fill_valid,
    input  wire [            1:0] fill_slot,
    input  wire                   fill_x,
    input  wire                   fill_y,
    input  wire                   fill_complete,
    input  wire [            4:0] fill_field,
    // Tokens
    output wire                   m_token_valid,
    input  wire                   m_token_ready,
    output wire [`JK_TOKEN_W-1:0] m_token_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam SLOT_COUNT = 4;
  localparam SLOT_W = 2;
  localparam PAYLOAD_W = 22;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [SLOT_COUNT-1:0] slot_end_reg;
  reg  [SLOT_COUNT-1:0] slot_complete_reg;
  reg  [ PAYLOAD_W-1:0] slot_payload_reg  [0:SLOT_COUNT-1];

  // ===========================================================================
  // Slots
  // ===========================================================================
  // Slots are taken in syntax order and filled in place, since a TU's last
  // position is complete only when its suffix bins return.
  wire [    SLOT_W-1:0] slot_head;

  jk_pe_slot_ring #(
      .SLOT_W(SLOT_W)
  ) ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_start  (slice_start),
      .halted       (halted),
      .allocate     (allocate),
      .slot_complete(slot_complete_reg),
      .slot_head    (slot_head),
      .slot_tail    (slot_tail),
      .slot_count   (slot_count),
      .head_valid   (m_token_valid),
      .head_ready   (m_token_ready)
  );

  integer index;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      slot_complete_reg <= {SLOT_COUNT{1'b0}};
      slot_end_reg      <= {SLOT_COUNT{1'b0}};
      for (index = 0; index < SLOT_COUNT; index = index + 1) begin
        slot_payload_reg[index] <= {PAYLOAD_W{1'b0}};
      end
    end else begin
      for (index = 0; index < SLOT_COUNT; index = index + 1) begin
        if (allocate && (slot_tail == index[SLOT_W-1:0])) begin
          slot_complete_reg[index] <= allocate_end;
          slot_end_reg[index]      <= allocate_end;
        end
        if (tu_write && (tu_slot == index[SLOT_W-1:0])) begin
          slot_payload_reg[index] <= tu_payload;
          if (tu_finished) begin
            slot_complete_reg[index] <= 1'b1;
          end
        end
        if (fill_valid && (fill_slot == index[SLOT_W-1:0])) begin
          if (fill_x) begin
            slot_payload_reg[index][9:5] <= slot_payload_reg[index][9:5] | fill_field;
          end
          if (fill_y) begin
            slot_payload_reg[index][4:0] <= slot_payload_reg[index][4:0] | fill_field;
          end
          if (fill_complete) begin
            slot_complete_reg[index] <= 1'b1;
          end
        end
      end
    end
  end

  assign m_token_data = slot_end_reg[slot_head] ? {`JK_TOKEN_CTU_END, 64'd0} : {
    `JK_TOKEN_TU, `JK_RECORD_TU, slot_payload_reg[slot_head], 38'd0
  };

endmodule

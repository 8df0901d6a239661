// =============================================================================
// jk_pe_significance_template.v
// Context of a significance flag from its template
// =============================================================================

`include "jk_defs.vh"

module jk_pe_significance_template (
    input  wire [`JK_CONTEXT_INDEX_W-1:0] set_base,
    input  wire                           neighbor,
    input  wire                           group_zero,
    input  wire                           first,
    input  wire [                    3:0] flag_position,
    input  wire [                   15:3] group_map,
    output wire [`JK_CONTEXT_INDEX_W-1:0] flag_context
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [`JK_CONTEXT_INDEX_W-1:0] REGION_STEP = 7'd6;
  localparam [`JK_CONTEXT_INDEX_W-1:0] NEIGHBOR_STEP = 7'd3;

  // ===========================================================================
  // Template
  // ===========================================================================
  // Template of position i: (x + 2, y), (x, y + 2) and (x + 1, y + 1)
  function [2:0] template_bits;
    input [3:0] position;
    input [15:3] map;
    begin
      case (position)
        4'd0: template_bits = {map[5], map[3], map[4]};
        4'd1: template_bits = {map[8], map[6], map[7]};
        4'd2: template_bits = {map[9], map[7], map[8]};
        4'd3: template_bits = {map[11], map[10], 1'b0};
        4'd4: template_bits = {map[12], map[10], map[11]};
        4'd5: template_bits = {map[11], map[12], 1'b0};
        4'd6: template_bits = {map[13], 1'b0, 1'b0};
        4'd7: template_bits = {map[14], map[13], 1'b0};
        4'd8: template_bits = {map[13], map[14], 1'b0};
        4'd9: template_bits = {map[14], 1'b0, 1'b0};
        4'd10: template_bits = {map[15], 1'b0, 1'b0};
        4'd11: template_bits = {map[15], 1'b0, 1'b0};
        4'd12: template_bits = {map[15], 1'b0, 1'b0};
        4'd13: template_bits = {1'b0, 1'b0, 1'b0};
        4'd14: template_bits = {1'b0, 1'b0, 1'b0};
        4'd15: template_bits = {1'b0, 1'b0, 1'b0};
        default: template_bits = 3'd0;
      endcase
    end
  endfunction

  function [1:0] template_count;
    input [3:0] position;
    input [15:3] map;
    reg [2:0] bits;
    begin
      bits = template_bits(position, map);
      template_count = (bits[0] + bits[1] + bits[2] > 2'd1) ? 2'd2 : {1'b0, |bits};
    end
  endfunction


  // ===========================================================================
  // Context
  // ===========================================================================
  wire [`JK_CONTEXT_INDEX_W-1:0] group_base = set_base + (neighbor ? NEIGHBOR_STEP : 7'd0) +
      (group_zero ? 7'd0 : {REGION_STEP[5:0], 1'b0});
  wire [1:0] count = first ? 2'd0 : template_count(flag_position, group_map);
  wire [`JK_CONTEXT_INDEX_W-1:0] region_offset =
      (group_zero && (flag_position >= 4'd3)) ? REGION_STEP : 7'd0;

  // The count only selects among the sums, which are formed beside it
  wire [`JK_CONTEXT_INDEX_W-1:0] region_base = group_base + region_offset;
  wire [`JK_CONTEXT_INDEX_W-1:0] region_one = region_base + 7'd1;
  wire [`JK_CONTEXT_INDEX_W-1:0] region_two = region_base + 7'd2;

  assign flag_context = count[1] ? region_two : count[0] ? region_one : region_base;

endmodule

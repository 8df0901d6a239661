// =============================================================================
// jk_pe_transform_node.v
// Current CU and transform node of partition 2
// =============================================================================

`include "jk_defs.vh"

module jk_pe_transform_node (
    input  wire        clk,
    input  wire        rst_n,
    // CU descriptor
    input  wire        cu_take,
    input  wire [ 2:0] cu_x_in,
    input  wire [ 2:0] cu_y_in,
    input  wire [ 1:0] cu_size_in,
    input  wire        cu_last_in,
    // Next node and last position from the FSM
    input  wire [ 7:0] node_z_next,
    input  wire [ 1:0] node_size_next,
    input  wire [ 1:0] component_next,
    input  wire [ 2:0] prefix_bin_next,
    input  wire [ 2:0] prefix_x_next,
    input  wire [ 2:0] prefix_y_next,
    input  wire        cbf_cr_next,
    input  wire        tu_slot_load,
    input  wire [ 1:0] slot_tail,
    input  wire [ 2:0] payload_x,
    input  wire [ 2:0] payload_y,
    // Current CU
    output wire [ 1:0] cu_size,
    output wire        cu_last,
    output wire [ 1:0] cu_first_size,
    // Current node and TU
    output wire [ 7:0] node_z,
    output wire [ 1:0] node_size,
    output wire [ 1:0] component,
    output wire [ 2:0] prefix_bin,
    output wire [ 2:0] prefix_x,
    output wire [ 2:0] prefix_y,
    output wire        cbf_cr,
    output wire [ 1:0] tu_slot,
    output wire        tree_end,
    output wire        node_depth_zero,
    output wire [ 7:0] node_next_z,
    output wire [ 1:0] node_next_size,
    output wire [ 2:0] prefix_limit,
    output wire [21:0] tu_payload
);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Coordinate of a prefix before its suffix
  function [4:0] prefix_base;
    input [2:0] prefix;
    begin
      prefix_base = (prefix < 3'd2) ? {2'b00, prefix} : (5'd1 << (prefix - 3'd1));
    end
  endfunction

  // Largest node size code whose grid the z index is aligned to
  function [1:0] z_alignment;
    input [5:0] z;
    begin
      if (z[5:0] == 6'd0) z_alignment = 2'd3;
      else if (z[3:0] == 4'd0) z_alignment = 2'd2;
      else if (z[1:0] == 2'd0) z_alignment = 2'd1;
      else z_alignment = 2'd0;
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [2:0] cu_x_reg;
  reg [2:0] cu_y_reg;
  reg [1:0] cu_size_reg;
  reg       cu_last_reg;
  reg [7:0] node_z_reg;
  reg [1:0] node_size_reg;

  // Copy of the node size for the geometry below, so that the size the
  // request logic reads drives only that logic. The attribute keeps
  // synthesis from joining the equal registers.
  (* dont_touch = "true" *)
  reg [1:0] geometry_size_reg;
  reg [1:0] component_reg;
  reg [2:0] prefix_bin_reg;
  reg [2:0] prefix_x_reg;
  reg [2:0] prefix_y_reg;
  reg       cbf_cr_reg;
  reg [1:0] tu_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cu_x_reg          <= 3'd0;
      cu_y_reg          <= 3'd0;
      cu_size_reg       <= 2'd0;
      cu_last_reg       <= 1'b0;
      node_z_reg        <= 8'd0;
      node_size_reg     <= 2'd0;
      geometry_size_reg <= 2'd0;
      component_reg     <= `JK_COMPONENT_LUMA;
      prefix_bin_reg    <= 3'd0;
      prefix_x_reg      <= 3'd0;
      prefix_y_reg      <= 3'd0;
      cbf_cr_reg        <= 1'b0;
      tu_slot_reg       <= 2'd0;
    end else begin
      if (cu_take) begin
        cu_x_reg    <= cu_x_in;
        cu_y_reg    <= cu_y_in;
        cu_size_reg <= cu_size_in;
        cu_last_reg <= cu_last_in;
      end
      node_z_reg        <= node_z_next;
      node_size_reg     <= node_size_next;
      geometry_size_reg <= node_size_next;
      component_reg     <= component_next;
      prefix_bin_reg    <= prefix_bin_next;
      prefix_x_reg      <= prefix_x_next;
      prefix_y_reg      <= prefix_y_next;
      cbf_cr_reg        <= cbf_cr_next;
      if (tu_slot_load) begin
        tu_slot_reg <= slot_tail;
      end
    end
  end

  assign cu_size    = cu_size_reg;
  assign cu_last    = cu_last_reg;
  assign node_z     = node_z_reg;
  assign node_size  = node_size_reg;
  assign component  = component_reg;
  assign prefix_bin = prefix_bin_reg;
  assign prefix_x   = prefix_x_reg;
  assign prefix_y   = prefix_y_reg;
  assign cbf_cr     = cbf_cr_reg;
  assign tu_slot    = tu_slot_reg;

  // ===========================================================================
  // Geometry of the current CU and node
  // ===========================================================================
  wire [8:0] node_z_after = {1'b0, node_z_reg} + (9'd1 << {geometry_size_reg, 1'b0});
  wire [8:0] cu_area = 9'd4 << {cu_size_reg, 1'b0};
  wire [1:0] node_alignment = z_alignment(node_z_after[5:0]);
  wire [1:0] node_size_after = (node_alignment < cu_first_size) ? node_alignment : cu_first_size;

  assign cu_first_size   = (cu_size_reg == 2'd3) ? 2'd3 : cu_size_reg + 2'd1;
  assign tree_end        = node_z_after == cu_area;
  assign node_depth_zero = {1'b0, geometry_size_reg} == {1'b0, cu_size_reg} + 3'd1;
  assign node_next_z     = tree_end ? node_z_reg : node_z_after[7:0];
  assign node_next_size  = tree_end ? geometry_size_reg : node_size_after;

  // ===========================================================================
  // Last position of the TU in progress
  // ===========================================================================
  wire [1:0] tu_size = (component_reg == `JK_COMPONENT_LUMA) ? geometry_size_reg : cu_size_reg;
  wire [3:0] tu_luma_x = {cu_x_reg, 1'b0} + {node_z_reg[6], node_z_reg[4], node_z_reg[2],
      node_z_reg[0]};
  wire [3:0] tu_luma_y = {cu_y_reg, 1'b0} + {node_z_reg[7], node_z_reg[5], node_z_reg[3],
      node_z_reg[1]};
  wire [3:0] tu_x = (component_reg == `JK_COMPONENT_LUMA) ? tu_luma_x : {1'b0, cu_x_reg};
  wire [3:0] tu_y = (component_reg == `JK_COMPONENT_LUMA) ? tu_luma_y : {1'b0, cu_y_reg};

  assign prefix_limit = {1'b0, tu_size} + 3'd2;
  assign tu_payload = {
    component_reg, tu_size, tu_x, tu_y, prefix_base(payload_x), prefix_base(payload_y)
  };

endmodule

// =============================================================================
// jk_pe_modes_context.v
// Neighbor properties and contexts of partition 0
// =============================================================================

`include "jk_defs.vh"

module jk_pe_modes_context (
    input  wire                           clk,
    input  wire                           rst_n,
    // CTU
    input  wire                           ctu_begin,
    input  wire                           ctu_end,
    input  wire                           first_column,
    input  wire                           first_frame_row,
    input  wire                           last_frame_row,
    input  wire [                    3:0] width_left,
    input  wire [                    3:0] height_left,
    input  wire [                    5:0] z_last,
    // Current node
    input  wire [                    5:0] node_z,
    input  wire [                    2:0] node_x,
    input  wire [                    2:0] node_y,
    input  wire [                    1:0] node_depth,
    input  wire [                    1:0] grid_depth,
    input  wire [                    1:0] child_depth,
    output wire [                    1:0] node_kind_now,
    output wire [`JK_CONTEXT_INDEX_W-1:0] node_split_context,
    output wire [`JK_CONTEXT_INDEX_W-1:0] child_split_context,
    output wire [`JK_CONTEXT_INDEX_W-1:0] node_skip_context,
    output wire [`JK_CONTEXT_INDEX_W-1:0] node_mode_context,
    // Following node, now and registered
    output wire [                    5:0] follow_z,
    output wire [                    1:0] follow_depth,
    output wire                           follow_end,
    output wire [                    5:0] held_z,
    output wire [                    1:0] held_depth,
    output wire [                    1:0] held_kind,
    output wire                           held_end,
    output wire [`JK_CONTEXT_INDEX_W-1:0] held_split_context,
    output wire [`JK_CONTEXT_INDEX_W-1:0] held_skip_context,
    output wire [`JK_CONTEXT_INDEX_W-1:0] held_coded_context,
    // Finished CU
    input  wire                           unit_done,
    input  wire                           unit_skip,
    input  wire                           unit_intra,
    // Neighbor properties
    input  wire [                   63:0] s_above_data,
    output wire                           m_below_valid,
    input  wire                           m_below_ready,
    output wire [                   63:0] m_below_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Contexts
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_SKIP = 7'd9;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_PREDICTION = 7'd12;

  // Node kinds
  `include "jk_pe_modes_kinds.vh"

  // ===========================================================================
  // Node helpers
  // ===========================================================================
  function [1:0] node_kind;
    input [2:0] x;
    input [2:0] y;
    input [1:0] depth;
    input [3:0] width_limit;
    input [3:0] height_limit;
    reg [3:0] size8;
    begin
      size8 = 4'd8 >> depth;
      if (({1'b0, x} >= width_limit) || ({1'b0, y} >= height_limit)) begin
        node_kind = KIND_OUTSIDE;
      end else if (depth == 2'd3) begin
        node_kind = KIND_UNIT;
      end else if (({1'b0, x} + size8 <= width_limit) && ({1'b0, y} + size8 <= height_limit)) begin
        node_kind = KIND_SPLIT;
      end else begin
        node_kind = KIND_IMPLICIT;
      end
    end
  endfunction

  // Depth of the node that follows a finished one at the given z index
  function [1:0] climb_depth;
    input [1:0] depth;
    input [5:0] z;
    reg [1:0] result;
    begin
      result = depth;
      if ((result == 2'd3) && (z[1:0] == 2'd0)) result = 2'd2;
      if ((result == 2'd2) && (z[3:2] == 2'd0)) result = 2'd1;
      if ((result == 2'd1) && (z[5:4] == 2'd0)) result = 2'd0;
      climb_depth = result;
    end
  endfunction

  // Block (x, y) inside the aligned node at (origin_x, origin_y)
  function covers;
    input [2:0] x;
    input [2:0] y;
    input [2:0] origin_x;
    input [2:0] origin_y;
    input [1:0] depth;
    reg [2:0] keep;
    begin
      keep   = {depth != 2'd0, depth[1], depth == 2'd3};
      covers = (((x ^ origin_x) & keep) == 3'd0) && (((y ^ origin_y) & keep) == 3'd0);
    end
  endfunction

  function [`JK_CONTEXT_INDEX_W-1:0] split_context;
    input [1:0] depth;
    input [1:0] left_depth;
    input [1:0] above_depth;
    begin
      split_context = {3'd0, depth, 2'b00} - {5'd0, depth} +
          {6'd0, left_depth > depth} + {6'd0, above_depth > depth};
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Properties: the CTU grid, the left column and the row above
  reg [                  255:0] grid_reg;
  reg [                  255:0] grid_next;
  reg [                   31:0] left_column_reg;
  reg [                   31:0] above_row_reg;

  // The node after the current one and its requests
  reg [                    5:0] follow_z_reg;
  reg [                    1:0] follow_depth_reg;
  reg [                    1:0] follow_kind_reg;
  reg                           follow_end_reg;
  reg [`JK_CONTEXT_INDEX_W-1:0] follow_split_context_reg;
  reg [`JK_CONTEXT_INDEX_W-1:0] follow_skip_context_reg;
  reg [`JK_CONTEXT_INDEX_W-1:0] follow_coded_context_reg;

  // Below properties
  reg                           below_valid_reg;
  reg [                   63:0] below_data_reg;

  // ===========================================================================
  // Current node and its neighbors
  // ===========================================================================
  assign node_kind_now = node_kind(node_x, node_y, node_depth, width_left, height_left);

  wire [3:0] node_left = (node_x == 3'd0) ? left_column_reg[{node_y, 2'b00}+:4] :
      grid_reg[{node_y, node_x - 3'd1, 2'b00}+:4];
  wire [3:0] node_above = (node_y == 3'd0) ? above_row_reg[{node_x, 2'b00}+:4] :
      grid_reg[{node_y - 3'd1, node_x, 2'b00}+:4];

  // Property fields: intra, skip, depth
  assign node_split_context  = split_context(node_depth, node_left[1:0], node_above[1:0]);
  assign child_split_context = split_context(child_depth, node_left[1:0], node_above[1:0]);
  assign node_skip_context   = CONTEXT_SKIP + {6'd0, node_left[2]} + {6'd0, node_above[2]};
  assign node_mode_context   = CONTEXT_PREDICTION + {6'd0, node_left[3]} + {6'd0, node_above[3]};

  // ===========================================================================
  // Following node, registered one cycle ahead of the CU's last result
  // ===========================================================================
  // The properties of the current CU are not in the grid yet, so a neighbor
  // inside it takes its depth now and its skip flag per outcome.
  reg [6:0] advance;
  always @(*) begin
    case (node_depth)
      2'd0:    advance = 7'd64;
      2'd1:    advance = 7'd16;
      2'd2:    advance = 7'd4;
      default: advance = 7'd1;
    endcase
  end

  wire [6:0] follow_z_wide = {1'b0, node_z} + advance;
  assign follow_end = follow_z_wide > {1'b0, z_last};
  assign follow_z = follow_z_wide[5:0];
  assign follow_depth = climb_depth(node_depth, follow_z);
  wire [2:0] follow_x = {follow_z[4], follow_z[2], follow_z[0]};
  wire [2:0] follow_y = {follow_z[5], follow_z[3], follow_z[1]};
  wire [1:0] follow_kind = node_kind(follow_x, follow_y, follow_depth, width_left, height_left);

  wire follow_left_in_unit = (follow_x != 3'd0) && covers(
      follow_x - 3'd1, follow_y, node_x, node_y, node_depth
  );
  wire follow_above_in_unit = (follow_y != 3'd0) && covers(
      follow_x, follow_y - 3'd1, node_x, node_y, node_depth
  );

  wire [2:0] follow_left_grid = (follow_x == 3'd0) ? left_column_reg[{follow_y, 2'b00}+:3] :
      grid_reg[{follow_y, follow_x - 3'd1, 2'b00}+:3];
  wire [2:0] follow_above_grid = (follow_y == 3'd0) ? above_row_reg[{follow_x, 2'b00}+:3] :
      grid_reg[{follow_y - 3'd1, follow_x, 2'b00}+:3];

  wire [1:0] follow_left_depth = follow_left_in_unit ? node_depth : follow_left_grid[1:0];
  wire [1:0] follow_above_depth = follow_above_in_unit ? node_depth : follow_above_grid[1:0];
  wire follow_left_skip = !follow_left_in_unit && follow_left_grid[2];
  wire follow_above_skip = !follow_above_in_unit && follow_above_grid[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      follow_z_reg             <= 6'd0;
      follow_depth_reg         <= 2'd0;
      follow_kind_reg          <= 2'd0;
      follow_end_reg           <= 1'b0;
      follow_split_context_reg <= {`JK_CONTEXT_INDEX_W{1'b0}};
      follow_skip_context_reg  <= {`JK_CONTEXT_INDEX_W{1'b0}};
      follow_coded_context_reg <= {`JK_CONTEXT_INDEX_W{1'b0}};
    end else begin
      follow_z_reg <= follow_z;
      follow_depth_reg <= follow_depth;
      follow_kind_reg <= follow_kind;
      follow_end_reg <= follow_end;
      follow_split_context_reg <= split_context(
          follow_depth, follow_left_depth, follow_above_depth
      );
      follow_skip_context_reg  <= CONTEXT_SKIP +
          {6'd0, follow_left_skip || follow_left_in_unit} +
          {6'd0, follow_above_skip || follow_above_in_unit};
      follow_coded_context_reg <= CONTEXT_SKIP + {6'd0, follow_left_skip} + {6'd0, follow_above_skip};
    end
  end

  assign held_z = follow_z_reg;
  assign held_depth = follow_depth_reg;
  assign held_kind = follow_kind_reg;
  assign held_end = follow_end_reg;
  assign held_split_context = follow_split_context_reg;
  assign held_skip_context = follow_skip_context_reg;
  assign held_coded_context = follow_coded_context_reg;

  // ===========================================================================
  // Property grid
  // ===========================================================================
  integer block;
  always @(*) begin
    grid_next = grid_reg;
    if (unit_done) begin
      for (block = 0; block < 64; block = block + 1) begin
        if (covers(block[2:0], block[5:3], node_x, node_y, grid_depth)) begin
          grid_next[4*block+:4] = {unit_intra, unit_skip, grid_depth};
        end
      end
    end
  end

  always @(posedge clk) begin
    grid_reg <= grid_next;
  end

  // The left column comes from the CTU before in the row, if there is one
  integer line;
  always @(posedge clk) begin
    if (ctu_end) begin
      for (line = 0; line < 8; line = line + 1) begin
        left_column_reg[4*line+:4] <= grid_reg[4*(8*line+7)+:4];
      end
    end else if (ctu_begin && first_column) begin
      left_column_reg <= 32'd0;
    end
  end

  always @(posedge clk) begin
    if (ctu_begin) begin
      for (line = 0; line < 8; line = line + 1) begin
        above_row_reg[4*line+:4] <= first_frame_row ? 4'd0 : s_above_data[8*line+:4];
      end
    end
  end

  // ===========================================================================
  // Below properties
  // ===========================================================================
  reg [63:0] below_data;
  always @(*) begin
    below_data = 64'd0;
    for (line = 0; line < 8; line = line + 1) begin
      if (line < width_left) begin
        below_data[8*line+:8] = {4'd0, grid_reg[4*(56+line)+:4]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      below_valid_reg <= 1'b0;
    end else if (ctu_end && !last_frame_row) begin
      below_valid_reg <= 1'b1;
    end else if (m_below_ready) begin
      below_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ctu_end && !last_frame_row) begin
      below_data_reg <= below_data;
    end
  end

  assign m_below_valid = below_valid_reg;
  assign m_below_data  = below_data_reg;

endmodule

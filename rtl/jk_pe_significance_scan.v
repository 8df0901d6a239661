// =============================================================================
// jk_pe_significance_scan.v
// Diagonal scan tables of significance groups
// =============================================================================

module jk_pe_significance_scan (
    // Last position of an input TU
    input  wire [1:0] last_size,
    input  wire [4:0] last_x,
    input  wire [4:0] last_y,
    output wire [5:0] last_group,
    output wire [3:0] last_position,
    // Group before the current one in scan order
    input  wire [1:0] follow_size,
    input  wire [5:0] follow_group,
    output wire [2:0] follow_x,
    output wire [2:0] follow_y
);

  // ===========================================================================
  // Scan tables
  // ===========================================================================
  // Group (x, y) at index g of the up-right diagonal scan of a TU of 4 << size
  function [5:0] group_position;
    input [1:0] size;
    input [5:0] group;
    begin
      case ({
        size, group
      })
        {2'd0, 6'd0} : group_position = {3'd0, 3'd0};
        {2'd1, 6'd0} : group_position = {3'd0, 3'd0};
        {2'd1, 6'd1} : group_position = {3'd0, 3'd1};
        {2'd1, 6'd2} : group_position = {3'd1, 3'd0};
        {2'd1, 6'd3} : group_position = {3'd1, 3'd1};
        {2'd2, 6'd0} : group_position = {3'd0, 3'd0};
        {2'd2, 6'd1} : group_position = {3'd0, 3'd1};
        {2'd2, 6'd2} : group_position = {3'd1, 3'd0};
        {2'd2, 6'd3} : group_position = {3'd0, 3'd2};
        {2'd2, 6'd4} : group_position = {3'd1, 3'd1};
        {2'd2, 6'd5} : group_position = {3'd2, 3'd0};
        {2'd2, 6'd6} : group_position = {3'd0, 3'd3};
        {2'd2, 6'd7} : group_position = {3'd1, 3'd2};
        {2'd2, 6'd8} : group_position = {3'd2, 3'd1};
        {2'd2, 6'd9} : group_position = {3'd3, 3'd0};
        {2'd2, 6'd10} : group_position = {3'd1, 3'd3};
        {2'd2, 6'd11} : group_position = {3'd2, 3'd2};
        {2'd2, 6'd12} : group_position = {3'd3, 3'd1};
        {2'd2, 6'd13} : group_position = {3'd2, 3'd3};
        {2'd2, 6'd14} : group_position = {3'd3, 3'd2};
        {2'd2, 6'd15} : group_position = {3'd3, 3'd3};
        {2'd3, 6'd0} : group_position = {3'd0, 3'd0};
        {2'd3, 6'd1} : group_position = {3'd0, 3'd1};
        {2'd3, 6'd2} : group_position = {3'd1, 3'd0};
        {2'd3, 6'd3} : group_position = {3'd0, 3'd2};
        {2'd3, 6'd4} : group_position = {3'd1, 3'd1};
        {2'd3, 6'd5} : group_position = {3'd2, 3'd0};
        {2'd3, 6'd6} : group_position = {3'd0, 3'd3};
        {2'd3, 6'd7} : group_position = {3'd1, 3'd2};
        {2'd3, 6'd8} : group_position = {3'd2, 3'd1};
        {2'd3, 6'd9} : group_position = {3'd3, 3'd0};
        {2'd3, 6'd10} : group_position = {3'd0, 3'd4};
        {2'd3, 6'd11} : group_position = {3'd1, 3'd3};
        {2'd3, 6'd12} : group_position = {3'd2, 3'd2};
        {2'd3, 6'd13} : group_position = {3'd3, 3'd1};
        {2'd3, 6'd14} : group_position = {3'd4, 3'd0};
        {2'd3, 6'd15} : group_position = {3'd0, 3'd5};
        {2'd3, 6'd16} : group_position = {3'd1, 3'd4};
        {2'd3, 6'd17} : group_position = {3'd2, 3'd3};
        {2'd3, 6'd18} : group_position = {3'd3, 3'd2};
        {2'd3, 6'd19} : group_position = {3'd4, 3'd1};
        {2'd3, 6'd20} : group_position = {3'd5, 3'd0};
        {2'd3, 6'd21} : group_position = {3'd0, 3'd6};
        {2'd3, 6'd22} : group_position = {3'd1, 3'd5};
        {2'd3, 6'd23} : group_position = {3'd2, 3'd4};
        {2'd3, 6'd24} : group_position = {3'd3, 3'd3};
        {2'd3, 6'd25} : group_position = {3'd4, 3'd2};
        {2'd3, 6'd26} : group_position = {3'd5, 3'd1};
        {2'd3, 6'd27} : group_position = {3'd6, 3'd0};
        {2'd3, 6'd28} : group_position = {3'd0, 3'd7};
        {2'd3, 6'd29} : group_position = {3'd1, 3'd6};
        {2'd3, 6'd30} : group_position = {3'd2, 3'd5};
        {2'd3, 6'd31} : group_position = {3'd3, 3'd4};
        {2'd3, 6'd32} : group_position = {3'd4, 3'd3};
        {2'd3, 6'd33} : group_position = {3'd5, 3'd2};
        {2'd3, 6'd34} : group_position = {3'd6, 3'd1};
        {2'd3, 6'd35} : group_position = {3'd7, 3'd0};
        {2'd3, 6'd36} : group_position = {3'd1, 3'd7};
        {2'd3, 6'd37} : group_position = {3'd2, 3'd6};
        {2'd3, 6'd38} : group_position = {3'd3, 3'd5};
        {2'd3, 6'd39} : group_position = {3'd4, 3'd4};
        {2'd3, 6'd40} : group_position = {3'd5, 3'd3};
        {2'd3, 6'd41} : group_position = {3'd6, 3'd2};
        {2'd3, 6'd42} : group_position = {3'd7, 3'd1};
        {2'd3, 6'd43} : group_position = {3'd2, 3'd7};
        {2'd3, 6'd44} : group_position = {3'd3, 3'd6};
        {2'd3, 6'd45} : group_position = {3'd4, 3'd5};
        {2'd3, 6'd46} : group_position = {3'd5, 3'd4};
        {2'd3, 6'd47} : group_position = {3'd6, 3'd3};
        {2'd3, 6'd48} : group_position = {3'd7, 3'd2};
        {2'd3, 6'd49} : group_position = {3'd3, 3'd7};
        {2'd3, 6'd50} : group_position = {3'd4, 3'd6};
        {2'd3, 6'd51} : group_position = {3'd5, 3'd5};
        {2'd3, 6'd52} : group_position = {3'd6, 3'd4};
        {2'd3, 6'd53} : group_position = {3'd7, 3'd3};
        {2'd3, 6'd54} : group_position = {3'd4, 3'd7};
        {2'd3, 6'd55} : group_position = {3'd5, 3'd6};
        {2'd3, 6'd56} : group_position = {3'd6, 3'd5};
        {2'd3, 6'd57} : group_position = {3'd7, 3'd4};
        {2'd3, 6'd58} : group_position = {3'd5, 3'd7};
        {2'd3, 6'd59} : group_position = {3'd6, 3'd6};
        {2'd3, 6'd60} : group_position = {3'd7, 3'd5};
        {2'd3, 6'd61} : group_position = {3'd6, 3'd7};
        {2'd3, 6'd62} : group_position = {3'd7, 3'd6};
        {2'd3, 6'd63} : group_position = {3'd7, 3'd7};
        default: group_position = 6'd0;
      endcase
    end
  endfunction

  // Scan index of group (x, y)
  function [5:0] group_index;
    input [1:0] size;
    input [2:0] x;
    input [2:0] y;
    begin
      case ({
        size, x, y
      })
        {2'd0, 3'd0, 3'd0} : group_index = 6'd0;
        {2'd1, 3'd0, 3'd0} : group_index = 6'd0;
        {2'd1, 3'd0, 3'd1} : group_index = 6'd1;
        {2'd1, 3'd1, 3'd0} : group_index = 6'd2;
        {2'd1, 3'd1, 3'd1} : group_index = 6'd3;
        {2'd2, 3'd0, 3'd0} : group_index = 6'd0;
        {2'd2, 3'd0, 3'd1} : group_index = 6'd1;
        {2'd2, 3'd1, 3'd0} : group_index = 6'd2;
        {2'd2, 3'd0, 3'd2} : group_index = 6'd3;
        {2'd2, 3'd1, 3'd1} : group_index = 6'd4;
        {2'd2, 3'd2, 3'd0} : group_index = 6'd5;
        {2'd2, 3'd0, 3'd3} : group_index = 6'd6;
        {2'd2, 3'd1, 3'd2} : group_index = 6'd7;
        {2'd2, 3'd2, 3'd1} : group_index = 6'd8;
        {2'd2, 3'd3, 3'd0} : group_index = 6'd9;
        {2'd2, 3'd1, 3'd3} : group_index = 6'd10;
        {2'd2, 3'd2, 3'd2} : group_index = 6'd11;
        {2'd2, 3'd3, 3'd1} : group_index = 6'd12;
        {2'd2, 3'd2, 3'd3} : group_index = 6'd13;
        {2'd2, 3'd3, 3'd2} : group_index = 6'd14;
        {2'd2, 3'd3, 3'd3} : group_index = 6'd15;
        {2'd3, 3'd0, 3'd0} : group_index = 6'd0;
        {2'd3, 3'd0, 3'd1} : group_index = 6'd1;
        {2'd3, 3'd1, 3'd0} : group_index = 6'd2;
        {2'd3, 3'd0, 3'd2} : group_index = 6'd3;
        {2'd3, 3'd1, 3'd1} : group_index = 6'd4;
        {2'd3, 3'd2, 3'd0} : group_index = 6'd5;
        {2'd3, 3'd0, 3'd3} : group_index = 6'd6;
        {2'd3, 3'd1, 3'd2} : group_index = 6'd7;
        {2'd3, 3'd2, 3'd1} : group_index = 6'd8;
        {2'd3, 3'd3, 3'd0} : group_index = 6'd9;
        {2'd3, 3'd0, 3'd4} : group_index = 6'd10;
        {2'd3, 3'd1, 3'd3} : group_index = 6'd11;
        {2'd3, 3'd2, 3'd2} : group_index = 6'd12;
        {2'd3, 3'd3, 3'd1} : group_index = 6'd13;
        {2'd3, 3'd4, 3'd0} : group_index = 6'd14;
        {2'd3, 3'd0, 3'd5} : group_index = 6'd15;
        {2'd3, 3'd1, 3'd4} : group_index = 6'd16;
        {2'd3, 3'd2, 3'd3} : group_index = 6'd17;
        {2'd3, 3'd3, 3'd2} : group_index = 6'd18;
        {2'd3, 3'd4, 3'd1} : group_index = 6'd19;
        {2'd3, 3'd5, 3'd0} : group_index = 6'd20;
        {2'd3, 3'd0, 3'd6} : group_index = 6'd21;
        {2'd3, 3'd1, 3'd5} : group_index = 6'd22;
        {2'd3, 3'd2, 3'd4} : group_index = 6'd23;
        {2'd3, 3'd3, 3'd3} : group_index = 6'd24;
        {2'd3, 3'd4, 3'd2} : group_index = 6'd25;
        {2'd3, 3'd5, 3'd1} : group_index = 6'd26;
        {2'd3, 3'd6, 3'd0} : group_index = 6'd27;
        {2'd3, 3'd0, 3'd7} : group_index = 6'd28;
        {2'd3, 3'd1, 3'd6} : group_index = 6'd29;
        {2'd3, 3'd2, 3'd5} : group_index = 6'd30;
        {2'd3, 3'd3, 3'd4} : group_index = 6'd31;
        {2'd3, 3'd4, 3'd3} : group_index = 6'd32;
        {2'd3, 3'd5, 3'd2} : group_index = 6'd33;
        {2'd3, 3'd6, 3'd1} : group_index = 6'd34;
        {2'd3, 3'd7, 3'd0} : group_index = 6'd35;
        {2'd3, 3'd1, 3'd7} : group_index = 6'd36;
        {2'd3, 3'd2, 3'd6} : group_index = 6'd37;
        {2'd3, 3'd3, 3'd5} : group_index = 6'd38;
        {2'd3, 3'd4, 3'd4} : group_index = 6'd39;
        {2'd3, 3'd5, 3'd3} : group_index = 6'd40;
        {2'd3, 3'd6, 3'd2} : group_index = 6'd41;
        {2'd3, 3'd7, 3'd1} : group_index = 6'd42;
        {2'd3, 3'd2, 3'd7} : group_index = 6'd43;
        {2'd3, 3'd3, 3'd6} : group_index = 6'd44;
        {2'd3, 3'd4, 3'd5} : group_index = 6'd45;
        {2'd3, 3'd5, 3'd4} : group_index = 6'd46;
        {2'd3, 3'd6, 3'd3} : group_index = 6'd47;
        {2'd3, 3'd7, 3'd2} : group_index = 6'd48;
        {2'd3, 3'd3, 3'd7} : group_index = 6'd49;
        {2'd3, 3'd4, 3'd6} : group_index = 6'd50;
        {2'd3, 3'd5, 3'd5} : group_index = 6'd51;
        {2'd3, 3'd6, 3'd4} : group_index = 6'd52;
        {2'd3, 3'd7, 3'd3} : group_index = 6'd53;
        {2'd3, 3'd4, 3'd7} : group_index = 6'd54;
        {2'd3, 3'd5, 3'd6} : group_index = 6'd55;
        {2'd3, 3'd6, 3'd5} : group_index = 6'd56;
        {2'd3, 3'd7, 3'd4} : group_index = 6'd57;
        {2'd3, 3'd5, 3'd7} : group_index = 6'd58;
        {2'd3, 3'd6, 3'd6} : group_index = 6'd59;
        {2'd3, 3'd7, 3'd5} : group_index = 6'd60;
        {2'd3, 3'd6, 3'd7} : group_index = 6'd61;
        {2'd3, 3'd7, 3'd6} : group_index = 6'd62;
        {2'd3, 3'd7, 3'd7} : group_index = 6'd63;
        default: group_index = 6'd0;
      endcase
    end
  endfunction

  // Scan index of position (x, y) in a group
  function [3:0] position_index;
    input [1:0] x;
    input [1:0] y;
    begin
      case ({
        x, y
      })
        {2'd0, 2'd0} : position_index = 4'd0;
        {2'd0, 2'd1} : position_index = 4'd1;
        {2'd1, 2'd0} : position_index = 4'd2;
        {2'd0, 2'd2} : position_index = 4'd3;
        {2'd1, 2'd1} : position_index = 4'd4;
        {2'd2, 2'd0} : position_index = 4'd5;
        {2'd0, 2'd3} : position_index = 4'd6;
        {2'd1, 2'd2} : position_index = 4'd7;
        {2'd2, 2'd1} : position_index = 4'd8;
        {2'd3, 2'd0} : position_index = 4'd9;
        {2'd1, 2'd3} : position_index = 4'd10;
        {2'd2, 2'd2} : position_index = 4'd11;
        {2'd3, 2'd1} : position_index = 4'd12;
        {2'd2, 2'd3} : position_index = 4'd13;
        {2'd3, 2'd2} : position_index = 4'd14;
        {2'd3, 2'd3} : position_index = 4'd15;
        default: position_index = 4'd0;
      endcase
    end
  endfunction

  // ===========================================================================
  // Lookups
  // ===========================================================================
  wire [5:0] follow_position = group_position(follow_size, follow_group);

  assign last_group    = group_index(last_size, last_x[4:2], last_y[4:2]);
  assign last_position = position_index(last_x[1:0], last_y[1:0]);
  assign follow_x      = follow_position[5:3];
  assign follow_y      = follow_position[2:0];

endmodule

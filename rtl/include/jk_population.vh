// =============================================================================
// jk_population.vh
// Population count of a 16-bit map
// =============================================================================

function [4:0] population;
  input [15:0] value;
  integer i;
  begin
    population = 5'd0;
    for (i = 0; i < 16; i = i + 1) population = population + {4'd0, value[i]};
  end
endfunction

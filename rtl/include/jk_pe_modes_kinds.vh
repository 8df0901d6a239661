// =============================================================================
// jk_pe_modes_kinds.vh
// Coding quadtree node kinds of partition 0
// =============================================================================

localparam [1:0] KIND_OUTSIDE = 2'd0;
localparam [1:0] KIND_IMPLICIT = 2'd1;
localparam [1:0] KIND_SPLIT = 2'd2;
localparam [1:0] KIND_UNIT = 2'd3;

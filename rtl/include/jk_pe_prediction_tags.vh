// =============================================================================
// jk_pe_prediction_tags.vh
// Syntax elements and request tags of partition 1
// =============================================================================

// Exp-Golomb prefix limit
localparam [4:0] PREFIX_LIMIT = 5'd16;

// Syntax elements, carried with each request to its result
localparam [ELEMENT_W-1:0] ELEMENT_INIT = 5'd0;
localparam [ELEMENT_W-1:0] ELEMENT_TERMINATE = 5'd1;
localparam [ELEMENT_W-1:0] ELEMENT_MERGE_FLAG = 5'd2;
localparam [ELEMENT_W-1:0] ELEMENT_MERGE_INDEX = 5'd3;
localparam [ELEMENT_W-1:0] ELEMENT_GREATER0_X = 5'd4;
localparam [ELEMENT_W-1:0] ELEMENT_GREATER0_Y = 5'd5;
localparam [ELEMENT_W-1:0] ELEMENT_GREATER1_X = 5'd6;
localparam [ELEMENT_W-1:0] ELEMENT_GREATER1_Y = 5'd7;
localparam [ELEMENT_W-1:0] ELEMENT_PREFIX = 5'd8;
localparam [ELEMENT_W-1:0] ELEMENT_SUFFIX = 5'd9;
localparam [ELEMENT_W-1:0] ELEMENT_SIGN_X = 5'd10;
localparam [ELEMENT_W-1:0] ELEMENT_SIGN_Y = 5'd11;
localparam [ELEMENT_W-1:0] ELEMENT_MVP = 5'd12;
localparam [ELEMENT_W-1:0] ELEMENT_MPM_FLAG = 5'd13;
localparam [ELEMENT_W-1:0] ELEMENT_MPM_INDEX = 5'd14;
localparam [ELEMENT_W-1:0] ELEMENT_REM_MODE = 5'd15;
localparam [ELEMENT_W-1:0] ELEMENT_CHROMA_FIRST = 5'd16;
localparam [ELEMENT_W-1:0] ELEMENT_CHROMA_MODE = 5'd17;

// Tag fields
localparam TAG_ELEMENT_LSB = 0;
localparam TAG_ELEMENT_MSB = ELEMENT_W - 1;
localparam TAG_AWAIT = ELEMENT_W;
localparam TAG_FIRST = ELEMENT_W + 1;
localparam TAG_FINAL_ZERO = ELEMENT_W + 2;
localparam TAG_FINAL_ONE = ELEMENT_W + 3;
localparam TAG_LAST_CHUNK = ELEMENT_W + 4;
localparam TAG_UNIT = ELEMENT_W + 5;
localparam TAG_FIRST_PREFIX = ELEMENT_W + 6;

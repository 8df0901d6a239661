// =============================================================================
// jk_pe_transform_states.vh
// FSM states of partition 2
// =============================================================================

localparam [4:0] STATE_IDLE = 5'd0;
localparam [4:0] STATE_INIT = 5'd1;
localparam [4:0] STATE_CU = 5'd2;
localparam [4:0] STATE_ROOT_WAIT = 5'd3;
localparam [4:0] STATE_NODE = 5'd4;
localparam [4:0] STATE_SPLIT_WAIT = 5'd5;
localparam [4:0] STATE_CBF_LUMA = 5'd6;
localparam [4:0] STATE_CBF_LUMA_WAIT = 5'd7;
localparam [4:0] STATE_CBF_CB = 5'd8;
localparam [4:0] STATE_CBF_CR = 5'd9;
localparam [4:0] STATE_CBF_CR_WAIT = 5'd10;
localparam [4:0] STATE_PREFIX_X = 5'd11;
localparam [4:0] STATE_PREFIX_X_WAIT = 5'd12;
localparam [4:0] STATE_PREFIX_Y = 5'd13;
localparam [4:0] STATE_PREFIX_Y_WAIT = 5'd14;
localparam [4:0] STATE_SUFFIX_X = 5'd15;
localparam [4:0] STATE_SUFFIX_Y = 5'd16;
localparam [4:0] STATE_TERMINATE = 5'd17;
localparam [4:0] STATE_CTU_END = 5'd18;
localparam [4:0] STATE_CAP = 5'd19;
localparam [4:0] STATE_DONE = 5'd20;
localparam [4:0] STATE_HALT = 5'd21;

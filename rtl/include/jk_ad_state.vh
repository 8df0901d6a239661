// =============================================================================
// jk_ad_state.vh
// Context bank word layout of the arithmetic decoder
// =============================================================================

`ifndef JK_AD_STATE_VH
`define JK_AD_STATE_VH

// Estimates, shifts, and the MPS and q >> 1 of the estimates
`define JK_STATE_P0_LSB        0
`define JK_STATE_P0_MSB        14
`define JK_STATE_P1_LSB        15
`define JK_STATE_P1_MSB        29
`define JK_STATE_S0_LSB        30
`define JK_STATE_S0_MSB        33
`define JK_STATE_S1_LSB        34
`define JK_STATE_S1_MSB        37
`define JK_STATE_MPS           38
`define JK_STATE_QHALF_LSB     39
`define JK_STATE_QHALF_MSB     43

`define JK_STATE_USED_W        44

`endif

// =============================================================================
// tb_jk_se_w2000.sv
// Slice-engine testbench in the MAX_WIDTH 2000 build
// =============================================================================

module tb_jk_se_w2000;

  tb_jk_se #(.MAX_WIDTH(2000)) bench ();

endmodule

// =============================================================================
// files.f
// Sources of the neighbor unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_se_neighbor.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_se_neighbor_checker.sv
dv/unit/jk_se_neighbor/tb_jk_se_neighbor.sv

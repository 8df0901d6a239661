// =============================================================================
// files.f
// Sources of the FIFO wrapper unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
dv/checkers/jk_fifo_checker.sv
dv/unit/jk_fifo/tb_jk_fifo.sv

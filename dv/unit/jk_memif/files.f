// =============================================================================
// files.f
// Sources of the memory interface unit test
// =============================================================================
+incdir+rtl/include
+incdir+dv/checkers
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_memif_read.v
rtl/jk_memif_write.v
rtl/jk_memif.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_memif_checker.sv
dv/unit/jk_memif/tb_jk_memif.sv

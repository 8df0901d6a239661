// =============================================================================
// files.f
// Sources of the record writer unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_memif_write.v
rtl/jk_rec.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_rec_checker.sv
dv/unit/jk_rec/tb_jk_rec.sv

// =============================================================================
// files.f
// Sources of the record writer unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_rec.v
dv/checkers/jk_rec_checker.sv
dv/unit/jk_rec/tb_jk_rec.sv

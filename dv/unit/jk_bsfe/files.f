// =============================================================================
// files.f
// Sources of the bitstream front end unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_bsfe_stream.v
rtl/jk_bsfe.v
dv/checkers/jk_bsfe_checker.sv
dv/unit/jk_bsfe/tb_jk_bsfe.sv

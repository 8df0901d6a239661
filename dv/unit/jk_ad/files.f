// =============================================================================
// files.f
// Sources of the arithmetic decoder unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_ad.v
dv/checkers/jk_ad_checker.sv
dv/unit/jk_ad/tb_jk_ad.sv

// =============================================================================
// files.f
// Sources of the partition 4 unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_ad.v
rtl/jk_pe_front.v
rtl/jk_pe_lvl_request.v
rtl/jk_pe_lvl_run.v
rtl/jk_pe_lvl_decode.v
rtl/jk_pe_lvl_emit.v
rtl/jk_pe_lvl.v
dv/checkers/jk_ad_checker.sv
dv/checkers/jk_pe_front_checker.sv
dv/checkers/jk_pe_lvl_checker.sv
dv/unit/jk_pe_lvl/tb_jk_pe_lvl.sv

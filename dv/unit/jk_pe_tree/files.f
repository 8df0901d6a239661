// =============================================================================
// files.f
// Sources of the tree and prediction partition test
// =============================================================================
+incdir+rtl/include
rtl/jk_ram_1r1w.v
rtl/jk_rf_128x64.v
rtl/jk_fifo.v
rtl/jk_ad.v
rtl/jk_pe_front.v
rtl/jk_pe_modes_context.v
rtl/jk_pe_modes.v
rtl/jk_pe_prediction_issue.v
rtl/jk_pe_prediction.v
rtl/jk_pe_tree.v
dv/checkers/jk_ad_checker.sv
dv/checkers/jk_pe_front_checker.sv
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_pe_modes_checker.sv
dv/checkers/jk_pe_prediction_checker.sv
dv/unit/jk_pe_tree/tb_jk_pe_tree.sv

// =============================================================================
// files_w2000.f
// Sources of the slice-engine test, MAX_WIDTH 2000 build
// =============================================================================
+incdir+rtl/include
rtl/jk_ram_1r1w.v
rtl/jk_rf_128x64.v
rtl/jk_fifo.v
rtl/jk_ad.v
rtl/jk_pe_front.v
rtl/jk_ctx.v
rtl/jk_ctx_stage.v
rtl/jk_bsfe_stream.v
rtl/jk_bsfe.v
rtl/jk_pe_modes_context.v
rtl/jk_pe_modes.v
rtl/jk_pe_prediction_issue.v
rtl/jk_pe_prediction.v
rtl/jk_pe_tree.v
rtl/jk_pe_slot_ring.v
rtl/jk_pe_transform_slots.v
rtl/jk_pe_transform_node.v
rtl/jk_pe_transform_resolve.v
rtl/jk_pe_transform.v
rtl/jk_pe_significance_scan.v
rtl/jk_pe_significance_template.v
rtl/jk_pe_significance.v
rtl/jk_pe_tu.v
rtl/jk_pe_lvl_request.v
rtl/jk_pe_lvl_run.v
rtl/jk_pe_lvl_decode.v
rtl/jk_pe_lvl_emit.v
rtl/jk_pe_lvl.v
rtl/jk_se_control.v
rtl/jk_se_assembler.v
rtl/jk_se_neighbor.v
rtl/jk_se_suspend.v
rtl/jk_se_resume.v
rtl/jk_se.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_ad_checker.sv
dv/checkers/jk_pe_front_checker.sv
dv/checkers/jk_ctx_checker.sv
dv/checkers/jk_ctx_stage_checker.sv
dv/checkers/jk_bsfe_checker.sv
dv/checkers/jk_pe_modes_checker.sv
dv/checkers/jk_pe_prediction_checker.sv
dv/checkers/jk_pe_slot_ring_checker.sv
dv/checkers/jk_pe_transform_checker.sv
dv/checkers/jk_pe_significance_checker.sv
dv/checkers/jk_pe_lvl_checker.sv
dv/checkers/jk_se_control_checker.sv
dv/checkers/jk_se_assembler_checker.sv
dv/checkers/jk_se_neighbor_checker.sv
dv/checkers/jk_se_checker.sv
dv/unit/jk_se/tb_jk_se.sv
dv/unit/jk_se/tb_jk_se_w2000.sv

// =============================================================================
// files.f
// Sources of the top-level test
// =============================================================================
+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/top
-f rtl/jk_cabac.f
dv/checkers/jk_ad_checker.sv
dv/checkers/jk_pe_front_checker.sv
dv/checkers/jk_bsfe_checker.sv
dv/checkers/jk_ctx_checker.sv
dv/checkers/jk_ctx_stage_checker.sv
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_gang_checker.sv
dv/checkers/jk_memif_checker.sv
dv/checkers/jk_pe_lvl_checker.sv
dv/checkers/jk_pe_modes_checker.sv
dv/checkers/jk_pe_prediction_checker.sv
dv/checkers/jk_pe_slot_ring_checker.sv
dv/checkers/jk_pe_significance_checker.sv
dv/checkers/jk_pe_transform_checker.sv
dv/checkers/jk_rec_checker.sv
dv/checkers/jk_regs_checker.sv
dv/checkers/jk_sched_checker.sv
dv/checkers/jk_sched_fetch_checker.sv
dv/checkers/jk_sched_frame_checker.sv
dv/checkers/jk_se_assembler_checker.sv
dv/checkers/jk_se_checker.sv
dv/checkers/jk_se_control_checker.sv
dv/checkers/jk_se_neighbor_checker.sv
dv/checkers/jk_cabac_axi_checker.sv
dv/top/jk_tb_axi_memory.sv
dv/top/jk_tb_reset_monitor.sv
dv/top/jk_tb_load_monitor.sv
dv/top/jk_tb_sched_monitor.sv
dv/top/jk_tb_engine_monitor.sv
dv/top/tb_jk_cabac.sv

// =============================================================================
// jk_cabac.f
// Source list of the subsystem, one file a line
// =============================================================================

+incdir+rtl/include

rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_ad.v
rtl/jk_ctx.v
rtl/jk_ctx_stage.v
rtl/jk_pe_front.v
rtl/jk_pe_slot_ring.v
rtl/jk_pe_transform_slots.v
rtl/jk_pe_transform_node.v
rtl/jk_pe_transform_resolve.v
rtl/jk_pe_transform.v
rtl/jk_pe_significance_scan.v
rtl/jk_pe_significance_template.v
rtl/jk_pe_significance.v
rtl/jk_pe_tu.v
rtl/jk_pe_modes_context.v
rtl/jk_pe_modes.v
rtl/jk_pe_prediction_issue.v
rtl/jk_pe_prediction.v
rtl/jk_pe_tree.v
rtl/jk_bsfe_stream.v
rtl/jk_bsfe.v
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
rtl/jk_memif_read.v
rtl/jk_memif_write.v
rtl/jk_memif.v
rtl/jk_rec.v
rtl/jk_regs.v
rtl/jk_sched_check.v
rtl/jk_sched_fetch.v
rtl/jk_sched_commit.v
rtl/jk_sched_admit.v
rtl/jk_sched_frame.v
rtl/jk_sched_retire.v
rtl/jk_sched_share.v
rtl/jk_sched_preempt.v
rtl/jk_sched.v
rtl/jk_gang.v
rtl/jk_cabac.v

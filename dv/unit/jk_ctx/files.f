// =============================================================================
// files.f
// Sources of the context store unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_ctx.v
rtl/jk_ctx_stage.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_ctx_checker.sv
dv/checkers/jk_ctx_stage_checker.sv
dv/unit/jk_ctx/tb_jk_ctx.sv

// =============================================================================
// files_reset.f
// Reset testbench on the netlist of the layout build
// =============================================================================
// The netlist, the cell models and the macro model are added by the runner.
+define+JK_TB_ENGINES=2
+define+JK_TB_CHANNELS=4
+define+JK_TB_MAX_WIDTH=8192
+incdir+rtl/include
+incdir+dv/top
dv/gates/tb_jk_cabac_reset.sv

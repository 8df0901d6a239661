// =============================================================================
// files_frames.f
// Top-level testbench on the netlist of the layout build
// =============================================================================
// The netlist, the cell models and the macro model are added by the runner.
// Of the bound checkers only that of the AXI ports is kept, because the others
// probe registers that a flat netlist does not have.
+define+JK_TB_ENGINES=2
+define+JK_TB_CHANNELS=4
+define+JK_TB_MAX_WIDTH=8192
+define+JK_TB_PORTS_ONLY
+incdir+rtl/include
+incdir+dv/top
dv/checkers/jk_cabac_axi_checker.sv
dv/top/jk_tb_axi_memory.sv
dv/top/jk_tb_reset_monitor.sv
dv/top/tb_jk_cabac.sv

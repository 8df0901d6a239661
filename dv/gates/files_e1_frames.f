// =============================================================================
// files_e1_frames.f
// Top-level testbench on the one-engine netlist
// =============================================================================
// The netlist, the cell models and the macro model are added by the runner.
// Of the bound checkers only that of the AXI ports is kept, because the others
// probe registers that the netlist does not have.
+define+JK_TB_ENGINES=1
+define+JK_TB_CHANNELS=1
+define+JK_TB_MAX_WIDTH=1920
+incdir+rtl/include
+incdir+dv/top
dv/checkers/jk_cabac_axi_checker.sv
dv/top/jk_tb_axi_memory.sv
dv/top/jk_tb_load_monitor.sv
dv/top/jk_tb_sched_monitor.sv
dv/top/jk_tb_engine_monitor.sv
dv/top/tb_jk_cabac.sv

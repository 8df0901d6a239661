+incdir+rtl/include
rtl/jk_regs.v
dv/checkers/jk_regs_checker.sv
dv/unit/jk_regs/tb_jk_regs.sv

+incdir+rtl/include
rtl/jk_gang.v
dv/checkers/jk_gang_checker.sv
dv/unit/jk_gang/tb_jk_gang.sv

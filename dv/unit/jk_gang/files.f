+incdir+rtl/include
rtl/jk_rf_128x64.v
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_gang.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_gang_checker.sv
dv/unit/jk_gang/tb_jk_gang.sv

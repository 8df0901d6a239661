+incdir+rtl/include
+incdir+dv/unit/jk_sched
rtl/jk_ram_1r1w.v
rtl/jk_fifo.v
rtl/jk_sched.v
rtl/jk_sched_check.v
rtl/jk_sched_fetch.v
rtl/jk_sched_commit.v
rtl/jk_sched_admit.v
rtl/jk_sched_frame.v
rtl/jk_sched_retire.v
rtl/jk_sched_share.v
rtl/jk_sched_preempt.v
dv/checkers/jk_fifo_checker.sv
dv/checkers/jk_sched_checker.sv
dv/checkers/jk_sched_fetch_checker.sv
dv/checkers/jk_sched_frame_checker.sv
dv/checkers/jk_sched_retire_checker.sv
dv/unit/jk_sched/tb_jk_sched.sv

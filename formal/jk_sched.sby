# =============================================================================
# jk_sched.sby
# Proofs of scheduler gang ownership and reservation
# =============================================================================

[tasks]
exclusive
progress
reach
takeover
takeover_wait
release

[options]
exclusive: mode prove
exclusive: depth 6
progress: mode prove
progress: depth 18
reach: mode cover
reach: depth 40
takeover: mode cover
takeover: depth 41
takeover: skip 36
takeover_wait: mode cover
takeover_wait: depth 60
takeover_wait: skip 58
release: mode cover
release: depth 40
release: skip 33

[engines]
exclusive: smtbmc yices
progress: smtbmc yices
reach: smtbmc yices
takeover: smtbmc yices
takeover_wait: btor btormc
release: smtbmc yices

[script]
exclusive: read_slang -I include -I checkers --top jk_sched_formal -f sources.f
progress: read_slang -D JK_FORMAL_PROGRESS -D JK_FORMAL_CONSUMER_FREE -I include -I checkers --top jk_sched_formal -f sources.f
reach: read_slang -D JK_FORMAL_COVER -I include -I checkers --top jk_sched_formal -f sources.f
takeover: read_slang -D JK_FORMAL_DIRECTED -D JK_FORMAL_TAKEOVER -I include -I checkers --top jk_sched_formal -f sources.f
takeover_wait: read_slang -D JK_FORMAL_DIRECTED -D JK_FORMAL_TAKEOVER -D JK_FORMAL_TAKEOVER_WAIT -I include -I checkers --top jk_sched_formal -f sources.f
release: read_slang -D JK_FORMAL_DIRECTED -D JK_FORMAL_RELEASE -D JK_FORMAL_CONSUMER_FREE -I include -I checkers --top jk_sched_formal -f sources.f
prep -top jk_sched_formal
memory_map
opt -fast
setundef -anyseq

[file sources.f]
jk_sched_check.v
jk_sched_fetch.v
jk_sched_commit.v
jk_sched_admit.v
jk_sched_frame.v
jk_sched_retire.v
jk_sched_share.v
jk_sched_preempt.v
jk_sched.v
jk_fifo.v
jk_ram_1r1w.v
jk_sched_proof.sv
jk_sched_formal.sv

[files]
include/jk_defs.vh ../rtl/include/jk_defs.vh
include/jk_descriptor.vh ../rtl/include/jk_descriptor.vh
checkers/jk_sched_reference.svh ../dv/checkers/jk_sched_reference.svh
../rtl/jk_sched_check.v
../rtl/jk_sched_fetch.v
../rtl/jk_sched_commit.v
../rtl/jk_sched_admit.v
../rtl/jk_sched_frame.v
../rtl/jk_sched_retire.v
../rtl/jk_sched_share.v
../rtl/jk_sched_preempt.v
../rtl/jk_sched.v
../rtl/jk_fifo.v
../rtl/jk_ram_1r1w.v
jk_sched_proof.sv
jk_sched_formal.sv

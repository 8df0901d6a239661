# =============================================================================
# jk_memif_read.sby
# Proofs of the read path ID bookkeeping
# =============================================================================

[tasks]
read_bmc
reach

[options]
read_bmc: mode bmc
read_bmc: depth 11
reach: mode cover
reach: depth 25

[engines]
read_bmc: abc bmc3
reach: smtbmc yices

[script]
read_bmc: read_slang -I include --top jk_memif_formal -f sources.f
reach: read_slang -D JK_FORMAL_COVER -I include --top jk_memif_formal -f sources.f
prep -top jk_memif_formal
memory_map
opt -fast
read_bmc: techmap
read_bmc: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[file sources.f]
jk_fifo.v
jk_ram_1r1w.v
jk_memif_read.v
jk_memif_proof.sv
jk_memif_formal.sv

[files]
include/jk_defs.vh ../rtl/include/jk_defs.vh
../rtl/jk_fifo.v
../rtl/jk_ram_1r1w.v
../rtl/jk_memif_read.v
jk_memif_proof.sv
jk_memif_formal.sv

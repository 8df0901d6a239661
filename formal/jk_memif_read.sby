# =============================================================================
# jk_memif_read.sby
# Proofs of the read path ID bookkeeping
# =============================================================================

[tasks]
ids
returns
reach

[options]
ids: mode prove
ids: depth 4
returns: mode bmc
returns: depth 12
reach: mode cover
reach: depth 20

[engines]
ids: smtbmc yices
returns: abc bmc3
reach: smtbmc yices

[script]
ids: read_slang -I include -I checkers --top jk_memif_formal -G READ_ID_W=1 -G READ_SLOTS=4 -G READ_CONTEXT_SLOTS=2 -f sources.f
returns: read_slang -D JK_FORMAL_RETURNS -I include -I checkers --top jk_memif_formal -G READ_ID_W=1 -G READ_SLOTS=4 -G READ_CONTEXT_SLOTS=2 -f sources.f
reach: read_slang -D JK_FORMAL_COVER -I include -I checkers --top jk_memif_formal -G READ_ID_W=1 -G READ_SLOTS=4 -G READ_CONTEXT_SLOTS=2 -f sources.f
prep -top jk_memif_formal
memory_map
opt -fast
returns: techmap
returns: opt -fast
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
checkers/jk_memif_read_reference.svh ../dv/checkers/jk_memif_read_reference.svh
../rtl/jk_fifo.v
../rtl/jk_ram_1r1w.v
../rtl/jk_memif_read.v
jk_memif_proof.sv
jk_memif_formal.sv

// =============================================================================
// files.f
// Sources of the token slot ring unit test
// =============================================================================
+incdir+rtl/include
rtl/jk_pe_slot_ring.v
dv/checkers/jk_pe_slot_ring_checker.sv
dv/unit/jk_pe_slot_ring/tb_jk_pe_slot_ring.sv

// =============================================================================
// files.f
// Sources of the transform and significance partition test
// =============================================================================
+incdir+rtl/include
rtl/jk_ram_1r1w.v
rtl/jk_rf_128x64.v
rtl/jk_fifo.v
rtl/jk_ad.v
rtl/jk_pe_front.v
rtl/jk_pe_slot_ring.v
rtl/jk_pe_transform_slots.v
rtl/jk_pe_transform_node.v
rtl/jk_pe_transform_resolve.v
rtl/jk_pe_transform.v
rtl/jk_pe_significance_scan.v
rtl/jk_pe_significance_template.v
rtl/jk_pe_significance.v
rtl/jk_pe_tu.v
dv/checkers/jk_pe_front_checker.sv
dv/checkers/jk_pe_slot_ring_checker.sv
dv/checkers/jk_pe_transform_checker.sv
dv/checkers/jk_pe_significance_checker.sv
dv/unit/jk_pe_tu/tb_jk_pe_tu.sv

// =============================================================================
// jk_cabac.f
// Source list of the subsystem, one file a line
// =============================================================================

+incdir+rtl/include

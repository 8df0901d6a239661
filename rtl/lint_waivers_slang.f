// =============================================================================
// lint_waivers_slang.f
// slang warning waivers, each with its reason
// =============================================================================

// One -Wno-<name> a line, with the reason beside it

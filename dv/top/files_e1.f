// =============================================================================
// files_e1.f
// Sources of the top-level test with one engine
// =============================================================================
+define+JK_TB_ENGINES=1
-f dv/top/files.f

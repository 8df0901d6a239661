// =============================================================================
// files_e1.f
// Top-level test with one engine, one channel, MAX_WIDTH 1920
// =============================================================================
+define+JK_TB_ENGINES=1
+define+JK_TB_CHANNELS=1
+define+JK_TB_MAX_WIDTH=1920
-f dv/top/files.f

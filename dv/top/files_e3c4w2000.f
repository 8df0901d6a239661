// =============================================================================
// files_e3c4w2000.f
// Top-level test with 3 engines, 4 channels, MAX_WIDTH 2000
// =============================================================================
+define+JK_TB_ENGINES=3
+define+JK_TB_CHANNELS=4
+define+JK_TB_MAX_WIDTH=2000
-f dv/top/files.f

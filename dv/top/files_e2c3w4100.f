// =============================================================================
// files_e2c3w4100.f
// Top-level test with 2 engines, 3 channels, MAX_WIDTH 4100
// =============================================================================
+define+JK_TB_ENGINES=2
+define+JK_TB_CHANNELS=3
+define+JK_TB_MAX_WIDTH=4100
-f dv/top/files.f

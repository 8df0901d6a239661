// =============================================================================
// files_e6c3w1920.f
// Top-level test with 6 engines, 3 channels, MAX_WIDTH 1920
// =============================================================================
+define+JK_TB_ENGINES=6
+define+JK_TB_CHANNELS=3
+define+JK_TB_MAX_WIDTH=1920
-f dv/top/files.f

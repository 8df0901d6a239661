// =============================================================================
// files_e4c16w8192.f
// Top-level test with 4 engines, 16 channels, MAX_WIDTH 8192
// =============================================================================
+define+JK_TB_ENGINES=4
+define+JK_TB_CHANNELS=16
+define+JK_TB_MAX_WIDTH=8192
-f dv/top/files.f

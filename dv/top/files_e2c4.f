// =============================================================================
// files_e2c4.f
// Top-level test of the layout build, ports only
// =============================================================================
+define+JK_TB_ENGINES=2
+define+JK_TB_CHANNELS=4
+define+JK_TB_MAX_WIDTH=8192
+define+JK_TB_PORTS_ONLY
-f dv/top/files.f

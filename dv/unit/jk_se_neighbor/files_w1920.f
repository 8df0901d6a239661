// =============================================================================
// files_w1920.f
// Sources of the neighbor unit test, MAX_WIDTH 1920 build
// =============================================================================
+define+JK_TB_MAX_WIDTH=1920
-f dv/unit/jk_se_neighbor/files.f

// =============================================================================
// files_e2c4_retire.f
// Layout build with the frame-retire assertions bound
// =============================================================================
-f dv/top/files_e2c4.f
dv/checkers/jk_sched_retire_checker.sv

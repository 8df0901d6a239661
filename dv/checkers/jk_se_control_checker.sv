// =============================================================================
// jk_se_control_checker.sv
// Assertions on the slice sequence, errors and watchdog
// =============================================================================

`include "jk_defs.vh"

module jk_se_control_checker (
    input wire                    clk,
    input wire                    unit_rst_n,
    input wire                    start_valid,
    input wire [             3:0] state_reg,
    input wire                    slice_start,
    input wire                    slice_skip,
    input wire                    started_reg,
    input wire                    bsfe_abort,
    input wire                    load_start_issue,
    input wire                    load_pending_reg,
    input wire                    progress,
    input wire                    gang_progress,
    input wire                    watchdog_fire,
    input wire [            31:0] watchdog_count_reg,
    input wire [            31:0] watchdog_limit_reg,
    input wire                    own_locked_reg,
    input wire [`JK_STATUS_W-1:0] own_status_reg,
    input wire                    halt,
    input wire                    slice_done,
    input wire                    header_error,
    input wire                    save_start,
    input wire                    save_finished,
    input wire                    restore_start,
    input wire                    restore_done,
    input wire                    resume_reg,
    input wire                    boundary_valid
);

  // Checks run once the unit's own reset has been seen, because the unit's
  // reset copy powers up unknown
  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!unit_rst_n) reset_seen_reg <= 1'b1;
  end

  // Disables read this reset as sampled at the edge. A simulator that
  // reads the live net there already sees the unit's reset copy released
  // while the unit's outputs still hold their values from before the reset.
  wire rst_n = unit_rst_n && reset_seen_reg;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_LOAD = 4'd4;
  localparam [3:0] STATE_RUN = 4'd5;
  localparam [3:0] STATE_FINISH = 4'd6;
  localparam [3:0] STATE_DONE = 4'd7;
  localparam [3:0] STATE_RESTORE = 4'd8;
  localparam [3:0] STATE_RESIZE = 4'd9;
  localparam [3:0] STATE_SAVE = 4'd10;
  localparam [3:0] STATE_SUSPENDED = 4'd11;

  // The edge after a reset sees the reset state and no start, so the checks
  // below that read the edge before leave it out
  state_reset_to_idle :
  assert property (!$past(rst_n) |-> state_reg == STATE_IDLE && !started_reg)
  else $error("jk_se_control: state %0d after a reset", state_reg);

  start_reset_clear :
  assert property (!$past(rst_n) |-> !slice_start && !save_start)
  else $error("jk_se_control: slice or save started at the edge after a reset");

  start_from_load :
  assert property (slice_start && $past(rst_n) |->
                   ($past(state_reg) == STATE_LOAD || $past(state_reg) == STATE_RESIZE) &&
                   state_reg == STATE_RUN)
  else $error("jk_se_control: slice started outside the image load");

  start_once :
  assert property (slice_start && $past(rst_n) |-> $past(!started_reg))
  else $error("jk_se_control: slice started twice");

  skip_or_start :
  assert property (!(slice_start && slice_skip))
  else $error("jk_se_control: slice both started and skipped");

  abort_on_finish :
  assert property (bsfe_abort |-> state_reg == STATE_FINISH || state_reg == STATE_SUSPENDED)
  else $error("jk_se_control: header reader aborted outside the finish");

  header_error_no_slice :
  assert property (header_error |-> !started_reg)
  else $error("jk_se_control: slice started after a HEADER error");

  done_waits_load :
  assert property (state_reg == STATE_DONE |-> !load_pending_reg)
  else $error("jk_se_control: done with the image load outstanding");

  watchdog_at_limit :
  assert property (watchdog_fire |-> watchdog_count_reg == watchdog_limit_reg &&
                   watchdog_limit_reg != 32'd0)
  else $error("jk_se_control: watchdog fired away from its limit");

  watchdog_no_progress :
  assert property (watchdog_fire |-> !progress && !gang_progress)
  else $error("jk_se_control: watchdog fired while an engine of the gang progressed");

  watchdog_status :
  assert property (watchdog_fire |=> own_locked_reg && own_status_reg == `JK_STATUS_WATCHDOG && halt)
  else $error("jk_se_control: watchdog fired without its error and halt");

  done_level :
  assert property (slice_done |-> (state_reg == STATE_DONE) || (state_reg == STATE_IDLE))
  else $error("jk_se_control: slice done while working");

  save_from_run :
  assert property (save_start && $past(rst_n) |-> $past(state_reg) == STATE_RUN &&
                   state_reg == STATE_SAVE && $past(boundary_valid))
  else $error("jk_se_control: save started outside a suspension");

  save_ends :
  assert property (state_reg == STATE_SAVE && save_finished |=> state_reg != STATE_SAVE)
  else $error("jk_se_control: save finished and still saving");

  restore_only_resume :
  assert property (restore_start |-> resume_reg && state_reg == STATE_RESTORE)
  else $error("jk_se_control: restore outside a resume");

  resume_starts_after_restore :
  assert property (slice_start && resume_reg && $past(rst_n) |-> $past(state_reg) == STATE_RESIZE)
  else $error("jk_se_control: resumed slice started before its restore");

  restore_done_in_restore :
  assert property (state_reg == STATE_RESIZE && $past(rst_n) |->
                   $past(state_reg) == STATE_RESTORE && $past(restore_done))
  else $error("jk_se_control: slice resized without a restore");

  issue_once :
  assert property (load_start_issue |-> load_pending_reg ##1 !load_start_issue)
  else $error("jk_se_control: image load issued twice");

endmodule

bind jk_se_control jk_se_control_checker jk_se_control_checker_instance (
    .clk               (clk),
    .unit_rst_n        (rst_n),
    .start_valid       (start_valid),
    .state_reg         (state_reg),
    .slice_start       (slice_start),
    .slice_skip        (slice_skip),
    .started_reg       (started_reg),
    .bsfe_abort        (bsfe_abort),
    .load_start_issue  (load_start_issue),
    .load_pending_reg  (load_pending_reg),
    .progress          (progress),
    .gang_progress     (gang_progress),
    .watchdog_fire     (watchdog_fire),
    .watchdog_count_reg(watchdog_count_reg),
    .watchdog_limit_reg(watchdog_limit_reg),
    .own_locked_reg    (own_locked_reg),
    .own_status_reg    (own_status_reg),
    .halt              (halt),
    .slice_done        (slice_done),
    .header_error      (header_error),
    .save_start        (save_start),
    .save_finished     (save_finished),
    .restore_start     (restore_start),
    .restore_done      (restore_done),
    .resume_reg        (resume_reg),
    .boundary_valid    (boundary_valid)
);

// =============================================================================
// jk_ctx_stage_checker.sv
// Assertions on the shared context image staging
// =============================================================================

`include "jk_defs.vh"

module jk_ctx_stage_checker #(
    parameter NUM_ENGINES = 8
) (
    input wire                       clk,
    input wire                       unit_rst_n,
    input wire [    NUM_ENGINES-1:0] load_request,
    input wire [    NUM_ENGINES-1:0] load_grant,
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [    NUM_ENGINES-1:0] return_engine_mask,
    input wire [`JK_IMAGE_LANES-1:0] image_write_enable,
    input wire                       image_written,
    // Internal state
    input wire [                5:0] received,
    input wire                       last_beat,
    input wire                       room,
    input wire [                1:0] pending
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

  wire busy = |load_grant;

  // ===========================================================================
  // Grant
  // ===========================================================================
  grant_onehot :
  assert property ($onehot0(load_grant))
  else $error("jk_ctx_stage: grant %b to more than one engine", load_grant);

  // A reset of one edge is already past at the next edge, so the checks that
  // look back leave that edge out and the grant is checked at its reset value
  grant_reset_to_none :
  assert property (!$past(rst_n) |-> load_grant == '0)
  else $error("jk_ctx_stage: grant %b after a reset", load_grant);

  grant_to_requester :
  assert property (busy && !$past(busy) && $past(rst_n) |-> |(load_grant & $past(load_request)))
  else $error("jk_ctx_stage: grant %b to an engine that did not request", load_grant);

  grant_held :
  assert property (busy |=> $stable(load_grant) || $past(last_beat))
  else $error("jk_ctx_stage: grant withdrawn before the last image beat");

  grant_with_room :
  assert property (busy && !$past(busy) && $past(rst_n) |-> $past(room))
  else $error("jk_ctx_stage: turn given without room for a whole image");

  grant_ends_at_last_beat :
  assert property (last_beat |=> !busy)
  else $error("jk_ctx_stage: grant %b kept after the last image beat", load_grant);

  // ===========================================================================
  // Beats and writes
  // ===========================================================================
  // Image beats of a gang of two or more carry its mask, and the returns
  // of a resume carry a single engine
  beats_granted :
  assert property (return_valid && return_kind == `JK_READ_CONTEXT &&
                   !$onehot(return_engine_mask) |-> busy && |(return_engine_mask & load_grant))
  else $error("jk_ctx_stage: image beat for %b outside the granted load", return_engine_mask);

  beat_count :
  assert property (received <= 6'd32)
  else $error("jk_ctx_stage: %0d beats in one load", received);

  pending_bound :
  assert property (pending <= 2'd2)
  else $error("jk_ctx_stage: %0d loads wait to be written", pending);

  writes_reset_to_none :
  assert property (!$past(rst_n) |-> image_write_enable == '0 && !image_written)
  else $error("jk_ctx_stage: bank write or written pulse after a reset");

  writes_in_load :
  assert property (|image_write_enable && $past(rst_n) |-> $past(busy || pending != 2'd0))
  else $error("jk_ctx_stage: bank write outside a load");

  written_after_all_beats :
  assert property (image_written && $past(rst_n) |-> $past(pending != 2'd0))
  else $error("jk_ctx_stage: image written before its last beat");

  written_pulse :
  assert property (image_written |=> !image_written)
  else $error("jk_ctx_stage: written held for two cycles");

endmodule

bind jk_ctx_stage jk_ctx_stage_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_jk_ctx_stage_checker (
    .clk               (clk),
    .unit_rst_n        (rst_n),
    .load_request      (load_request),
    .load_grant        (load_grant),
    .return_valid      (return_valid),
    .return_kind       (return_kind),
    .return_engine_mask(return_engine_mask),
    .image_write_enable(image_write_enable),
    .image_written     (image_written),
    .received          (received_reg),
    .last_beat         (last_beat),
    .room              (&bank_room),
    .pending           (pending_reg)
);

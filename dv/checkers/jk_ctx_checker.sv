// =============================================================================
// jk_ctx_checker.sv
// Assertions on the context store and image loader
// =============================================================================

`include "jk_defs.vh"

module jk_ctx_checker #(
    parameter NUM_ENGINES = 8
) (
    input wire                   clk,
    input wire                   unit_rst_n,
    input wire                   load_start,
    input wire                   load_done,
    input wire                   load_error,
    input wire [            3:0] load_status,
    input wire                   m_read_valid,
    input wire                   m_read_ready,
    input wire [           39:0] m_read_address,
    input wire                   m_read_beats,
    input wire [            3:0] m_read_channel,
    input wire [NUM_ENGINES-1:0] m_read_mask,
    input wire                   return_valid,
    input wire [            2:0] return_kind,
    input wire                   return_mine,
    input wire [            4:0] bank_read_enable,
    input wire [            4:0] bank_write_enable,
    input wire                   save_read_enable,
    input wire                   restore_write_enable,
    input wire                   image_grant,
    input wire                   image_mine,
    input wire                   image_written,
    // Internal state
    input wire                   loading,
    input wire                   issuing_engine,
    input wire [            4:0] issued,
    input wire [            5:0] received,
    input wire [            4:0] restore_write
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

  // ===========================================================================
  // Image reads
  // ===========================================================================
  read_held :
  assert property (m_read_valid && !m_read_ready |=> m_read_valid)
  else $error("jk_ctx: read withdrawn before it was taken");

  read_stable :
  assert property (m_read_valid && !m_read_ready |=> $stable(
      {m_read_address, m_read_beats, m_read_channel, m_read_mask}
  ))
  else $error("jk_ctx: read changed while waiting");

  read_aligned :
  assert property (m_read_valid |-> m_read_address[5:0] == 6'd0 && m_read_beats)
  else $error("jk_ctx: image read of %h is not a 64-byte line", m_read_address);

  read_by_issuer :
  assert property (m_read_valid |-> issuing_engine && loading)
  else $error("jk_ctx: image read from an engine that does not issue");

  read_granted :
  assert property (m_read_valid |-> image_grant)
  else $error("jk_ctx: image read without the staging unit's grant");

  read_count :
  assert property (issued <= 5'd16)
  else $error("jk_ctx: %0d image reads in one load", issued);

  // ===========================================================================
  // Returns and completion
  // ===========================================================================
  start_when_idle :
  assert property (load_start |-> !loading)
  else $error("jk_ctx: load started while another is running");

  // An engine that does not issue starts its load with the first beat. The
  // reads of a resume return after the whole image.
  beats_while_loading :
  assert property (return_valid && return_kind == `JK_READ_CONTEXT && return_mine |->
                   loading || received == 6'd0 || received == 6'd32)
  else $error("jk_ctx: image beat outside a load");

  returns_after_load_ignored :
  assert property (return_valid && return_kind == `JK_READ_CONTEXT && return_mine &&
                   received == 6'd32 && !loading && !load_start |=>
                   received == 6'd32 && $stable(load_error) && $stable(load_status))
  else $error("jk_ctx: context return taken after the load");

  written_while_loading :
  assert property (image_written && image_mine |-> loading)
  else $error("jk_ctx: image written to an engine that was not loading");

  beat_count :
  assert property (received <= 6'd32)
  else $error("jk_ctx: %0d beats in one load", received);

  // A reset of one edge is already past at the next edge, so the rise of
  // done leaves that edge out and done is checked at its reset value
  done_reset_low :
  assert property (!$past(rst_n) |-> !load_done)
  else $error("jk_ctx: load done after a reset");

  done_after_all_beats :
  assert property ($rose(load_done) && $past(rst_n) |-> received == 6'd32)
  else $error("jk_ctx: load done after %0d beats", received);

  error_with_done :
  assert property (load_error |-> load_done &&
                   (load_status == `JK_STATUS_WINDOW || load_status == `JK_STATUS_READ))
  else $error("jk_ctx: load error with status %0d", load_status);

  // ===========================================================================
  // Save reads and restore writes
  // ===========================================================================
  one_access :
  assert property (!(save_read_enable && restore_write_enable))
  else $error("jk_ctx: save read and restore write in one cycle");

  access_after_load :
  assert property (save_read_enable || restore_write_enable |-> !loading && !load_start)
  else $error("jk_ctx: save or restore access during a load");

  access_while_idle :
  assert property (save_read_enable || restore_write_enable |->
                   bank_read_enable == 5'd0 && bank_write_enable == 5'd0)
  else $error("jk_ctx: save or restore access while a partition uses its bank");

  restore_write_while_idle :
  assert property (restore_write != 5'd0 |-> bank_write_enable == 5'd0 && !loading)
  else $error("jk_ctx: restore write beside a partition write");

  restore_write_onehot :
  assert property ($onehot0(restore_write))
  else $error("jk_ctx: restore write to banks %b at once", restore_write);

  no_decoder_writes_while_loading :
  assert property (loading |-> bank_write_enable == 5'd0)
  else $error("jk_ctx: decoder write to a bank during a load");

endmodule

bind jk_ctx jk_ctx_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_jk_ctx_checker (
    .clk              (clk),
    .unit_rst_n       (rst_n),
    .load_start       (load_start),
    .load_done        (load_done),
    .load_error       (load_error),
    .load_status      (load_status),
    .m_read_valid     (m_read_valid),
    .m_read_ready     (m_read_ready),
    .m_read_address   (m_read_address),
    .m_read_beats     (m_read_beats),
    .m_read_channel   (m_read_channel),
    .m_read_mask      (m_read_mask),
    .return_valid     (return_valid),
    .return_kind      (return_kind),
    .return_mine      (return_mine),
    .bank_read_enable (bank_read_enable),
    .bank_write_enable(bank_write_enable),
    .save_read_enable (save_read_enable),
    .restore_write_enable(restore_write_enable),
    .image_grant      (image_grant),
    .image_mine       (image_mine),
    .image_written    (image_written),
    .loading          (loading_reg),
    .issuing_engine   (issue_reg),
    .issued           (issued_reg),
    .received         (received_reg),
    .restore_write    (restore_write_reg)
);

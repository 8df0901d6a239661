// =============================================================================
// jk_se_neighbor_checker.sv
// Assertions on neighbor staging, input and wavefront
// =============================================================================

`include "jk_defs.vh"

module jk_se_neighbor_checker (
    input wire       clk,
    input wire       unit_rst_n,
    input wire       slice_start,
    input wire [3:0] release_reg,
    input wire       release_add,
    input wire       send,
    input wire       row_end_pulse_reg,
    input wire       m_neighbor_valid,
    input wire       flush_reg,
    input wire       fetch,
    input wire       wavefront_open,
    input wire       above_valid_reg,
    input wire       read_pending_reg,
    input wire       line_mode,
    input wire       s_neighbor_ready,
    input wire       input_valid,
    input wire       frame_start,
    input wire       row_end_accept,
    input wire       neighbor_write,
    input wire       line_read_enable,
    input wire       line_write_enable,
    input wire       line_row_loaded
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
  default disable iff (!$sampled(rst_n)); release_no_wrap :
  assert property (release_add && !send |-> release_reg != 4'hF)
  else $error("jk_se_neighbor: release count overflows");

  send_released :
  assert property (send |-> release_reg != 4'd0)
  else $error("jk_se_neighbor: word sent before its CTU committed");

  row_end_alone :
  assert property (row_end_pulse_reg |-> !m_neighbor_valid)
  else $error("jk_se_neighbor: lone row end beside a word");

  flush_after_release :
  assert property (flush_reg && !slice_start |-> release_reg == 4'd0)
  else $error("jk_se_neighbor: staging flushed with released words left");

  fetch_in_wavefront :
  assert property (fetch |-> wavefront_open && !above_valid_reg && !read_pending_reg)
  else $error("jk_se_neighbor: above word fetched outside the wavefront");

  fetch_has_word :
  assert property (fetch && !line_mode |-> input_valid)
  else $error("jk_se_neighbor: above word fetched from an empty FIFO");

  // ===========================================================================
  // Save and restore ports
  // ===========================================================================
  line_read_alone :
  assert property (line_read_enable |-> !(fetch && line_mode))
  else $error("jk_se_neighbor: line buffer read beside a wavefront read");

  line_write_alone :
  assert property (line_write_enable |-> !neighbor_write)
  else $error("jk_se_neighbor: line buffer load beside a word of the previous engine");

  row_loaded_alone :
  assert property (line_row_loaded |-> !row_end_accept && !frame_start)
  else $error("jk_se_neighbor: loaded row counted beside a row end or a frame start");

  line_always_ready :
  assert property (line_mode |-> s_neighbor_ready)
  else $error("jk_se_neighbor: line buffer input not ready");

endmodule

bind jk_se_neighbor jk_se_neighbor_checker jk_se_neighbor_checker_instance (
    .clk              (clk),
    .unit_rst_n       (rst_n),
    .slice_start      (slice_start),
    .release_reg      (release_reg),
    .release_add      (release_add),
    .send             (send),
    .row_end_pulse_reg(row_end_pulse_reg),
    .m_neighbor_valid (m_neighbor_valid),
    .flush_reg        (flush_reg),
    .fetch            (fetch),
    .wavefront_open   (wavefront_open),
    .above_valid_reg  (above_valid_reg),
    .read_pending_reg (read_pending_reg),
    .line_mode        (line_mode),
    .s_neighbor_ready (s_neighbor_ready),
    .input_valid      (input_valid),
    .frame_start      (frame_start),
    .row_end_accept   (row_end_accept),
    .neighbor_write   (neighbor_write),
    .line_read_enable (line_read_enable),
    .line_write_enable(line_write_enable),
    .line_row_loaded  (line_row_loaded)
);

// =============================================================================
// jk_bsfe_checker.sv
// Assertions on the bitstream front end and its streams
// =============================================================================

`include "jk_defs.vh"

module jk_bsfe_checker (
    input wire        clk,
    input wire        unit_rst_n,
    input wire        start,
    input wire [39:0] frame_address,
    input wire        reads_idle,
    input wire        header_done,
    input wire        header_error,
    input wire        m_header_read_valid,
    input wire        m_header_read_ready,
    input wire [39:0] m_header_read_address,
    input wire        m_header_read_beats,
    input wire [ 3:0] m_header_read_channel,
    input wire        header_return,
    input wire [ 3:0] header_in_flight,
    input wire [ 3:0] header_beats_taken,
    input wire        first,
    input wire [ 1:0] slices_log2,
    input wire        checking,
    input wire        scan_pending,
    input wire        stream_restore_valid,
    input wire        restore_wait,
    input wire        restart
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
  // Environment
  // ===========================================================================
  start_when_idle :
  assert property (start |-> reads_idle)
  else $error("jk_bsfe: slice started with reads of the last one outstanding");

  start_aligned :
  assert property (start |-> frame_address[5:0] == 6'd0)
  else $error("jk_bsfe: frame address %h not 64-byte aligned", frame_address);

  // ===========================================================================
  // Header requests
  // ===========================================================================
  header_request_held :
  assert property (m_header_read_valid && !m_header_read_ready |=> m_header_read_valid && $stable(
      {m_header_read_address, m_header_read_beats, m_header_read_channel}
  ))
  else $error("jk_bsfe: header read withdrawn or changed while waiting");

  header_request_aligned :
  assert property (m_header_read_valid |->
                   m_header_read_address[4:0] == 5'd0 &&
                   (!m_header_read_beats || m_header_read_address[5] == 1'b0))
  else $error("jk_bsfe: header read at %h", m_header_read_address);

  header_return_expected :
  assert property (header_return |-> header_in_flight != 4'd0)
  else $error("jk_bsfe: header beat with no header read outstanding");

  // Two header beats and the slice's two table beats, or for the gang's
  // first slice every beat up to byte 64 + 40 S of the frame
  wire [8:0] table_bytes = 9'd40 << slices_log2;
  wire [8:0] table_beats = (table_bytes + 9'd31) >> 5;
  wire [4:0] header_beat_limit = first ? 5'd2 + table_beats[4:0] : 5'd4;
  wire [4:0] header_beats_seen = {1'b0, header_in_flight} + {1'b0, header_beats_taken};

  header_beat_bound :
  assert property (header_beats_seen <= header_beat_limit)
  else
    $error(
        "jk_bsfe: %0d header beats read or in flight, limit %0d",
        header_beats_seen,
        header_beat_limit
    );

  header_done_reset_clear :
  assert property (!$past(rst_n) |-> !header_done)
  else $error("jk_bsfe: header done at the edge after a reset");

  header_beats_all_read :
  assert property ($rose(header_done) && $past(rst_n) |->
                   header_beats_seen == header_beat_limit && header_in_flight == 4'd0)
  else
    $error(
        "jk_bsfe: header done after %0d of %0d header beats", header_beats_taken, header_beat_limit
    );

  // The scan of the last table beat has settled when the checks are gathered
  scan_settled_at_check :
  assert property (checking |-> !scan_pending)
  else $error("jk_bsfe: table scan still pending when the header checks are gathered");

  error_with_done :
  assert property (header_error |-> header_done)
  else $error("jk_bsfe: header_error without header_done");

  // ===========================================================================
  // Resume
  // ===========================================================================
  // The bit counts come once, after the header and table of a resumed slice
  // passed their checks, and before the slice ends
  restore_when_waiting :
  assert property (stream_restore_valid |-> restore_wait)
  else $error("jk_bsfe: stream restore without a resumed slice waiting for it");

  restart_reset_clear :
  assert property (!$past(rst_n) |-> !restart)
  else $error("jk_bsfe: streams restarted at the edge after a reset");

  restart_after_restore :
  assert property (restart && $past(rst_n) |-> $past(stream_restore_valid && restore_wait))
  else $error("jk_bsfe: streams restarted without a restore");

endmodule

module jk_bsfe_stream_checker (
    input wire        clk,
    input wire        unit_rst_n,
    input wire        m_read_valid,
    input wire        m_read_ready,
    input wire [39:0] m_read_address,
    input wire        m_read_beats,
    input wire [ 3:0] m_read_channel,
    input wire        return_valid,
    input wire [ 5:0] bits_valid,
    input wire [ 5:0] bits_consume,
    input wire        active,
    input wire [ 1:0] slots_used,
    input wire [ 1:0] in_flight,
    input wire [ 1:0] half_full,
    input wire [ 1:0] words,
    input wire [ 4:0] offset,
    input wire        start,
    input wire        clear,
    input wire [31:0] start_count,
    input wire [31:0] bit_count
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
  // Read requests and landing space
  // ===========================================================================
  request_held :
  assert property (m_read_valid && !m_read_ready |=> m_read_valid && $stable(
      {m_read_address, m_read_beats, m_read_channel}
  ))
  else $error("jk_bsfe_stream: read withdrawn or changed while waiting");

  request_aligned :
  assert property (m_read_valid |->
                   m_read_address[4:0] == 5'd0 && (!m_read_beats || m_read_address[5] == 1'b0))
  else $error("jk_bsfe_stream: read at %h", m_read_address);

  slots_bound :
  assert property (slots_used <= 2'd2)
  else $error("jk_bsfe_stream: %0d beat slots reserved", slots_used);

  // Every beat in flight or in the buffer holds a reserved slot
  space_reserved :
  assert property (active |-> {1'b0, in_flight} + {1'b0, half_full[0]} + {1'b0, half_full[1]} <=
                   {1'b0, slots_used})
  else
    $error(
        "jk_bsfe_stream: %0d beats in flight and %0d halves full with %0d slots",
        in_flight,
        half_full[0] + half_full[1],
        slots_used
    );

  return_expected :
  assert property (return_valid |-> in_flight != 2'd0)
  else $error("jk_bsfe_stream: beat with no read outstanding");

  // ===========================================================================
  // Bits
  // ===========================================================================
  consume_within_valid :
  assert property (bits_consume <= bits_valid)
  else $error("jk_bsfe_stream: consumed %0d of %0d valid bits", bits_consume, bits_valid);

  valid_bound :
  assert property (bits_valid <= 6'd32)
  else $error("jk_bsfe_stream: %0d bits offered", bits_valid);

  active_reset_clear :
  assert property (!$past(rst_n) |-> !active)
  else $error("jk_bsfe_stream: stream active at the edge after a reset");

  // The window holds every bit of the words it has, up to 32
  valid_from_words :
  assert property (active && $past(
      rst_n
  ) && $past(
      active
  ) |-> bits_valid == ((words >= 2'd2) ? 6'd32 : (words == 2'd1) ? 6'd32 - {1'b0, offset} : 6'd0))
  else
    $error(
        "jk_bsfe_stream: %0d bits offered with %0d words at offset %0d", bits_valid, words, offset
    );

  valid_only_when_active :
  assert property (!active |-> bits_valid == 6'd0)
  else $error("jk_bsfe_stream: bits offered by an idle stream");

  // ===========================================================================
  // Bit count
  // ===========================================================================
  count_from_start :
  assert property (start |=> bit_count == $past(start_count))
  else $error("jk_bsfe_stream: bit count %0d after a start at %0d", bit_count, $past(start_count));

  // Each consume is counted a cycle after it is registered
  count_follows_consume :
  assert property (active && !start && !clear ##1 active && !start && !clear |=>
                   bit_count == $past(bit_count) + {26'd0, $past(bits_consume, 2)})
  else $error("jk_bsfe_stream: bit count %0d does not follow the consumes", bit_count);

endmodule

bind jk_bsfe jk_bsfe_checker u_jk_bsfe_checker (
    .clk                  (clk),
    .unit_rst_n           (rst_n),
    .start                (start),
    .frame_address        (frame_address),
    .reads_idle           (reads_idle),
    .header_done          (header_done),
    .header_error         (header_error),
    .m_header_read_valid  (m_header_read_valid),
    .m_header_read_ready  (m_header_read_ready),
    .m_header_read_address(m_header_read_address),
    .m_header_read_beats  (m_header_read_beats),
    .m_header_read_channel(m_header_read_channel),
    .header_return        (header_return),
    .header_in_flight     (in_flight_reg),
    .header_beats_taken   (beat_count_reg),
    .first                (first_reg),
    .slices_log2          (slices_log2_reg),
    .checking             (state_reg == STATE_COMPARE),
    .scan_pending         (scan_valid_reg || scan_end_valid_reg),
    .stream_restore_valid (stream_restore_valid),
    .restore_wait         (restore_wait_reg),
    .restart              (restart_reg)
);

bind jk_bsfe_stream jk_bsfe_stream_checker u_jk_bsfe_stream_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .m_read_valid  (m_read_valid),
    .m_read_ready  (m_read_ready),
    .m_read_address(m_read_address),
    .m_read_beats  (m_read_beats),
    .m_read_channel(m_read_channel),
    .return_valid  (return_valid),
    .bits_valid    (bits_valid),
    .bits_consume  (bits_consume),
    .active        (active_reg),
    .slots_used    (slots_used_reg),
    .in_flight     (in_flight_reg),
    .half_full     (half_full_reg),
    .words         (words_reg),
    .offset        (offset_reg),
    .start         (start),
    .clear         (clear),
    .start_count   (start_count),
    .bit_count     (count_reg)
);

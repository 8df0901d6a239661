// =============================================================================
// jk_ad_checker.sv
// Assertions on the arithmetic decoder
// =============================================================================

`include "jk_defs.vh"

module jk_ad_checker (
    input wire       clk,
    input wire       unit_rst_n,
    input wire       s_bin_valid,
    input wire       s_bin_ready,
    input wire [1:0] s_bin_kind,
    input wire [6:0] s_bin_context,
    input wire [2:0] s_bin_count,
    input wire       m_bin_valid,
    input wire       m_bin_error,
    input wire [3:0] m_bin_status,
    input wire [2:0] m_bin_count,
    input wire       bank_write_enable,
    input wire [5:0] bits_valid,
    input wire       bits_length_zero,
    input wire [5:0] bits_consume,
    // Internal state
    input wire [8:0] range_value,
    input wire [8:0] offset_value,
    input wire [8:0] subtrahend_value,
    input wire [2:0] shift_value,
    input wire [6:0] shift_select_value,
    input wire [2:0] shift_copy_value,
    input wire [5:0] bypass_value,
    input wire [2:0] update_value,
    input wire       context_kind,
    input wire [8:0] range_bypass_value,
    input wire       stopped,
    input wire       decode_valid,
    input wire [1:0] decode_kind,
    input wire       decode_fire,
    input wire       decode_drop,
    // Restore
    input wire       settle,
    input wire       restore_valid,
    input wire [8:0] restore_range,
    input wire [8:0] restore_offset,
    input wire       restored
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

  wire accept = s_bin_valid && s_bin_ready;

  // ===========================================================================
  // Request handshake
  // ===========================================================================
  // A partition that halts on a stop point or an error may withdraw a request
  // that was not taken; the decoder samples a request only when it takes it,
  // and the partitions' own checkers hold their requests everywhere else
  request_stable :
  assert property (s_bin_valid && !s_bin_ready ##1 s_bin_valid |-> $stable(
      {s_bin_kind, s_bin_context, s_bin_count}
  ))
  else $error("jk_ad: request changed while waiting");

  bypass_count :
  assert property (s_bin_valid && s_bin_kind == `JK_BIN_BYPASS |->
                   s_bin_count >= 3'd1 && s_bin_count <= 3'd4)
  else $error("jk_ad: bypass request of %0d bins", s_bin_count);

  ready_when_empty :
  assert property (!decode_valid |-> s_bin_ready)
  else $error("jk_ad: not ready with an empty decoder stage");

  // ===========================================================================
  // Request and result contract
  // ===========================================================================
  result_after_decode :
  assert property (decode_fire |=> m_bin_valid)
  else $error("jk_ad: decoded request without a result");

  // A reset of one edge is already past at the next edge, so the checks that
  // look back leave that edge out and the result and bank write are checked
  // at their reset values
  result_reset_to_none :
  assert property (!$past(rst_n) |-> !m_bin_valid)
  else $error("jk_ad: result after a reset");

  result_from_decode :
  assert property (m_bin_valid && $past(rst_n) |-> $past(decode_fire))
  else $error("jk_ad: result without a decoded request");

  not_fire_and_drop :
  assert property (!(decode_fire && decode_drop))
  else $error("jk_ad: request both decoded and dropped");

  // A request with a full window decodes in the cycle after it was taken
  decode_next_cycle :
  assert property (accept && !stopped && s_bin_kind !=
  `JK_BIN_TERMINATE
  ##1 bits_valid == 6'd32 && !stopped |-> decode_fire)
  else $error("jk_ad: request with a full window did not decode at once");

  write_reset_to_none :
  assert property (!$past(rst_n) |-> !bank_write_enable)
  else $error("jk_ad: bank write after a reset");

  write_after_context :
  assert property (bank_write_enable && $past(rst_n) |->
                   $past(decode_fire && decode_kind == `JK_BIN_CONTEXT))
  else $error("jk_ad: bank write without a context bin");

  result_count :
  assert property (m_bin_valid && !m_bin_error |-> m_bin_count <= 3'd4)
  else $error("jk_ad: result of %0d bins", m_bin_count);

  // After an error only INIT answers, or OVERRUN on a zero-length partition
  reg error_seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      error_seen_reg <= 1'b0;
    end else if (accept && s_bin_kind == `JK_BIN_INIT) begin
      error_seen_reg <= 1'b0;
    end else if (m_bin_valid && m_bin_error) begin
      error_seen_reg <= 1'b1;
    end
  end

  quiet_after_error :
  assert property (m_bin_valid && error_seen_reg |->
                   m_bin_error && m_bin_status == `JK_STATUS_OVERRUN && bits_length_zero)
  else $error("jk_ad: result after an error without a new INIT");

  // ===========================================================================
  // Arithmetic state and bits
  // ===========================================================================
  range_bounds :
  assert property (range_value >= 9'd256 && range_value <= 9'd510)
  else $error("jk_ad: range %0d outside 256 to 510", range_value);

  shift_bound :
  assert property (shift_value <= 3'd6)
  else $error("jk_ad: pending shift %0d", shift_value);

  // The range copy of the bypass and terminate compares differs from the
  // range only until the first INIT, so it must match whenever one decodes
  range_copy :
  assert property (decode_fire && !bits_length_zero && (decode_kind == `JK_BIN_BYPASS ||
                                                         decode_kind == `JK_BIN_TERMINATE)
                   |-> range_bypass_value == range_value)
  else $error("jk_ad: range copy %0d with range %0d", range_bypass_value, range_value);

  // The one-hot copy of the pending shift follows it
  shift_select_copy :
  assert property (shift_select_value == (7'b0000001 << shift_value))
  else $error("jk_ad: shift select %b with pending shift %0d", shift_select_value, shift_value);

  // The copies of the pending shift and of the bypass select agree
  consume_shift_copy :
  assert property (shift_copy_value == shift_value)
  else $error("jk_ad: consume shift %0d with pending shift %0d", shift_copy_value, shift_value);

  bypass_select_copies :
  assert property (decode_valid |-> (bypass_value == '0 || &bypass_value))
  else $error("jk_ad: bypass select copies %b differ", bypass_value);

  // Each copy of the context kind for the update enables follows the kind
  update_kind_copies :
  assert property (decode_valid |-> update_value == {3{context_kind}})
  else $error("jk_ad: update kind copies %b with context kind %b", update_value, context_kind);

  // A bypass step leaves a subtraction pending, a context bin a shift
  one_pending :
  assert property (subtrahend_value != 9'd0 |-> shift_value == 3'd0)
  else $error("jk_ad: subtraction and shift %0d both pending", shift_value);

  // The offset after its pending shift stays below the range, whatever bits come
  offset_below_range :
  assert property (!stopped |->
                   (({7'd0, offset_value} + 16'd1) << shift_value) <= {7'd0, range_value})
  else
    $error(
        "jk_ad: offset %0d shifted by %0d reaches range %0d", offset_value, shift_value, range_value
    );

  // ===========================================================================
  // Restore
  // ===========================================================================
  // The state is restored only between requests, from a state the Bitstream
  // Format allows, and the next request of the partition is its INIT
  restore_when_idle :
  assert property (restore_valid && !bits_length_zero |-> !decode_valid)
  else $error("jk_ad: restore with a request in the stage");

  restore_bounds :
  assert property (restore_valid && !bits_length_zero |->
                   restore_range >= 9'd256 && restore_range <= 9'd510 &&
                   restore_offset < restore_range)
  else $error("jk_ad: restore of range %0d and offset %0d", restore_range, restore_offset);

  restore_taken :
  assert property (restore_valid && !bits_length_zero |=>
                   range_value == $past(restore_range) && offset_value == $past(restore_offset) &&
                   shift_value == 3'd0 && !stopped && restored)
  else $error("jk_ad: restore not taken");

  restore_then_init :
  assert property (restored && accept && !decode_valid |-> s_bin_kind == `JK_BIN_INIT)
  else $error("jk_ad: restored decoder given a request of kind %0d before its INIT", s_bin_kind);

  restore_reads_nothing :
  assert property (restored && decode_valid && decode_kind == `JK_BIN_INIT |-> bits_consume == 6'd0)
  else $error("jk_ad: INIT after a restore consumed %0d bits", bits_consume);

  // While settling with the stage empty the pending shift goes as soon as
  // its bits are in
  idle_shift_taken :
  assert property (settle && !decode_valid && !stopped && shift_value != 3'd0 &&
                   bits_valid >= {3'b000, shift_value} |=> shift_value == 3'd0)
  else $error("jk_ad: idle decoder kept its pending shift");

  consume_valid_bits :
  assert property (bits_consume <= bits_valid)
  else $error("jk_ad: consumed %0d of %0d valid bits", bits_consume, bits_valid);

endmodule

bind jk_ad jk_ad_checker u_jk_ad_checker (
    .clk               (clk),
    .unit_rst_n        (rst_n),
    .s_bin_valid       (s_bin_valid),
    .s_bin_ready       (s_bin_ready),
    .s_bin_kind        (s_bin_kind),
    .s_bin_context     (s_bin_context),
    .s_bin_count       (s_bin_count),
    .m_bin_valid       (m_bin_valid),
    .m_bin_error       (m_bin_error),
    .m_bin_status      (m_bin_status),
    .m_bin_count       (m_bin_count),
    .bank_write_enable (bank_write_enable),
    .bits_valid        (bits_valid),
    .bits_length_zero  (bits_length_zero),
    .bits_consume      (bits_consume),
    .range_value       (range_reg),
    .offset_value      (offset_current),
    .subtrahend_value  (subtrahend_reg),
    .shift_value       (shift_reg),
    .shift_select_value(shift_select_reg),
    .shift_copy_value  (consume_shift_reg),
    .bypass_value      (decode_bypass_reg),
    .update_value      (decode_update_reg),
    .context_kind      (decode_context),
    .range_bypass_value(range_bypass_reg),
    .stopped           (stop_reg),
    .decode_valid      (decode_valid_reg),
    .decode_kind       ({decode_terminate | decode_init, decode_bypass | decode_init}),
    .decode_fire       (decode_fire),
    .decode_drop       (decode_drop),
    .settle            (settle),
    .restore_valid     (restore_valid),
    .restore_range     (restore_range),
    .restore_offset    (restore_offset),
    .restored          (restored_reg)
);

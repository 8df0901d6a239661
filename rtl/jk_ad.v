// =============================================================================
// jk_ad.v
// Arithmetic decoder with bypass and terminate paths
// =============================================================================

`include "jk_defs.vh"
`include "jk_ad_state.vh"

module jk_ad (
    input  wire        clk,
    input  wire        rst_n,
    // Request from the partition FSM
    input  wire        s_bin_valid,
    output wire        s_bin_ready,
    input  wire [ 1:0] s_bin_kind,
    input  wire [ 6:0] s_bin_context,
    input  wire [ 2:0] s_bin_count,
    // Result
    output wire        m_bin_valid,
    output wire [ 3:0] m_bin_values,
    output wire [ 2:0] m_bin_count,
    output wire        m_bin_error,
    output wire [ 3:0] m_bin_status,
    // Context bank
    output wire        bank_read_enable,
    output wire [ 6:0] bank_read_address,
    /* verilator lint_off UNUSEDSIGNAL */  // the bits above q >> 1 are not read
    input  wire [63:0] bank_read_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        bank_write_enable,
    output wire [ 6:0] bank_write_address,
    output wire [63:0] bank_write_data,
    // Substream bits
    /* verilator lint_off UNUSEDSIGNAL */  // one cycle reads at most ten bits
    input  wire [31:0] bits_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 5:0] bits_valid,
    input  wire [31:0] bits_past_end,
    input  wire [31:0] bits_poison_window,
    input  wire [31:0] bits_poison_read,
    input  wire        bits_length_zero,
    input  wire        bits_at_end,
    output wire [ 5:0] bits_consume,
    // Decoder state read-out and restore
    input  wire        settle,
    output wire [ 8:0] state_range,
    output wire [ 8:0] state_offset,
    input  wire        restore_valid,
    input  wire [ 8:0] restore_range,
    input  wire [ 8:0] restore_offset
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [8:0] RANGE_INIT = 9'd510;
  localparam [3:0] NO_BAD_BIT = 4'd9;

  // A context bin waits until its renormalization bits are in the window,
  // so that a failed read is reported with the bin that makes it
  localparam [4:0] CONTEXT_LOOKAHEAD = 5'd6;
  localparam [4:0] INIT_BITS = 5'd9;

  // Copies of the bypass select, one per group of multiplexers
  localparam BYPASS_STATE = 0;
  localparam BYPASS_ESTIMATE0 = 1;
  localparam BYPASS_ESTIMATE1 = 2;
  localparam BYPASS_RATE = 3;
  localparam BYPASS_DECAY0 = 4;
  localparam BYPASS_DECAY1 = 5;
  localparam BYPASS_COPIES = 6;

  (* dont_touch = "true" *)
  reg [BYPASS_COPIES-1:0] decode_bypass_reg;

  // Copies of the context kind, one per group of update registers
  localparam UPDATE_UP = 0;
  localparam UPDATE_DOWN = 1;
  localparam UPDATE_OTHER = 2;
  localparam UPDATE_COPIES = 3;

  (* dont_touch = "true" *)
  reg [UPDATE_COPIES-1:0] decode_update_reg;

  // Copy of the pending shift for the consumed count, never joined
  (* dont_touch = "true" *)
  reg [2:0] consume_shift_reg;

  // Copy of the bypass bin count for the consumed count, never joined
  (* dont_touch = "true" *)
  reg [2:0] consume_count_reg;

  // Renormalization shift of rLPS, indexed by {range[7:3], q >> 1}
  function [3*1024-1:0] lps_shift_table;
    input unused;
    integer index;
    integer table_rlps;
    integer table_shift;
    begin
      lps_shift_table = {3 * 1024{1'b0}};
      for (index = 0; index < 1024; index = index + 1) begin
        table_rlps  = (((32 + index / 32) * (index % 32)) / 8) + 4;
        table_shift = 0;
        while ((table_rlps * (1 << table_shift)) < 256) table_shift = table_shift + 1;
        lps_shift_table[3*index+:3] = table_shift[2:0];
      end
    end
  endfunction

  localparam [3*1024-1:0] LPS_SHIFT_TABLE = lps_shift_table(1'b0);

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Decoder stage
  reg         decode_valid_reg;
  reg  [ 3:0] decode_kinds_reg;
  reg  [ 6:0] decode_context_reg;
  reg  [ 2:0] decode_count_reg;
  reg         decode_admitted_stopped_reg;

  // Arithmetic state, offset before its pending subtraction or shift
  reg  [ 8:0] range_reg;
  reg  [ 8:0] range_bypass_reg;
  reg  [ 8:0] offset_reg;
  reg  [ 8:0] subtrahend_reg;
  reg  [ 2:0] shift_reg;
  reg  [ 6:0] shift_select_reg;
  reg         stop_reg;

  // Set by a restore until the INIT that follows it, which then reads nothing
  reg         restored_reg;

  // Both next estimates and means (without bit 0) of the last context bin,
  // and its value
  reg  [14:0] estimate0_up_reg;
  reg  [14:0] estimate1_up_reg;
  reg  [ 5:0] mean_up_reg;
  reg  [14:0] estimate0_down_reg;
  reg  [14:0] estimate1_down_reg;
  reg  [ 5:0] mean_down_reg;
  reg  [ 3:0] rate0_reg;
  reg  [ 3:0] rate1_reg;
  reg  [ 2:0] bin_reg;
  reg         write_enable_reg;
  reg  [ 6:0] write_address_reg;

  // Result
  reg         result_valid_reg;
  reg  [ 3:0] result_values_reg;
  reg  [ 2:0] result_count_reg;
  reg         result_error_reg;
  reg  [ 3:0] result_status_reg;

  // ===========================================================================
  // Request kinds
  // ===========================================================================
  // The kind is held one-hot, one bit per kind code
  wire        decode_context = decode_kinds_reg[`JK_BIN_CONTEXT];
  wire        decode_bypass = decode_kinds_reg[`JK_BIN_BYPASS];
  wire        decode_terminate = decode_kinds_reg[`JK_BIN_TERMINATE];
  wire        decode_init = decode_kinds_reg[`JK_BIN_INIT];
  wire        init_read = decode_init && !restored_reg;

  // ===========================================================================
  // Window checks
  // ===========================================================================
  // Bits the request needs in the window before it can decode
  reg  [ 4:0] bits_needed;
  always @(*) begin
    if (decode_init) begin
      bits_needed = restored_reg ? 5'd0 : INIT_BITS;
    end else if (decode_context) begin
      bits_needed = {2'b00, shift_reg} + CONTEXT_LOOKAHEAD;
    end else if (decode_bypass) begin
      bits_needed = {2'b00, shift_reg} + {2'b00, decode_count_reg};
    end else begin
      bits_needed = {2'b00, shift_reg};
    end
  end

  // The window may also stop at the end of the substream
  wire window_at_end = (bits_valid < 6'd32) && bits_past_end[5'd31-bits_valid[4:0]];
  wire bits_present = {1'b0, bits_valid} >= {2'b00, bits_needed};
  wire bits_ready = bits_present || window_at_end;

  // Flags of the request's own reads, after the pending shift
  wire [6:0] own_select = decode_init ? 7'b0000001 : shift_select_reg;
  reg [8:0] past_end_own;
  reg [8:0] poison_window_own;
  reg [8:0] poison_read_own;
  integer position;
  integer start;
  always @(*) begin
    past_end_own      = 9'd0;
    poison_window_own = 9'd0;
    poison_read_own   = 9'd0;
    for (position = 0; position < 9; position = position + 1) begin
      for (start = 0; start < 7; start = start + 1) begin
        past_end_own[position] = past_end_own[position] ||
            (own_select[start] && bits_past_end[31-start-position]);
        poison_window_own[position] = poison_window_own[position] ||
            (own_select[start] && bits_poison_window[31-start-position]);
        poison_read_own[position] = poison_read_own[position] ||
            (own_select[start] && bits_poison_read[31-start-position]);
      end
    end
  end

  // First bad bit of the request's own reads and its status
  reg [3:0] bad_position;
  reg [3:0] bad_status;
  integer bit_index;
  always @(*) begin
    bad_position = NO_BAD_BIT;
    bad_status   = `JK_STATUS_OVERRUN;
    for (bit_index = 8; bit_index >= 0; bit_index = bit_index - 1) begin
      if (past_end_own[bit_index]) begin
        bad_position = bit_index[3:0];
        bad_status   = `JK_STATUS_OVERRUN;
      end else if (poison_window_own[bit_index]) begin
        bad_position = bit_index[3:0];
        bad_status   = `JK_STATUS_WINDOW;
      end else if (poison_read_own[bit_index]) begin
        bad_position = bit_index[3:0];
        bad_status   = `JK_STATUS_READ;
      end
    end
  end

  // ===========================================================================
  // Stage control
  // ===========================================================================
  // After an error only INIT runs. Requests taken meanwhile are dropped, but
  // a zero-length partition still answers OVERRUN.
  wire decode_live = decode_valid_reg &&
      (!stop_reg || decode_init || (decode_admitted_stopped_reg && bits_length_zero));
  wire decode_drop = decode_valid_reg && !decode_live;
  wire terminate_wait = decode_terminate && (shift_reg != 3'd0);

  // The pending shift is taken only once its bits are in the window, because
  // a source may withdraw bits it showed before
  wire shift_present = decode_init || (bits_valid >= {3'b000, shift_reg});
  wire decode_fire = decode_live &&
      (bits_length_zero || (bits_ready && shift_present && !terminate_wait));
  wire decode_free = !decode_valid_reg || decode_fire || decode_drop;

  // A waiting request lets the pending shift go ahead of it
  wire pending_only = decode_live && !decode_fire && !decode_init && (shift_reg != 3'd0) &&
      shift_present;

  // Kept as one wire, or each select copy below gets its own accept logic
  (* keep = "true" *)
  wire accept = s_bin_valid && decode_free;
  wire decode_ok = decode_fire && !bits_length_zero;
  wire restore_take = restore_valid && !bits_length_zero;
  wire context_fire = decode_ok && decode_context;

  assign s_bin_ready       = decode_free;
  assign bank_read_enable  = accept && (s_bin_kind == `JK_BIN_CONTEXT);
  assign bank_read_address = s_bin_context;

  // ===========================================================================
  // Offset after the pending subtraction and shift
  // ===========================================================================
  // A bypass step leaves its multiple of R to be taken off here, at the
  // start of the next cycle, where it is done before the window arrives.
  // At most one of the two is pending.
  wire [8:0] offset_current = offset_reg - subtrahend_reg;

  // The shifted offset has no bits above the range, so the top ones drop.
  // The shift selects through its one-hot copy, because the binary one
  // cannot reach every multiplexer here in time.
  wire [8:0] offset_shifted[0:6];
  assign offset_shifted[0] = offset_current;
  assign offset_shifted[1] = {offset_reg[7:0], bits_window[31]};
  assign offset_shifted[2] = {offset_reg[6:0], bits_window[31:30]};
  assign offset_shifted[3] = {offset_reg[5:0], bits_window[31:29]};
  assign offset_shifted[4] = {offset_reg[4:0], bits_window[31:28]};
  assign offset_shifted[5] = {offset_reg[3:0], bits_window[31:27]};
  assign offset_shifted[6] = {offset_reg[2:0], bits_window[31:26]};

  reg [8:0] offset_full;
  integer full_shift;
  always @(*) begin
    offset_full = 9'd0;
    for (full_shift = 0; full_shift < 7; full_shift = full_shift + 1) begin
      offset_full = offset_full | ({9{shift_select_reg[full_shift]}} & offset_shifted[full_shift]);
    end
  end

  wire [8:0] offset_init = bits_window[31:23];

  // ===========================================================================
  // Context state
  // ===========================================================================
  // The last bin selects its next state one cycle late, off the loop, and
  // its MPS and q >> 1 come from the stored mean only here. The bin is held
  // in three copies, one per group of multiplexers.
  wire [14:0] estimate0_last = bin_reg[1] ? estimate0_up_reg : estimate0_down_reg;
  wire [14:0] estimate1_last = bin_reg[2] ? estimate1_up_reg : estimate1_down_reg;
  wire mps_last = bin_reg[0] ? mean_up_reg[5] : mean_down_reg[5];
  wire [ 4:0] q_half_last = bin_reg[0] ? (mean_up_reg[4:0] ^ {5{mean_up_reg[5]}}) :
      (mean_down_reg[4:0] ^ {5{mean_down_reg[5]}});

  // The bank misses the write-back of the bin before, so a bin on the same
  // context takes the state from the bypass
  wire [14:0] estimate0 = decode_bypass_reg[BYPASS_ESTIMATE0] ? estimate0_last :
      bank_read_data[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB];
  wire [14:0] estimate1 = decode_bypass_reg[BYPASS_ESTIMATE1] ? estimate1_last :
      bank_read_data[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB];
  wire [ 3:0] rate0 = decode_bypass_reg[BYPASS_RATE] ? rate0_reg :
      bank_read_data[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB];
  wire [ 3:0] rate1 = decode_bypass_reg[BYPASS_RATE] ? rate1_reg :
      bank_read_data[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB];
  wire mps = decode_bypass_reg[BYPASS_STATE] ? mps_last : bank_read_data[`JK_STATE_MPS];
  wire [ 4:0] q_half = decode_bypass_reg[BYPASS_STATE] ? q_half_last :
      bank_read_data[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB];

  // ===========================================================================
  // Context bin
  // ===========================================================================
  // Each use sums the partial products of P = (R >> 3) * (q >> 1) itself,
  // in one carry-save tree with its own constant, so that P never waits for
  // a carry-propagate add of its own. rLPS is (P + 32) >> 3, and X - rLPS is
  // (8X - P - 25) >> 3, whose sign is the LPS compare. Each -P term is taken
  // as the complement of its partial product plus one, and the five ones go
  // into the constant.
  wire [10:0] partial0 = q_half[0] ? {5'd0, range_reg[8:3]} : 11'd0;
  wire [10:0] partial1 = q_half[1] ? {4'd0, range_reg[8:3], 1'b0} : 11'd0;
  wire [10:0] partial2 = q_half[2] ? {3'd0, range_reg[8:3], 2'b00} : 11'd0;
  wire [10:0] partial3 = q_half[3] ? {2'd0, range_reg[8:3], 3'b000} : 11'd0;
  wire [10:0] partial4 = q_half[4] ? {1'd0, range_reg[8:3], 4'b0000} : 11'd0;
  wire [12:0] minus0 = ~{2'd0, partial0};
  wire [12:0] minus1 = ~{2'd0, partial1};
  wire [12:0] minus2 = ~{2'd0, partial2};
  wire [12:0] minus3 = ~{2'd0, partial3};
  wire [12:0] minus4 = ~{2'd0, partial4};
  wire [12:0] offset_base = {1'b0, offset_full, 3'b000} - 13'd20;
  wire [12:0] range_base = {1'b0, range_reg, 3'b000} - 13'd20;

  /* verilator lint_off UNUSEDSIGNAL */  // the low bits only carry into the floor
  wire [11:0] rlps_sum = {1'b0, partial0} + {1'b0, partial1} + {1'b0, partial2} +
      {1'b0, partial3} + {1'b0, partial4} + 12'd32;
  wire [12:0] offset_excess = offset_base + minus0 + minus1 + minus2 + minus3 + minus4;
  wire [12:0] range_excess = range_base + minus0 + minus1 + minus2 + minus3 + minus4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] rlps = rlps_sum[10:3];
  wire lps = offset_excess[12];
  wire [8:0] offset_mps = offset_excess[11:3];
  wire [8:0] range_mps = range_excess[11:3];

  // Renormalization shifts
  wire [9:0] lps_index = {range_reg[7:3], q_half};
  wire [2:0] shift_lps = LPS_SHIFT_TABLE[3*lps_index+:3];
  wire [6:0] shift_lps_select = 7'b0000001 << shift_lps;
  wire [8:0] range_lps = {1'b0, rlps} << shift_lps;
  wire shift_mps = !range_mps[8];
  wire [8:0] range_mps_normal = shift_mps ? {range_mps[7:0], 1'b0} : range_mps;

  wire bin_context = lps ^ mps;

  // Both next estimates, selected by the bin a cycle later. The bank and
  // the bypass shift apart, so that the late rate bits of the bank drive
  // only their own shifter.
  localparam [14:0] ESTIMATE_ONES = 15'h7FFF;
  wire [14:0] decay0 = decode_bypass_reg[BYPASS_DECAY0] ? (estimate0_last >> rate0_reg) :
      (bank_read_data[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] >>
       bank_read_data[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB]);
  wire [14:0] decay1 = decode_bypass_reg[BYPASS_DECAY1] ? (estimate1_last >> rate1_reg) :
      (bank_read_data[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] >>
       bank_read_data[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB]);
  wire [14:0] growth0 = ~decay0 & (ESTIMATE_ONES >> rate0);
  wire [14:0] growth1 = ~decay1 & (ESTIMATE_ONES >> rate1);

  // Each estimate is summed in a low part of nine bits and a high part that
  // is formed for both carries, so that no carry ripples through all 15 bits
  wire [9:0] low0_up = {1'b0, estimate0[8:0]} + {1'b0, growth0[8:0]};
  wire [9:0] low1_up = {1'b0, estimate1[8:0]} + {1'b0, growth1[8:0]};
  wire [9:0] low0_down = {1'b0, estimate0[8:0]} - {1'b0, decay0[8:0]};
  wire [9:0] low1_down = {1'b0, estimate1[8:0]} - {1'b0, decay1[8:0]};
  wire borrow0 = low0_down[9];
  wire borrow1 = low1_down[9];

  wire [5:0] high0_up = estimate0[14:9] + growth0[14:9];
  wire [5:0] high1_up = estimate1[14:9] + growth1[14:9];
  wire [5:0] high0_down = estimate0[14:9] - decay0[14:9];
  wire [5:0] high1_down = estimate1[14:9] - decay1[14:9];
  wire [5:0] high0_up_carry = high0_up + 6'd1;
  wire [5:0] high1_up_carry = high1_up + 6'd1;
  wire [5:0] high0_down_borrow = high0_down - 6'd1;
  wire [5:0] high1_down_borrow = high1_down - 6'd1;

  wire [14:0] estimate0_up = {low0_up[9] ? high0_up_carry : high0_up, low0_up[8:0]};
  wire [14:0] estimate1_up = {low1_up[9] ? high1_up_carry : high1_up, low1_up[8:0]};
  wire [14:0] estimate0_down = {borrow0 ? high0_down_borrow : high0_down, low0_down[8:0]};
  wire [14:0] estimate1_down = {borrow1 ? high1_down_borrow : high1_down, low1_down[8:0]};

  // Their means from the high bits and the carries out of bit 8. The high
  // sums are formed beside the carries, which then only select one of them.
  wire [6:0] high_up = {1'b0, estimate0[14:9]} + {1'b0, estimate1[14:9]} +
      {1'b0, growth0[14:9]} + {1'b0, growth1[14:9]};
  wire [6:0] high_down = {1'b0, estimate0[14:9]} + {1'b0, estimate1[14:9]} +
      ~{1'b0, decay0[14:9]} + ~{1'b0, decay1[14:9]};
  wire [6:0] high_up_one = high_up + 7'd1;
  wire [6:0] high_up_two = high_up + 7'd2;
  wire [6:0] high_down_one = high_down + 7'd1;
  wire [6:0] high_down_two = high_down + 7'd2;

  /* verilator lint_off UNUSEDSIGNAL */  // q >> 1 drops the low bit of the mean
  wire [6:0] mean_up = (low0_up[9] && low1_up[9]) ? high_up_two :
      (low0_up[9] || low1_up[9]) ? high_up_one : high_up;
  wire [6:0] mean_down = (!borrow0 && !borrow1) ? high_down_two :
      (!borrow0 || !borrow1) ? high_down_one : high_down;
  /* verilator lint_on UNUSEDSIGNAL */

  // A renormalization read that fails belongs to this bin
  wire context_bad = (bad_position < {1'b0, shift_lps});
  wire context_bad_mps = shift_mps && (bad_position == 4'd0);
  wire context_error = lps ? context_bad : context_bad_mps;

  // ===========================================================================
  // Bypass bins: k bins divide (V << k | bits) by R in one step
  // ===========================================================================
  // The new offset V' is {A, W} >> (10 - n), with A the current offset, W the
  // top ten window bits and n the pending shift plus k, because A << n never
  // loses a bit. The shift is taken in two steps steered by the registers
  // themselves, so that it waits for no sum of the two.
  wire [3:0] bypass_shift = {1'b0, consume_shift_reg} + {1'b0, consume_count_reg};
  wire [17:0] window_offset = {offset_reg[7:0], bits_window[31:22]};
  wire [12:0] offset_window[0:6];
  assign offset_window[0] = {offset_current, bits_window[31:28]};
  assign offset_window[1] = window_offset[17:5];
  assign offset_window[2] = window_offset[16:4];
  assign offset_window[3] = window_offset[15:3];
  assign offset_window[4] = window_offset[14:2];
  assign offset_window[5] = window_offset[13:1];
  assign offset_window[6] = window_offset[12:0];

  reg [12:0] offset_pending;
  integer pending_shift;
  always @(*) begin
    offset_pending = 13'd0;
    for (pending_shift = 0; pending_shift < 7; pending_shift = pending_shift + 1) begin
      offset_pending = offset_pending |
          ({13{shift_select_reg[pending_shift]}} & offset_window[pending_shift]);
    end
  end

  // V' is below 16 x R, so it has 13 bits
  reg [12:0] offset_bypass;
  always @(*) begin
    case (decode_count_reg)
      3'd1:    offset_bypass = {3'd0, offset_pending[12:3]};
      3'd2:    offset_bypass = {2'd0, offset_pending[12:2]};
      3'd3:    offset_bypass = {1'd0, offset_pending[12:1]};
      default: offset_bypass = offset_pending;
    endcase
  end

  wire [15:1] bypass_at_least;
  wire [ 8:0] bypass_multiple [0:15];
  assign bypass_multiple[0] = 9'd0;
  genvar multiple;
  generate
    for (multiple = 1; multiple < 16; multiple = multiple + 1) begin : g_bypass
      localparam [4:0] FACTOR = multiple;
      wire [12:0] multiple_of_range = {4'd0, range_bypass_reg} * {8'd0, FACTOR};
      assign bypass_at_least[multiple] = offset_bypass >= multiple_of_range;
      assign bypass_multiple[multiple] = multiple_of_range[8:0];
    end
  endgenerate

  // The compares are a thermometer code, so the quotient is its length. The
  // new offset keeps its multiple of R pending, taken modulo 512 because the
  // remainder is below R.
  wire [15:0] bypass_select = {
    bypass_at_least[15], bypass_at_least[14:1] & ~bypass_at_least[15:2], !bypass_at_least[1]
  };
  reg [3:0] bypass_quotient;
  reg [8:0] bypass_subtrahend;
  integer quotient;
  always @(*) begin
    bypass_quotient   = 4'd0;
    bypass_subtrahend = 9'd0;
    for (quotient = 0; quotient < 16; quotient = quotient + 1) begin
      bypass_quotient = bypass_quotient | ({4{bypass_select[quotient]}} & quotient[3:0]);
      bypass_subtrahend = bypass_subtrahend |
          ({9{bypass_select[quotient]}} & bypass_multiple[quotient]);
    end
  end

  wire       bypass_error = bad_position < {1'b0, decode_count_reg};

  // ===========================================================================
  // Terminate bin and initialization
  // ===========================================================================
  wire [8:0] range_terminate = range_bypass_reg - 9'd2;
  wire       bin_terminate = offset_current >= range_terminate;
  wire       terminate_error = !(bin_terminate && bits_at_end);

  wire       init_bad = bad_position != NO_BAD_BIT;
  wire       init_syntax = offset_init >= RANGE_INIT;

  // ===========================================================================
  // Result and consumed bits
  // ===========================================================================
  // Every result but that of a context bin is known early. A context bin's
  // error and status are chosen from its two outcomes by the late LPS
  // compare, and the early terms are held on their own wires, so that
  // synthesis does not fold them in behind that compare.
  reg        other_error;
  reg  [3:0] other_status;
  reg  [3:0] other_values;
  always @(*) begin
    other_error  = 1'b0;
    other_status = `JK_STATUS_OK;
    other_values = 4'd0;
    if (decode_bypass) begin
      other_values = bypass_quotient;
      other_error  = bypass_error;
      other_status = bypass_error ? bad_status : `JK_STATUS_OK;
    end else if (decode_terminate) begin
      other_values = {3'b000, bin_terminate};
      other_error  = terminate_error;
      other_status = terminate_error ? `JK_STATUS_TERMINATE : `JK_STATUS_OK;
    end else if (init_read) begin
      other_error  = init_bad || init_syntax;
      other_status = init_bad ? bad_status : init_syntax ? `JK_STATUS_SYNTAX : `JK_STATUS_OK;
    end
    if (bits_length_zero) begin
      other_error  = 1'b1;
      other_status = `JK_STATUS_OVERRUN;
    end
  end

  (* keep = "true" *)
  wire context_result = decode_context && !bits_length_zero;
  (* keep = "true" *)
  wire [3:0] context_bad_status = bad_status;

  wire result_error = context_result ? context_error : other_error;
  wire [3:0] result_status = !context_result ? other_status :
      context_error ? context_bad_status : `JK_STATUS_OK;
  wire [3:0] result_values = decode_context ? {3'b000, bin_context} : other_values;
  wire [2:0] result_count = decode_context ? 3'd1 : decode_bypass ? decode_count_reg :
      decode_terminate ? 3'd1 : 3'd0;

  // The bits taken follow from the window checks alone. Whether the request
  // decodes now or only lets its pending shift go ahead, the shift is taken
  // once it is in the window, and a bypass adds its bins once they are in
  // too. This keeps the count off the decode and result logic. The count
  // reads its own copies of the shift and of the bin count, because the
  // window source behind it spreads the count over many gates, and the
  // decoder's own count drives the bypass divider.
  wire consume_live = decode_live && !bits_length_zero;
  wire consume_shift_present = decode_init || (bits_valid >= {3'b000, consume_shift_reg});
  wire bypass_present = {1'b0, bits_valid} >= {3'b000, bypass_shift};
  wire init_present = bits_valid >= {2'b00, INIT_BITS[3:0]};

  // While settle is high an idle decoder takes its pending shift as soon as
  // the bits are in the window, so that its range, offset and the stream's
  // bit count agree with the decoder state of the Bitstream Format. The
  // shift waits for the next request otherwise, which keeps the consume
  // timing of normal decoding.
  wire idle_flush = settle && !decode_valid_reg && !stop_reg && (shift_reg != 3'd0) &&
      (bits_valid >= {3'b000, shift_reg});
  wire idle_consume = settle && !decode_valid_reg && !stop_reg &&
      (bits_valid >= {3'b000, consume_shift_reg});

  reg [5:0] consume;
  always @(*) begin
    consume = 6'd0;
    if (consume_live) begin
      if (decode_init) begin
        consume = (init_present && !restored_reg) ? {1'b0, INIT_BITS} : 6'd0;
      end else if (consume_shift_present) begin
        consume = (decode_bypass && bypass_present) ? {2'b00, bypass_shift} :
            {3'b000, consume_shift_reg};
      end
    end else if (idle_consume) begin
      consume = {3'b000, consume_shift_reg};
    end
  end

  assign bits_consume = consume;

  // ===========================================================================
  // Decoder stage register
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg <= 1'b0;
    end else if (accept) begin
      decode_valid_reg <= 1'b1;
    end else if (decode_fire || decode_drop) begin
      decode_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_kinds_reg <= 4'd0;
      decode_context_reg <= 7'd0;
      decode_count_reg <= 3'd0;
      consume_count_reg <= 3'd0;
      decode_admitted_stopped_reg <= 1'b0;
    end else if (accept) begin
      decode_kinds_reg <= 4'b0001 << s_bin_kind;
      decode_context_reg <= s_bin_context;
      decode_count_reg <= s_bin_count;
      consume_count_reg <= s_bin_count;
      decode_admitted_stopped_reg <= stop_reg;
    end
  end

  // A request on the context decoding now takes its state from the bypass.
  // The select is held in one copy per group of multiplexers, because one
  // register cannot reach them all in time. The attribute keeps synthesis
  // from joining the equal copies, which it did where a partition never
  // issues some kinds of request. The compare is kept as one wire, so that
  // only the registers themselves are copied.
  (* keep = "true" *)
  wire same_context = context_fire && (s_bin_context == decode_context_reg);
  always @(posedge clk) begin
    if (!rst_n) begin
      decode_bypass_reg <= {BYPASS_COPIES{1'b0}};
    end else if (accept) begin
      decode_bypass_reg <= {BYPASS_COPIES{same_context}};
    end
  end

  // The update registers of a context bin are enabled in three groups, each
  // by its own copy of the kind, so that the late fire signal reaches three
  // gates rather than every register
  always @(posedge clk) begin
    if (!rst_n) begin
      decode_update_reg <= {UPDATE_COPIES{1'b0}};
    end else if (accept) begin
      decode_update_reg <= {UPDATE_COPIES{s_bin_kind == `JK_BIN_CONTEXT}};
    end
  end

  wire [UPDATE_COPIES-1:0] update_enable = {UPDATE_COPIES{decode_ok}} & decode_update_reg;

  // ===========================================================================
  // Arithmetic state
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg         <= RANGE_INIT;
      offset_reg        <= 9'd0;
      subtrahend_reg    <= 9'd0;
      shift_reg         <= 3'd0;
      consume_shift_reg <= 3'd0;
      shift_select_reg  <= 7'b0000001;
      stop_reg          <= 1'b0;
    end else if (restore_take) begin
      range_reg         <= restore_range;
      offset_reg        <= restore_offset;
      subtrahend_reg    <= 9'd0;
      shift_reg         <= 3'd0;
      consume_shift_reg <= 3'd0;
      shift_select_reg  <= 7'b0000001;
      stop_reg          <= 1'b0;
    end else begin
      if (pending_only || idle_flush) begin
        offset_reg        <= offset_full;
        subtrahend_reg    <= 9'd0;
        shift_reg         <= 3'd0;
        consume_shift_reg <= 3'd0;
        shift_select_reg  <= 7'b0000001;
      end else if (decode_ok) begin
        if (decode_context) begin
          range_reg         <= lps ? range_lps : range_mps_normal;
          offset_reg        <= lps ? offset_full : offset_mps;
          subtrahend_reg    <= 9'd0;
          shift_reg         <= lps ? shift_lps : {2'b00, shift_mps};
          consume_shift_reg <= lps ? shift_lps : {2'b00, shift_mps};
          shift_select_reg  <= lps ? shift_lps_select : {5'd0, shift_mps, !shift_mps};
        end else if (decode_bypass) begin
          offset_reg        <= offset_bypass[8:0];
          subtrahend_reg    <= bypass_subtrahend;
          shift_reg         <= 3'd0;
          consume_shift_reg <= 3'd0;
          shift_select_reg  <= 7'b0000001;
        end else if (init_read && !init_bad && !init_syntax) begin
          range_reg         <= RANGE_INIT;
          offset_reg        <= offset_init;
          subtrahend_reg    <= 9'd0;
          shift_reg         <= 3'd0;
          consume_shift_reg <= 3'd0;
          shift_select_reg  <= 7'b0000001;
        end
      end
      if (decode_fire) begin
        stop_reg <= result_error;
      end
    end
  end

  // The bypass and terminate compares read their own copy of the range, so
  // that the context loop's range drives fewer gates. The copy is held apart
  // by its reset value, because synthesis joins registers that are equal from
  // reset on. No bypass or terminate bin decodes before the first INIT.
  always @(posedge clk) begin
    if (!rst_n) begin
      range_bypass_reg <= 9'd0;
    end else if (decode_ok && decode_context) begin
      range_bypass_reg <= lps ? range_lps : range_mps_normal;
    end else if (decode_ok && init_read && !init_bad && !init_syntax) begin
      range_bypass_reg <= RANGE_INIT;
    end else if (restore_take) begin
      range_bypass_reg <= restore_range;
    end
  end

  // ===========================================================================
  // Restore and read-out
  // ===========================================================================
  // A restore comes only while the stage is empty. A partition of length
  // zero is never started, so its decoder ignores the restore.
  always @(posedge clk) begin
    if (!rst_n) begin
      restored_reg <= 1'b0;
    end else if (restore_take) begin
      restored_reg <= 1'b1;
    end else if (decode_fire && decode_init) begin
      restored_reg <= 1'b0;
    end
  end

  assign state_range  = range_reg;
  assign state_offset = offset_current;

  // ===========================================================================
  // Context update and write-back
  // ===========================================================================
  always @(posedge clk) begin
    if (update_enable[UPDATE_UP]) begin
      estimate0_up_reg <= estimate0_up;
      estimate1_up_reg <= estimate1_up;
      mean_up_reg      <= mean_up[6:1];
    end
    if (update_enable[UPDATE_DOWN]) begin
      estimate0_down_reg <= estimate0_down;
      estimate1_down_reg <= estimate1_down;
      mean_down_reg      <= mean_down[6:1];
    end
    if (update_enable[UPDATE_OTHER]) begin
      rate0_reg         <= rate0;
      rate1_reg         <= rate1;
      bin_reg           <= {3{bin_context}};
      write_address_reg <= decode_context_reg;
    end
  end

  reg [63:0] write_data;
  always @(*) begin
    write_data = 64'd0;
    write_data[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] = estimate0_last;
    write_data[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] = estimate1_last;
    write_data[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB] = rate0_reg;
    write_data[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB] = rate1_reg;
    write_data[`JK_STATE_MPS] = mps_last;
    write_data[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB] = q_half_last;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_enable_reg <= 1'b0;
    end else begin
      write_enable_reg <= context_fire;
    end
  end

  assign bank_write_enable  = write_enable_reg;
  assign bank_write_address = write_address_reg;
  assign bank_write_data    = write_data;

  // ===========================================================================
  // Result register
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= decode_fire;
    end
  end

  always @(posedge clk) begin
    if (decode_fire) begin
      result_values_reg <= result_values;
      result_count_reg  <= result_count;
      result_error_reg  <= result_error;
      result_status_reg <= result_status;
    end
  end

  assign m_bin_valid  = result_valid_reg;
  assign m_bin_values = result_values_reg;
  assign m_bin_count  = result_count_reg;
  assign m_bin_error  = result_error_reg;
  assign m_bin_status = result_status_reg;

endmodule

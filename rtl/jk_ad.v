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
    /* verilator lint_off UNUSEDSIGNAL */  // bank word bits above the state are spare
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
    output wire [ 5:0] bits_consume
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [8:0] RANGE_INIT = 9'd510;
  localparam [3:0] NO_BAD_BIT = 4'd9;
  localparam STATE_W = `JK_STATE_USED_W;

  // A context bin waits until its renormalization bits are in the window,
  // so that a failed read is reported with the bin that makes it
  localparam [4:0] CONTEXT_LOOKAHEAD = 5'd6;
  localparam [4:0] INIT_BITS = 5'd9;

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
  reg                decode_valid_reg;
  reg  [        1:0] decode_kind_reg;
  reg  [        6:0] decode_context_reg;
  reg  [        2:0] decode_count_reg;
  reg                decode_bypass_reg;
  reg                decode_admitted_stopped_reg;

  // Arithmetic state, offset before its pending shift
  reg  [        8:0] range_reg;
  reg  [        8:0] offset_reg;
  reg  [        2:0] shift_reg;
  reg                stop_reg;

  // Both next states of the last context bin and its value
  reg  [STATE_W-1:0] state_up_reg;
  reg  [STATE_W-1:0] state_down_reg;
  reg                bin_reg;
  reg                write_enable_reg;
  reg  [        6:0] write_address_reg;

  // Result
  reg                result_valid_reg;
  reg  [        3:0] result_values_reg;
  reg  [        2:0] result_count_reg;
  reg                result_error_reg;
  reg  [        3:0] result_status_reg;

  // ===========================================================================
  // Request kinds
  // ===========================================================================
  wire               decode_context = decode_kind_reg == `JK_BIN_CONTEXT;
  wire               decode_terminate = decode_kind_reg == `JK_BIN_TERMINATE;
  wire               decode_init = decode_kind_reg == `JK_BIN_INIT;

  // ===========================================================================
  // Window checks
  // ===========================================================================
  // Bits the request needs in the window before it can decode
  reg  [        4:0] bits_needed;
  always @(*) begin
    case (decode_kind_reg)
      `JK_BIN_CONTEXT: bits_needed = {2'b00, shift_reg} + CONTEXT_LOOKAHEAD;
      `JK_BIN_BYPASS:  bits_needed = {2'b00, shift_reg} + {2'b00, decode_count_reg};
      `JK_BIN_INIT:    bits_needed = INIT_BITS;
      default:         bits_needed = {2'b00, shift_reg};
    endcase
  end

  // The window may also stop at the end of the substream
  wire window_at_end = (bits_valid < 6'd32) && bits_past_end[5'd31-bits_valid[4:0]];
  wire bits_present = {1'b0, bits_valid} >= {2'b00, bits_needed};
  wire bits_ready = bits_present || window_at_end;

  // Flags of the request's own reads, after the pending shift
  wire [4:0] own_start = decode_init ? 5'd0 : {2'b00, shift_reg};
  reg [8:0] past_end_own;
  reg [8:0] poison_window_own;
  reg [8:0] poison_read_own;
  integer position;
  always @(*) begin
    for (position = 0; position < 9; position = position + 1) begin
      past_end_own[position]      = bits_past_end[5'd31-own_start-position[4:0]];
      poison_window_own[position] = bits_poison_window[5'd31-own_start-position[4:0]];
      poison_read_own[position]   = bits_poison_read[5'd31-own_start-position[4:0]];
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

  wire accept = s_bin_valid && decode_free;
  wire decode_ok = decode_fire && !bits_length_zero;
  wire context_fire = decode_ok && decode_context;

  assign s_bin_ready       = decode_free;
  assign bank_read_enable  = accept && (s_bin_kind == `JK_BIN_CONTEXT);
  assign bank_read_address = s_bin_context;

  // ===========================================================================
  // Offset after the pending shift
  // ===========================================================================
  // The shifted offset has no bits above the range, so the top ones drop
  reg [8:0] offset_full;
  always @(*) begin
    case (shift_reg)
      3'd0:    offset_full = offset_reg;
      3'd1:    offset_full = {offset_reg[7:0], bits_window[31]};
      3'd2:    offset_full = {offset_reg[6:0], bits_window[31:30]};
      3'd3:    offset_full = {offset_reg[5:0], bits_window[31:29]};
      3'd4:    offset_full = {offset_reg[4:0], bits_window[31:28]};
      3'd5:    offset_full = {offset_reg[3:0], bits_window[31:27]};
      default: offset_full = {offset_reg[2:0], bits_window[31:26]};
    endcase
  end

  // Bypass bins shift in up to four bits more, below 16 x R
  wire [ 3:0] bypass_shift = {1'b0, shift_reg} + {1'b0, decode_count_reg};
  reg  [12:0] offset_bypass;
  always @(*) begin
    case (bypass_shift)
      4'd1:    offset_bypass = {3'b000, offset_reg, bits_window[31]};
      4'd2:    offset_bypass = {2'b00, offset_reg, bits_window[31:30]};
      4'd3:    offset_bypass = {1'b0, offset_reg, bits_window[31:29]};
      4'd4:    offset_bypass = {offset_reg, bits_window[31:28]};
      4'd5:    offset_bypass = {offset_reg[7:0], bits_window[31:27]};
      4'd6:    offset_bypass = {offset_reg[6:0], bits_window[31:26]};
      4'd7:    offset_bypass = {offset_reg[5:0], bits_window[31:25]};
      4'd8:    offset_bypass = {offset_reg[4:0], bits_window[31:24]};
      4'd9:    offset_bypass = {offset_reg[3:0], bits_window[31:23]};
      default: offset_bypass = {offset_reg[2:0], bits_window[31:22]};
    endcase
  end

  wire [8:0] offset_init = bits_window[31:23];

  // ===========================================================================
  // Context bin
  // ===========================================================================
  // The last bin selects its next state one cycle late, off the loop
  wire [STATE_W-1:0] state_last = bin_reg ? state_up_reg : state_down_reg;
  wire [STATE_W-1:0] state_in = decode_bypass_reg ? state_last : bank_read_data[STATE_W-1:0];

  wire [14:0] estimate0 = state_in[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB];
  wire [14:0] estimate1 = state_in[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB];
  wire [3:0] rate0 = state_in[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB];
  wire [3:0] rate1 = state_in[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB];
  wire mps = state_in[`JK_STATE_MPS];
  wire [4:0] q_half = state_in[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB];
  wire [6:0] q_triple = state_in[`JK_STATE_QTRIPLE_MSB:`JK_STATE_QTRIPLE_LSB];

  // (R >> 3) * (q >> 1) as three radix-4 rows. R[8] is always set, and the
  // stored 3 x (q >> 1) leaves one multiplexer on the late operand.
  wire [6:0] q_single = {2'b00, q_half};
  wire [6:0] q_double = {1'b0, q_half, 1'b0};
  reg [6:0] row_low;
  reg [6:0] row_middle;
  always @(*) begin
    case (range_reg[4:3])
      2'd0:    row_low = 7'd0;
      2'd1:    row_low = q_single;
      2'd2:    row_low = q_double;
      default: row_low = q_triple;
    endcase
    case (range_reg[6:5])
      2'd0:    row_middle = 7'd0;
      2'd1:    row_middle = q_single;
      2'd2:    row_middle = q_double;
      default: row_middle = q_triple;
    endcase
  end
  wire [6:0] row_high = range_reg[7] ? q_triple : q_double;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits only carry into the floor
  wire [10:0] product = {4'd0, row_low} + {2'd0, row_middle, 2'd0} + {row_high, 4'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // rLPS and the compare as the sign of V - rLPS
  wire [7:0] rlps = product[10:3] + 8'd4;
  wire [9:0] offset_difference = {1'b0, offset_full} - {2'b00, product[10:3]} - 10'd4;
  wire [8:0] range_mps = range_reg - {1'b0, product[10:3]} - 9'd4;
  wire lps = offset_difference[9];
  wire [8:0] offset_mps = offset_difference[8:0];

  // Renormalization shifts
  wire [9:0] lps_index = {range_reg[7:3], q_half};
  wire [2:0] shift_lps = LPS_SHIFT_TABLE[3*lps_index+:3];
  wire [8:0] range_lps = {1'b0, rlps} << shift_lps;
  wire shift_mps = !range_mps[8];
  wire [8:0] range_mps_normal = shift_mps ? {range_mps[7:0], 1'b0} : range_mps;

  wire bin_context = lps ^ mps;

  // Both next states and their MPS and q, selected by the bin
  wire [14:0] estimate0_up = estimate0 + ((~estimate0) >> rate0);
  wire [14:0] estimate1_up = estimate1 + ((~estimate1) >> rate1);
  wire [14:0] estimate0_down = estimate0 - (estimate0 >> rate0);
  wire [14:0] estimate1_down = estimate1 - (estimate1 >> rate1);
  /* verilator lint_off UNUSEDSIGNAL */  // q >> 1 drops the low bit of the sum
  wire [6:0] mean_up = {1'b0, estimate0_up[14:9]} + {1'b0, estimate1_up[14:9]};
  wire [6:0] mean_down = {1'b0, estimate0_down[14:9]} + {1'b0, estimate1_down[14:9]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] q_half_up = mean_up[6] ? ~mean_up[5:1] : mean_up[5:1];
  wire [4:0] q_half_down = mean_down[6] ? ~mean_down[5:1] : mean_down[5:1];
  wire [6:0] q_triple_up = {2'b00, q_half_up} + {1'b0, q_half_up, 1'b0};
  wire [6:0] q_triple_down = {2'b00, q_half_down} + {1'b0, q_half_down, 1'b0};
  wire [STATE_W-1:0] state_up = {
    q_triple_up, q_half_up, mean_up[6], rate1, rate0, estimate1_up, estimate0_up
  };
  wire [STATE_W-1:0] state_down = {
    q_triple_down, q_half_down, mean_down[6], rate1, rate0, estimate1_down, estimate0_down
  };

  // A renormalization read that fails belongs to this bin
  wire context_bad = (bad_position < {1'b0, shift_lps});
  wire context_bad_mps = shift_mps && (bad_position == 4'd0);
  wire context_error = lps ? context_bad : context_bad_mps;

  // ===========================================================================
  // Bypass bins: k bins divide (V << k | bits) by R in one step
  // ===========================================================================
  wire [15:1] bypass_at_least;
  wire [13:0] bypass_difference[1:15];
  genvar multiple;
  generate
    for (multiple = 1; multiple < 16; multiple = multiple + 1) begin : g_bypass
      localparam [4:0] FACTOR = multiple;
      wire [13:0] multiple_of_range = {5'b00000, range_reg} * {9'd0, FACTOR};
      assign bypass_difference[multiple] = {1'b0, offset_bypass} - multiple_of_range;
      assign bypass_at_least[multiple]   = !bypass_difference[multiple][13];
    end
  endgenerate

  reg [3:0] bypass_quotient;
  reg [8:0] bypass_remainder;
  integer quotient;
  always @(*) begin
    bypass_quotient  = 4'd0;
    bypass_remainder = offset_bypass[8:0];
    for (quotient = 1; quotient < 16; quotient = quotient + 1) begin
      if (bypass_at_least[quotient]) begin
        bypass_quotient  = quotient[3:0];
        bypass_remainder = bypass_difference[quotient][8:0];
      end
    end
  end

  wire       bypass_error = bad_position < {1'b0, decode_count_reg};

  // ===========================================================================
  // Terminate bin and initialization
  // ===========================================================================
  wire [8:0] range_terminate = range_reg - 9'd2;
  wire       bin_terminate = offset_reg >= range_terminate;
  wire       terminate_error = !(bin_terminate && bits_at_end);

  wire       init_bad = bad_position != NO_BAD_BIT;
  wire       init_syntax = offset_init >= RANGE_INIT;

  // ===========================================================================
  // Result and consumed bits
  // ===========================================================================
  reg        result_error;
  reg  [3:0] result_status;
  reg  [3:0] result_values;
  reg  [2:0] result_count;
  always @(*) begin
    result_error  = 1'b0;
    result_status = `JK_STATUS_OK;
    result_values = 4'd0;
    result_count  = 3'd0;
    case (decode_kind_reg)
      `JK_BIN_CONTEXT: begin
        result_values = {3'b000, bin_context};
        result_count  = 3'd1;
        result_error  = context_error;
        result_status = context_error ? bad_status : `JK_STATUS_OK;
      end
      `JK_BIN_BYPASS: begin
        result_values = bypass_quotient;
        result_count  = decode_count_reg;
        result_error  = bypass_error;
        result_status = bypass_error ? bad_status : `JK_STATUS_OK;
      end
      `JK_BIN_TERMINATE: begin
        result_values = {3'b000, bin_terminate};
        result_count  = 3'd1;
        result_error  = terminate_error;
        result_status = terminate_error ? `JK_STATUS_TERMINATE : `JK_STATUS_OK;
      end
      default: begin
        result_error  = init_bad || init_syntax;
        result_status = init_bad ? bad_status : init_syntax ? `JK_STATUS_SYNTAX : `JK_STATUS_OK;
      end
    endcase
    if (bits_length_zero) begin
      result_error  = 1'b1;
      result_status = `JK_STATUS_OVERRUN;
    end
  end

  reg [5:0] consume;
  always @(*) begin
    consume = 6'd0;
    if (pending_only) begin
      consume = {3'b000, shift_reg};
    end else if (decode_ok) begin
      case (decode_kind_reg)
        `JK_BIN_CONTEXT: consume = {3'b000, shift_reg};
        `JK_BIN_BYPASS:  consume = bits_present ? {2'b00, bypass_shift} : {3'b000, shift_reg};
        `JK_BIN_INIT:    consume = bits_present ? 6'd9 : 6'd0;
        default:         consume = 6'd0;
      endcase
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

  // The bank misses the write-back of a bin decoding now, so a request on
  // the same context takes the state from state_last instead
  always @(posedge clk) begin
    if (accept) begin
      decode_kind_reg             <= s_bin_kind;
      decode_context_reg          <= s_bin_context;
      decode_count_reg            <= s_bin_count;
      decode_bypass_reg           <= context_fire && (s_bin_context == decode_context_reg);
      decode_admitted_stopped_reg <= stop_reg;
    end
  end

  // ===========================================================================
  // Arithmetic state
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg  <= RANGE_INIT;
      offset_reg <= 9'd0;
      shift_reg  <= 3'd0;
      stop_reg   <= 1'b0;
    end else begin
      if (pending_only) begin
        offset_reg <= offset_full;
        shift_reg  <= 3'd0;
      end else if (decode_ok) begin
        case (decode_kind_reg)
          `JK_BIN_CONTEXT: begin
            range_reg  <= lps ? range_lps : range_mps_normal;
            offset_reg <= lps ? offset_full : offset_mps;
            shift_reg  <= lps ? shift_lps : {2'b00, shift_mps};
          end
          `JK_BIN_BYPASS: begin
            offset_reg <= bypass_remainder;
            shift_reg  <= 3'd0;
          end
          `JK_BIN_INIT: begin
            if (!init_bad && !init_syntax) begin
              range_reg  <= RANGE_INIT;
              offset_reg <= offset_init;
              shift_reg  <= 3'd0;
            end
          end
          default: begin
          end
        endcase
      end
      if (decode_fire) begin
        stop_reg <= result_error;
      end
    end
  end

  // ===========================================================================
  // Context update and write-back
  // ===========================================================================
  always @(posedge clk) begin
    if (context_fire) begin
      state_up_reg      <= state_up;
      state_down_reg    <= state_down;
      bin_reg           <= bin_context;
      write_address_reg <= decode_context_reg;
    end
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
  assign bank_write_data    = {{64 - STATE_W{1'b0}}, state_last};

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

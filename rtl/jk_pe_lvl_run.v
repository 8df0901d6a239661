// =============================================================================
// jk_pe_lvl_run.v
// Bypass run of a coefficient group: signs and remaining levels
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl_run (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        slice_start,
    input  wire        stop,
    // Group handed over after its greater1 flags
    input  wire        handoff_valid,
    output wire        handoff_ready,
    input  wire [ 4:0] handoff_count,
    input  wire [ 7:0] handoff_flags,
    input  wire        handoff_has_first,
    input  wire [ 2:0] handoff_first,
    input  wire        handoff_bank,
    input  wire        handoff_greater2_known,
    input  wire        handoff_greater2_value,
    // Greater2 flag of the group handed over, if it came later
    input  wire        greater2_valid,
    input  wire        greater2_value,
    // Bypass bins of the run, oldest in the highest counted bit
    input  wire        result_valid,
    input  wire [ 3:0] result_values,
    input  wire [ 2:0] result_count,
    // Requests
    output wire        request_valid,
    output wire [ 2:0] request_count,
    input  wire        request_commit,
    input  wire [ 2:0] request_grant,
    output wire        requests_done,
    // Status
    output wire        drained,
    output wire        stage_busy,
    output wire        escape_syntax,
    output wire        level_syntax,
    // Coefficient buffer writes
    output wire        fixed_write_valid,
    output wire        fixed_write_bank,
    output wire [15:0] fixed_write_mask,
    output wire [15:0] fixed_write_two,
    output wire        level_write_valid,
    output wire        level_write_bank,
    output wire [ 3:0] level_write_index,
    output wire [14:0] level_write_value,
    output wire        sign_write_valid,
    output wire        sign_write_bank,
    output wire [ 3:0] sign_write_first,
    output wire [ 2:0] sign_write_count,
    output wire [ 3:0] sign_write_values,
    output wire        sign_write_last
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [2:0] PHASE_DONE = 3'd0;
  localparam [2:0] PHASE_SIGN = 3'd1;
  localparam [2:0] PHASE_PREFIX = 3'd2;
  localparam [2:0] PHASE_SUFFIX = 3'd3;
  localparam [2:0] PHASE_ESCAPE = 3'd4;
  localparam [2:0] PHASE_ESCAPE_SUFFIX = 3'd5;

  localparam POSITION_W = 10;
  localparam HIGH_W = POSITION_W - 4;
  localparam WINDOW_W = 16;
  localparam CARRY_W = 5;
  localparam LEVEL_W = 22;
  localparam SUFFIX_W = 20;

  // Requested bins not yet parsed, in flight or carried
  localparam AHEAD_W = 5;
  localparam [AHEAD_W-1:0] ROOM = 5'd12;

  localparam [2:0] RICE_MAX = 3'd4;
  localparam [4:0] ESCAPE_ONES_LIMIT = 5'd16;
  localparam [4:0] OVERFLOW_SUFFIX_MIN = 5'd14;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function [2:0] leading_ones;
    input [3:0] value;
    begin
      if (!value[3]) leading_ones = 3'd0;
      else if (!value[2]) leading_ones = 3'd1;
      else if (!value[1]) leading_ones = 3'd2;
      else if (!value[0]) leading_ones = 3'd3;
      else leading_ones = 3'd4;
    end
  endfunction

  function [2:0] smaller;
    input [2:0] a;
    input [2:0] b;
    begin
      smaller = (a < b) ? a : b;
    end
  endfunction

  `include "jk_population.vh"

  function [3:0] lowest_set;
    input [15:0] value;
    integer i;
    begin
      lowest_set = 4'd0;
      for (i = 15; i >= 0; i = i - 1) if (value[i]) lowest_set = i[3:0];
    end
  endfunction

  function [1:0] base_of;
    input [3:0] index;
    input has_first;
    input [2:0] first;
    begin
      if (index[3]) base_of = 2'd1;
      else if (has_first && (index[2:0] == first)) base_of = 2'd3;
      else base_of = 2'd2;
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [2:0] phase_reg;
  reg bank_reg;
  reg [4:0] count_reg;
  reg [4:0] sign_index_reg;
  reg has_first_reg;
  reg [2:0] first_reg;
  reg classified_reg;
  reg [15:0] coded_left_reg;
  reg [4:0] pending_reg;

  // Coefficient being parsed
  reg [3:0] current_reg;
  reg [1:0] base_reg;
  reg [1:0] unary_reg;
  reg [3:0] ones_reg;
  reg [2:0] rice_reg;
  reg [4:0] suffix_left_reg;
  reg [LEVEL_W-1:0] level_base_reg;
  reg [SUFFIX_W-1:0] suffix_sum_reg;
  reg raise_always_reg;
  reg raise_compare_reg;
  reg [4:0] raise_bound_reg;

  // Levels fixed by the flags, written a cycle after the hand-off
  reg fixed_pending_reg;
  reg [15:0] fixed_mask_reg;
  reg [15:0] fixed_two_reg;

  // Carried bins, oldest at the top
  reg [WINDOW_W-1:0] carry_reg;
  reg [CARRY_W-1:0] carry_count_reg;

  // Positions in the run: parsed, requested, and the requests allowed
  reg [POSITION_W-1:0] parsed_reg;
  reg [POSITION_W-1:0] issued_reg;
  reg [AHEAD_W-1:0] ahead_reg;
  reg [POSITION_W-1:0] lower_reg;
  reg exact_reg;
  reg [POSITION_W-1:0] escape_end_reg;

  // Escape suffix long enough to take the level past 32767
  reg boundary_reg;

  // Level stage
  reg stage_valid_reg;
  reg stage_bank_reg;
  reg [3:0] stage_index_reg;
  reg [LEVEL_W-1:0] stage_base_reg;
  reg [SUFFIX_W-1:0] stage_suffix_reg;
  reg level_valid_reg;
  reg level_bank_reg;
  reg [3:0] level_index_reg;
  reg [14:0] level_value_reg;
  reg level_overflow_reg;

  // ===========================================================================
  // Carried bins
  // ===========================================================================
  // The parse reads only the carry register, and arriving bins join it.
  // The decoder's result and its qualification then reach no more than the
  // carry's inputs, since their fanout into the parse would not fit the
  // cycle.
  wire [3:0] arriving_mask = (4'd1 << result_count) - 4'd1;
  wire [3:0] arriving_aligned = (result_values & arriving_mask) << (3'd4 - result_count);

  wire carry_full = carry_count_reg[CARRY_W-1:2] != {CARRY_W - 2{1'b0}};
  wire [2:0] available_step = carry_full ? 3'd4 : carry_count_reg[2:0];
  wire [3:0] top = carry_reg[WINDOW_W-1-:4];
  wire [2:0] top_ones = leading_ones(top);

  // ===========================================================================
  // Group hand-off and classification
  // ===========================================================================
  // Coded positions without the first greater1 position, whose greater2 flag
  // may still be in flight
  reg [15:0] handoff_coded;
  reg [15:0] handoff_fixed;
  reg [15:0] handoff_two;
  integer j;
  always @(*) begin
    for (j = 0; j < 16; j = j + 1) begin
      if (j < 8) begin
        handoff_coded[j] = ({1'b0, j[3:0]} < handoff_count) && handoff_flags[j] &&
            !(handoff_has_first && (j[2:0] == handoff_first));
        handoff_two[j] = handoff_has_first && (j[2:0] == handoff_first);
        handoff_fixed[j] = ({1'b0, j[3:0]} < handoff_count) && !handoff_coded[j] &&
            !(handoff_two[j] && (!handoff_greater2_known || handoff_greater2_value));
      end else begin
        handoff_coded[j] = ({1'b0, j[3:0]} < handoff_count);
        handoff_two[j]   = 1'b0;
        handoff_fixed[j] = 1'b0;
      end
    end
  end

  wire handoff_first_coded = handoff_has_first && handoff_greater2_known && handoff_greater2_value;
  wire [15:0] handoff_first_bit = {8'd0, 8'd1 << handoff_first};
  wire [15:0] handoff_coded_all = handoff_coded | (handoff_first_coded ? handoff_first_bit : 16'd0);
  // A run also takes the next group in the cycle it parses its last bins,
  // where the carry holds exactly the signs or the last suffix left. That
  // parse writes through the registers it reads, which the hand-off only
  // reloads at the end of the cycle.
  wire signs_finishing = (phase_reg == PHASE_SIGN) && classified_reg &&
      (pending_reg == 5'd0) && (carry_count_reg == count_reg - sign_index_reg) &&
      (carry_count_reg <= 5'd4);
  wire suffix_finishing = ((phase_reg == PHASE_SUFFIX) || (phase_reg == PHASE_ESCAPE_SUFFIX)) &&
      (pending_reg == 5'd1) && (carry_count_reg == suffix_left_reg) && (carry_count_reg <= 5'd4);
  wire run_free = (phase_reg == PHASE_DONE) || signs_finishing || suffix_finishing;
  wire handoff_take = handoff_valid && run_free;

  // The greater2 flag decides whether the first greater1 position is coded
  wire greater2_take = greater2_valid && !classified_reg && (phase_reg != PHASE_DONE);
  wire [15:0] first_bit = {8'd0, 8'd1 << first_reg};

  // ===========================================================================
  // Parse step
  // ===========================================================================
  wire [4:0] signs_left = count_reg - sign_index_reg;
  wire [2:0] sign_take = (signs_left > {2'd0, available_step}) ? available_step : signs_left[2:0];

  // Unary part: at most four bins, a 0 ends it early
  wire [2:0] unary_room = 3'd4 - {1'b0, unary_reg};
  wire [2:0] unary_limit = smaller(available_step, unary_room);
  wire [2:0] unary_ones = smaller(top_ones, unary_limit);
  wire unary_zero = unary_ones < unary_limit;
  wire unary_full = !unary_zero && (unary_ones == unary_room);
  wire [2:0] unary_total = {1'b0, unary_reg} + unary_ones;

  // Escape prefix: a 0 ends it, a sixteenth 1 is an error
  wire [2:0] escape_ones = smaller(top_ones, available_step);
  wire escape_zero = escape_ones < available_step;
  wire [4:0] escape_total = {1'b0, ones_reg} + {2'd0, escape_ones};
  wire escape_error = (phase_reg == PHASE_ESCAPE) && (escape_total >= ESCAPE_ONES_LIMIT);

  // Fixed-length suffixes
  wire [2:0] suffix_take = (suffix_left_reg > {2'd0, available_step}) ? available_step :
      suffix_left_reg[2:0];
  wire [3:0] suffix_bins = top >> (3'd4 - suffix_take);
  wire [SUFFIX_W-1:0] suffix_total = (suffix_sum_reg << suffix_take) |
      {{SUFFIX_W - 4{1'b0}}, suffix_bins};
  wire suffix_end = (suffix_take != 3'd0) && (suffix_take == suffix_left_reg[2:0]) &&
      (suffix_left_reg <= 5'd4);

  // Levels before the suffix
  wire [LEVEL_W-1:0] unary_base = {{LEVEL_W - 2{1'b0}}, base_reg} +
      ({{LEVEL_W - 3{1'b0}}, unary_total} << rice_reg);
  wire [4:0] escape_length = {2'd0, rice_reg} + escape_total + 5'd1;

  // The escape level is formed from the registered prefix, once the suffix
  // ends, which keeps its shifts off the parse
  wire [LEVEL_W-1:0] escape_base = {{LEVEL_W - 2{1'b0}}, base_reg} +
      ({{LEVEL_W - 3{1'b0}}, 3'd4} << rice_reg) +
      ({{LEVEL_W - 16{1'b0}}, (16'd1 << ones_reg) - 16'd1} << (rice_reg + 3'd1));
  wire [2:0] rice_raised = (rice_reg == RICE_MAX) ? RICE_MAX : rice_reg + 3'd1;

  // Rice update. With k above 0 the level base + u x 2^k + suffix passes
  // 3 x 2^k always for u = 3, never for u below 2, and for u = 2 where the
  // suffix passes 2^k - base, a bound prepared when the unary part ends. An
  // escape always raises k.
  wire unary_raise = {1'b0, base_reg} + unary_total > 3'd3;
  wire [4:0] raise_bound = (5'd1 << rice_reg) - {3'd0, base_reg};
  wire rice_raise = (phase_reg == PHASE_ESCAPE_SUFFIX) || raise_always_reg ||
      (raise_compare_reg && ({1'b0, suffix_total[3:0]} > raise_bound_reg));

  wire [3:0] next_coded = lowest_set(coded_left_reg);

  wire [POSITION_W-1:0] escape_start_end = parsed_reg + 10'd16;

  reg [2:0] phase_next;
  reg [4:0] sign_index_next;
  reg classified_next;
  reg [15:0] coded_left_next;
  reg [4:0] pending_next;
  reg [3:0] current_next;
  reg [1:0] base_next;
  reg [1:0] unary_next;
  reg [3:0] ones_next;
  reg [2:0] rice_next;
  reg [4:0] suffix_left_next;
  reg [LEVEL_W-1:0] level_base_next;
  reg [SUFFIX_W-1:0] suffix_sum_next;
  reg [POSITION_W-1:0] escape_end_next;
  reg boundary_next;
  reg [2:0] consumed;
  reg coefficient_done;
  reg [LEVEL_W-1:0] done_base;
  reg [SUFFIX_W-1:0] done_suffix;
  reg sign_write;
  reg fixed_first;
  reg raise_always_next;
  reg raise_compare_next;

  always @(*) begin
    phase_next         = phase_reg;
    sign_index_next    = sign_index_reg;
    classified_next    = classified_reg;
    coded_left_next    = coded_left_reg;
    pending_next       = pending_reg;
    current_next       = current_reg;
    base_next          = base_reg;
    unary_next         = unary_reg;
    ones_next          = ones_reg;
    rice_next          = rice_reg;
    suffix_left_next   = suffix_left_reg;
    level_base_next    = level_base_reg;
    suffix_sum_next    = suffix_sum_reg;
    escape_end_next    = escape_end_reg;
    boundary_next      = boundary_reg;
    consumed           = 3'd0;
    coefficient_done   = 1'b0;
    done_base          = level_base_reg;
    done_suffix        = {SUFFIX_W{1'b0}};
    sign_write         = 1'b0;
    fixed_first        = 1'b0;
    raise_always_next  = raise_always_reg;
    raise_compare_next = raise_compare_reg;

    // Classification
    if (greater2_take) begin
      classified_next = 1'b1;
      if (greater2_value) begin
        coded_left_next = coded_left_reg | first_bit;
        pending_next    = pending_reg + 5'd1;
      end else begin
        fixed_first = 1'b1;
      end
    end

    case (phase_reg)
      PHASE_SIGN: begin
        consumed        = sign_take;
        sign_write      = sign_take != 3'd0;
        sign_index_next = sign_index_reg + {2'd0, sign_take};
        if ((sign_take != 3'd0) && (signs_left == {2'd0, sign_take})) begin
          if (pending_next == 5'd0) begin
            phase_next = PHASE_DONE;
          end else begin
            phase_next      = PHASE_PREFIX;
            current_next    = next_coded;
            coded_left_next = coded_left_next & ~(16'd1 << next_coded);
            base_next       = base_of(next_coded, has_first_reg, first_reg);
            unary_next      = 2'd0;
          end
        end
      end
      PHASE_PREFIX: begin
        if (unary_zero) begin
          consumed = unary_ones + 3'd1;
          if (rice_reg == 3'd0) begin
            coefficient_done = 1'b1;
            done_base        = unary_base;
            if (unary_raise) begin
              rice_next = 3'd1;
            end
          end else begin
            phase_next         = PHASE_SUFFIX;
            raise_compare_next = (unary_total == 3'd2) && !raise_bound[4];
            raise_always_next  = (unary_total == 3'd3) || ((unary_total == 3'd2) && raise_bound[4]);
            level_base_next    = unary_base;
            suffix_left_next   = {2'd0, rice_reg};
            suffix_sum_next    = {SUFFIX_W{1'b0}};
          end
        end else if (unary_full) begin
          consumed        = unary_ones;
          phase_next      = PHASE_ESCAPE;
          ones_next       = 4'd0;
          escape_end_next = escape_start_end + {7'd0, unary_ones};
        end else begin
          consumed   = unary_ones;
          unary_next = unary_total[1:0];
        end
      end
      PHASE_ESCAPE: begin
        if (!escape_error) begin
          if (escape_zero) begin
            consumed         = escape_ones + 3'd1;
            phase_next       = PHASE_ESCAPE_SUFFIX;
            ones_next        = escape_total[3:0];
            suffix_left_next = escape_length;
            suffix_sum_next  = {SUFFIX_W{1'b0}};
            boundary_next    = escape_length >= OVERFLOW_SUFFIX_MIN;
          end else begin
            consumed  = escape_ones;
            ones_next = escape_total[3:0];
          end
        end
      end
      PHASE_SUFFIX, PHASE_ESCAPE_SUFFIX: begin
        consumed         = suffix_take;
        suffix_left_next = suffix_left_reg - {2'd0, suffix_take};
        suffix_sum_next  = suffix_total;
        if (suffix_end) begin
          coefficient_done = 1'b1;
          done_suffix      = suffix_total;
          boundary_next    = 1'b0;
          rice_next        = rice_raise ? rice_raised : rice_reg;
          if (phase_reg == PHASE_ESCAPE_SUFFIX) begin
            done_base = escape_base;
          end
        end
      end
      default: begin
      end
    endcase

    // Next coefficient
    if (coefficient_done) begin
      pending_next = pending_next - 5'd1;
      if (pending_next == 5'd0) begin
        phase_next = PHASE_DONE;
      end else begin
        phase_next      = PHASE_PREFIX;
        current_next    = next_coded;
        coded_left_next = coded_left_next & ~(16'd1 << next_coded);
        base_next       = base_of(next_coded, has_first_reg, first_reg);
        unary_next      = 2'd0;
      end
    end
  end

  // Bins carried on, arriving ones joined behind the carried ones before
  // the parsed bins are shifted out
  wire [WINDOW_W-1:0] carry_joined = carry_reg |
      ({arriving_aligned, {WINDOW_W - 4{1'b0}}} >> carry_count_reg);
  wire [CARRY_W-1:0] carry_count_joined = carry_count_reg + {2'd0, result_count};
  wire [WINDOW_W-1:0] carry_next = (result_valid ? carry_joined : carry_reg) << consumed;
  wire [CARRY_W-1:0] carry_count_next = (result_valid ? carry_count_joined : carry_count_reg) -
      {2'd0, consumed};

  // Parsed bins add at most four, so only the low four bits take the late
  // add; the upper bits select a carry-in prepared from registers
  wire [HIGH_W-1:0] parsed_high_carry = parsed_reg[POSITION_W-1:4] + {{HIGH_W - 1{1'b0}}, 1'b1};
  wire [4:0] parsed_low = {1'b0, parsed_reg[3:0]} + {2'd0, consumed};
  wire [POSITION_W-1:0] parsed_next = {
    parsed_low[4] ? parsed_high_carry : parsed_reg[POSITION_W-1:4], parsed_low[3:0]
  };

  // ===========================================================================
  // Requests allowed
  // ===========================================================================
  // Every later coefficient takes at least 1 + k bins, k never falls within
  // a group, and the current element at least the bins it still needs. The
  // bound is registered, so a request follows the result it depends on by
  // one cycle. A raise of k from the level just parsed enters the bound a
  // cycle later, except after an escape, which always raises it.
  //
  // Each phase's bound is a sum of registers plus a few parsed bins, so the
  // parse adds at most eight. In a unary part that is the 1s parsed, since
  // a 0 only moves one of the coefficient's minimum bins from ahead to
  // behind. In an escape prefix it is twice the 1s parsed, because each
  // lengthens the suffix by one.
  wire [2:0] step_now = rice_reg + 3'd1;
  wire [2:0] step_raised = rice_raised + 3'd1;
  wire [4:0] pending_after = pending_reg - 5'd1;
  wire [7:0] rest_all = pending_reg * step_now;
  wire [7:0] rest_after = pending_after * step_now;
  wire [7:0] rest_raised = pending_after * step_raised;

  wire [POSITION_W-1:0] parsed_plus_left = parsed_reg + {5'd0, suffix_left_reg};
  wire [POSITION_W-1:0] parsed_plus_escape = parsed_reg + {6'd0, ones_reg} + {7'd0, rice_reg} +
      10'd2;

  reg [POSITION_W-1:0] bound_base;
  always @(*) begin
    case (phase_reg)
      PHASE_SIGN: bound_base = parsed_reg + {5'd0, signs_left} + {5'd0, pending_reg};
      PHASE_PREFIX: bound_base = parsed_reg + {2'd0, rest_all};
      PHASE_ESCAPE: bound_base = parsed_plus_escape + {2'd0, rest_after};
      PHASE_SUFFIX: bound_base = parsed_plus_left + {2'd0, rest_after};
      PHASE_ESCAPE_SUFFIX:
      bound_base = boundary_reg ? parsed_plus_left : parsed_plus_left + {2'd0, rest_raised};
      default: bound_base = parsed_reg;
    endcase
  end

  wire [HIGH_W-1:0] bound_high_carry = bound_base[POSITION_W-1:4] + {{HIGH_W - 1{1'b0}}, 1'b1};

  reg [3:0] bound_add;
  always @(*) begin
    case (phase_reg)
      PHASE_SIGN: bound_add = {3'd0, greater2_take && greater2_value};
      PHASE_PREFIX: bound_add = {1'b0, unary_ones};
      PHASE_ESCAPE: bound_add = {escape_ones, 1'b0};
      default: bound_add = 4'd0;
    endcase
  end

  // Only the low four bits take the late add; the upper bits select a
  // carry-in prepared from registers
  wire [4:0] bound_low = {1'b0, bound_base[3:0]} + {1'b0, bound_add};
  wire [POSITION_W-1:0] bound_sum = {
    bound_low[4] ? bound_high_carry : bound_base[POSITION_W-1:4], bound_low[3:0]
  };

  // An escape prefix may reach its sixteenth 1, so no request reaches past
  // that bin until the prefix ends; the error then stays with the request
  // that holds the bin, ahead of any fault of a later one. While the prefix
  // lasts the bound passes that bin where k + 2 x ones + the later
  // coefficients' bins exceed 14.
  wire [8:0] escape_room = 9'd14 - {6'd0, rice_reg} - {1'b0, rest_after};
  wire escape_room_negative = escape_room[8] || (escape_room[7:6] != 2'd0);
  wire escape_clip = (phase_reg == PHASE_ESCAPE) && !escape_zero &&
      (escape_room_negative || ({escape_total, 1'b0} > escape_room[5:0]));

  // A suffix long enough to take the level past 32767 ends a request, for
  // the same reason, so the later coefficients stay out of the bound until
  // it is parsed
  wire escape_long = (phase_reg == PHASE_ESCAPE) && escape_zero &&
      (escape_length >= OVERFLOW_SUFFIX_MIN);
  wire [HIGH_W-1:0] escape_high_carry = parsed_plus_escape[POSITION_W-1:4] +
      {{HIGH_W - 1{1'b0}}, 1'b1};
  wire [4:0] escape_low = {1'b0, parsed_plus_escape[3:0]} + {escape_ones, 1'b0};
  wire [POSITION_W-1:0] escape_suffix_end = {
    escape_low[4] ? escape_high_carry : parsed_plus_escape[POSITION_W-1:4], escape_low[3:0]
  };

  wire [POSITION_W-1:0] lower_next = escape_clip ? escape_end_reg :
      escape_long ? escape_suffix_end : bound_sum;

  // The bound is exact once the last coded coefficient has reached its
  // suffix, taken here from the phase before the parse
  reg exact_next;
  always @(*) begin
    case (phase_reg)
      PHASE_SIGN: exact_next = classified_next && (pending_next == 5'd0);
      PHASE_PREFIX: exact_next = unary_zero && (pending_reg == 5'd1);
      PHASE_ESCAPE: exact_next = escape_zero && !escape_error && (pending_reg == 5'd1);
      PHASE_SUFFIX, PHASE_ESCAPE_SUFFIX: exact_next = pending_reg == 5'd1;
      default: exact_next = 1'b1;
    endcase
  end

  wire [POSITION_W-1:0] issued_next = issued_reg +
      (request_commit ? {7'd0, request_grant} : {POSITION_W{1'b0}});
  wire [AHEAD_W-1:0] ahead_next = ahead_reg - {2'd0, consumed} +
      (request_commit ? {2'd0, request_grant} : {AHEAD_W{1'b0}});

  // ===========================================================================
  // Request
  // ===========================================================================
  wire [POSITION_W:0] credit_gap = {1'b0, lower_reg} - {1'b0, issued_reg};
  wire [2:0] credit = credit_gap[POSITION_W] ? 3'd0 :
      (credit_gap[POSITION_W-1:2] != {POSITION_W - 2{1'b0}}) ? 3'd4 : {1'b0, credit_gap[1:0]};

  wire [AHEAD_W-1:0] room_wide = ROOM - ahead_reg;
  wire [2:0] room = (room_wide > 5'd4) ? 3'd4 : room_wide[2:0];
  wire [2:0] grant = smaller(credit, room);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      phase_reg       <= PHASE_DONE;
      carry_count_reg <= {CARRY_W{1'b0}};
      parsed_reg      <= {POSITION_W{1'b0}};
      issued_reg      <= {POSITION_W{1'b0}};
      ahead_reg       <= {AHEAD_W{1'b0}};
      lower_reg       <= {POSITION_W{1'b0}};
      exact_reg       <= 1'b1;
      boundary_reg    <= 1'b0;
      classified_reg  <= 1'b1;
      pending_reg     <= 5'd0;
    end else if (handoff_take) begin
      phase_reg <= PHASE_SIGN;
      carry_count_reg <= {CARRY_W{1'b0}};
      parsed_reg <= {POSITION_W{1'b0}};
      issued_reg <= {POSITION_W{1'b0}};
      ahead_reg <= {AHEAD_W{1'b0}};
      lower_reg <= {5'd0, handoff_count} + {5'd0, population(handoff_coded_all)};
      exact_reg <= (!handoff_has_first || handoff_greater2_known) && (handoff_coded_all == 16'd0);
      boundary_reg <= 1'b0;
      classified_reg <= !handoff_has_first || handoff_greater2_known;
      pending_reg <= population(handoff_coded_all);
    end else begin
      phase_reg       <= phase_next;
      carry_count_reg <= carry_count_next;
      parsed_reg      <= parsed_next;
      issued_reg      <= issued_next;
      ahead_reg       <= ahead_next;
      lower_reg       <= lower_next;
      exact_reg       <= exact_next;
      boundary_reg    <= boundary_next;
      classified_reg  <= classified_next;
      pending_reg     <= pending_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg        <= 1'b0;
      count_reg       <= 5'd0;
      sign_index_reg  <= 5'd0;
      has_first_reg   <= 1'b0;
      first_reg       <= 3'd0;
      coded_left_reg  <= 16'd0;
      current_reg     <= 4'd0;
      base_reg        <= 2'd0;
      unary_reg       <= 2'd0;
      ones_reg        <= 4'd0;
      rice_reg        <= 3'd0;
      suffix_left_reg <= 5'd0;
      escape_end_reg  <= {POSITION_W{1'b0}};
    end else if (handoff_take) begin
      bank_reg        <= handoff_bank;
      count_reg       <= handoff_count;
      sign_index_reg  <= 5'd0;
      has_first_reg   <= handoff_has_first;
      first_reg       <= handoff_first;
      coded_left_reg  <= handoff_coded_all;
      rice_reg        <= 3'd0;
      suffix_left_reg <= 5'd0;
    end else begin
      sign_index_reg  <= sign_index_next;
      coded_left_reg  <= coded_left_next;
      current_reg     <= current_next;
      base_reg        <= base_next;
      unary_reg       <= unary_next;
      ones_reg        <= ones_next;
      rice_reg        <= rice_next;
      suffix_left_reg <= suffix_left_next;
      escape_end_reg  <= escape_end_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start || handoff_take) begin
      carry_reg <= {WINDOW_W{1'b0}};
    end else begin
      carry_reg <= carry_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      raise_always_reg  <= 1'b0;
      raise_compare_reg <= 1'b0;
      raise_bound_reg   <= 5'd0;
    end else begin
      raise_always_reg  <= raise_always_next;
      raise_compare_reg <= raise_compare_next;
      raise_bound_reg   <= raise_bound;
    end
  end

  always @(posedge clk) begin
    level_base_reg   <= level_base_next;
    suffix_sum_reg   <= suffix_sum_next;
    stage_bank_reg   <= bank_reg;
    stage_index_reg  <= current_reg;
    stage_base_reg   <= done_base;
    stage_suffix_reg <= done_suffix;
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      stage_valid_reg   <= 1'b0;
      fixed_pending_reg <= 1'b0;
    end else begin
      stage_valid_reg   <= coefficient_done && !stop;
      fixed_pending_reg <= handoff_take && (|handoff_fixed);
    end
  end

  always @(posedge clk) begin
    if (handoff_take) begin
      fixed_mask_reg <= handoff_fixed;
      fixed_two_reg  <= handoff_two;
    end
  end

  // ===========================================================================
  // Level stages
  // ===========================================================================
  // The sum and its range check take a stage of their own, apart from the
  // write into the coefficient buffer
  wire [LEVEL_W-1:0] stage_level = stage_base_reg + {{LEVEL_W - SUFFIX_W{1'b0}}, stage_suffix_reg};

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      level_valid_reg <= 1'b0;
    end else begin
      level_valid_reg <= stage_valid_reg && !stop;
    end
  end

  always @(posedge clk) begin
    level_bank_reg     <= stage_bank_reg;
    level_index_reg    <= stage_index_reg;
    level_value_reg    <= stage_level[14:0];
    level_overflow_reg <= stage_level[LEVEL_W-1:15] != {LEVEL_W - 15{1'b0}};
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign handoff_ready = run_free;

  assign request_valid = (phase_reg != PHASE_DONE) && (grant != 3'd0);
  assign request_count = grant;
  assign requests_done = exact_reg && (issued_reg == lower_reg);

  assign drained = (carry_count_reg == {CARRY_W{1'b0}}) && !stage_valid_reg && !level_valid_reg;
  assign stage_busy = stage_valid_reg || level_valid_reg;
  assign escape_syntax = escape_error && !stop;
  assign level_syntax = level_valid_reg && level_overflow_reg && !stop;

  assign fixed_write_valid = (fixed_pending_reg || fixed_first) && !stop;
  assign fixed_write_bank = bank_reg;
  assign fixed_write_mask = (fixed_pending_reg ? fixed_mask_reg : 16'd0) |
      (fixed_first ? first_bit : 16'd0);
  assign fixed_write_two = fixed_two_reg;

  assign level_write_valid = level_valid_reg && !level_overflow_reg && !stop;
  assign level_write_bank = level_bank_reg;
  assign level_write_index = level_index_reg;
  assign level_write_value = level_value_reg;

  assign sign_write_valid = sign_write && !stop;
  assign sign_write_bank = bank_reg;
  assign sign_write_first = sign_index_reg[3:0];
  assign sign_write_count = sign_take;
  assign sign_write_values = top >> (3'd4 - sign_take);
  assign sign_write_last = signs_left == {2'd0, sign_take};

endmodule

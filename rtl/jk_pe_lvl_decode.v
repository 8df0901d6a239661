// =============================================================================
// jk_pe_lvl_decode.v
// Level, sign and remaining bins of coefficient groups
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl_decode (
    input  wire        clk,
    input  wire        rst_n,
    // Slice control
    input  wire        slice_start,
    input  wire        halt,
    input  wire [19:0] bin_cap,
    input  wire        ctu_advance,
    // Group dispatch
    input  wire        group_valid,
    output wire        group_ready,
    input  wire [15:0] group_map,
    input  wire [ 1:0] group_set,
    input  wire        group_bank,
    // Initialization and terminate bins
    input  wire        special_valid,
    output wire        special_ready,
    input  wire        special_terminate,
    output wire        special_done,
    // Status
    output wire        idle,
    output wire        quiescent,
    output wire        error_valid,
    output wire [ 3:0] error_status,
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
    output wire        sign_write_last,
    // Arithmetic decoder
    output wire        s_bin_valid,
    input  wire        s_bin_ready,
    output wire [ 1:0] s_bin_kind,
    output wire [ 6:0] s_bin_context,
    output wire [ 2:0] s_bin_count,
    input  wire        m_bin_valid,
    input  wire [ 3:0] m_bin_values,
    input  wire [ 2:0] m_bin_count,
    input  wire        m_bin_error,
    input  wire [ 3:0] m_bin_status
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_GREATER1 = 4'd1;
  localparam [3:0] STATE_GREATER1_WAIT = 4'd2;
  localparam [3:0] STATE_SIGN = 4'd3;
  localparam [3:0] STATE_CLASSIFY = 4'd4;
  localparam [3:0] STATE_PREFIX = 4'd5;
  localparam [3:0] STATE_PREFIX_WAIT = 4'd6;
  localparam [3:0] STATE_ESCAPE_WAIT = 4'd7;
  localparam [3:0] STATE_ESCAPE_SUFFIX = 4'd8;
  localparam [3:0] STATE_CAP = 4'd9;
  localparam [3:0] STATE_HALT = 4'd10;

  // Tag of each request, kept in issue order
  localparam [2:0] TAG_GREATER1 = 3'd0;
  localparam [2:0] TAG_GREATER2 = 3'd1;
  localparam [2:0] TAG_SIGN = 3'd2;
  localparam [2:0] TAG_PREFIX = 3'd3;
  localparam [2:0] TAG_ESCAPE = 3'd4;
  localparam [2:0] TAG_SUFFIX = 3'd5;
  localparam [2:0] TAG_INIT = 3'd6;
  localparam [2:0] TAG_TERMINATE = 3'd7;

  localparam TAG_W = 12;
  localparam TAG_KIND_LSB = 0;
  localparam TAG_INDEX_LSB = 3;
  localparam TAG_BANK = 7;
  localparam TAG_LAST = 8;
  localparam TAG_FIRST = 9;
  localparam TAG_RICE = 10;
  localparam TAG_TRUNCATED = 11;

  localparam [6:0] GREATER2_CONTEXT = 7'd12;
  localparam [2:0] RICE_MAX = 3'd4;
  localparam [3:0] ESCAPE_ONES_MAX = 4'd15;
  localparam LEVEL_W = 22;
  localparam SUFFIX_W = 20;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function [4:0] population;
    input [15:0] value;
    integer i;
    begin
      population = 5'd0;
      for (i = 0; i < 16; i = i + 1) population = population + {4'd0, value[i]};
    end
  endfunction

  function [2:0] lowest_of_eight;
    input [7:0] value;
    integer i;
    begin
      lowest_of_eight = 3'd0;
      for (i = 7; i >= 0; i = i - 1) if (value[i]) lowest_of_eight = i[2:0];
    end
  endfunction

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
  reg [3:0] state_reg;
  reg [3:0] state_next;

  // Group
  reg [4:0] count_reg;
  reg [4:0] count_next;
  reg [1:0] set_reg;
  reg [1:0] set_next;
  reg bank_reg;
  reg bank_next;
  reg [3:0] greater1_issue_reg;
  reg [3:0] greater1_issue_next;
  reg [7:0] greater1_flags_reg;
  reg [7:0] greater1_flags_next;
  reg has_first_reg;
  reg has_first_next;
  reg [2:0] first_reg;
  reg [2:0] first_next;
  reg greater2_known_reg;
  reg greater2_known_next;
  reg greater2_value_reg;
  reg greater2_value_next;
  reg [4:0] sign_next_reg;
  reg [4:0] sign_next_next;

  // Current coefficient
  reg [15:0] coded_left_reg;
  reg [15:0] coded_left_next;
  reg [3:0] current_reg;
  reg [3:0] current_next;
  reg [1:0] base_reg;
  reg [1:0] base_next;
  reg [1:0] unary_reg;
  reg [1:0] unary_next;
  reg [3:0] ones_reg;
  reg [3:0] ones_next;
  reg [2:0] rice_reg;
  reg [2:0] rice_next;
  reg [4:0] suffix_left_reg;
  reg [4:0] suffix_left_next;
  reg [LEVEL_W-1:0] level_base_reg;
  reg [LEVEL_W-1:0] level_base_next;
  reg [SUFFIX_W-1:0] suffix_sum_reg;
  reg [SUFFIX_W-1:0] suffix_sum_next;

  // Level stage
  reg stage_valid_reg;
  reg stage_valid_next;
  reg stage_bank_reg;
  reg stage_bank_next;
  reg [3:0] stage_index_reg;
  reg [3:0] stage_index_next;
  reg [LEVEL_W-1:0] stage_base_reg;
  reg [LEVEL_W-1:0] stage_base_next;
  reg [SUFFIX_W-1:0] stage_suffix_reg;
  reg [SUFFIX_W-1:0] stage_suffix_next;

  reg error_seen_reg;
  reg decoder_error_seen_reg;

  // ===========================================================================
  // Request stage outputs
  // ===========================================================================
  wire commit;
  wire cap_cut;
  wire hold_valid;
  wire [TAG_W-1:0] tag_head;
  wire outstanding_zero;
  wire tags_empty;

  wire [2:0] head_kind = tag_head[TAG_KIND_LSB+:3];
  wire [3:0] head_index = tag_head[TAG_INDEX_LSB+:4];
  wire head_bank = tag_head[TAG_BANK];
  wire head_last = tag_head[TAG_LAST];
  wire head_first = tag_head[TAG_FIRST];
  wire head_rice = tag_head[TAG_RICE];
  wire head_truncated = tag_head[TAG_TRUNCATED];

  // ===========================================================================
  // Results
  // ===========================================================================
  wire stopped = halt || error_seen_reg;
  wire result_live = m_bin_valid && !stopped;
  wire result_ok = result_live && !m_bin_error;
  wire result_bin = m_bin_values[0];
  wire result_data = result_ok && !head_truncated;

  wire [3:0] count_mask = (4'd1 << m_bin_count) - 4'd1;
  wire [3:0] result_bins = m_bin_values & count_mask;
  wire [SUFFIX_W-1:0] suffix_total = ((head_first ? {SUFFIX_W{1'b0}} : suffix_sum_reg) <<
      m_bin_count) | {{SUFFIX_W - 4{1'b0}}, result_bins};

  wire greater1_result = result_ok && (head_kind == TAG_GREATER1);
  wire greater2_result = result_ok && (head_kind == TAG_GREATER2);
  wire sign_result = result_data && (head_kind == TAG_SIGN);
  wire suffix_result = result_data && (head_kind == TAG_SUFFIX);
  wire prefix_result = result_ok && (head_kind == TAG_PREFIX) && (state_reg == STATE_PREFIX_WAIT);
  wire escape_result = result_ok && (head_kind == TAG_ESCAPE) && (state_reg == STATE_ESCAPE_WAIT);
  wire special_result = result_ok && ((head_kind == TAG_INIT) || (head_kind == TAG_TERMINATE));

  // Rice update of a coefficient with a fixed-length suffix
  wire [6:0] rice_level = level_base_reg[6:0] + {3'd0, result_bins};
  wire [6:0] rice_threshold = 7'd3 << rice_reg;
  wire [2:0] rice_raised = (rice_reg == RICE_MAX) ? RICE_MAX : rice_reg + 3'd1;

  // ===========================================================================
  // Level stage
  // ===========================================================================
  wire [LEVEL_W-1:0] stage_level = stage_base_reg + {{LEVEL_W - SUFFIX_W{1'b0}}, stage_suffix_reg};
  wire stage_overflow = stage_level[LEVEL_W-1:15] != {LEVEL_W - 15{1'b0}};

  // ===========================================================================
  // Errors, oldest bin first
  // ===========================================================================
  wire greater1_last_result = greater1_result && (state_reg == STATE_GREATER1_WAIT) &&
      (head_index == greater1_issue_reg - 4'd1);
  wire escape_syntax = escape_result && result_bin && (ones_reg == ESCAPE_ONES_MAX);
  wire level_syntax = stage_valid_reg && stage_overflow && !stopped;
  wire drained = outstanding_zero && !stage_valid_reg && !m_bin_valid;
  wire cap_error = (state_reg == STATE_CAP) && drained && !stopped;

  // A level error is left out of the commit path: a bin committed in its
  // cycle only adds a result that the error stop then ignores
  wire error_issue = (result_live && m_bin_error) || escape_syntax || cap_error;

  reg error_now;
  reg [3:0] error_code;
  always @(*) begin
    error_now  = 1'b1;
    error_code = `JK_STATUS_SYNTAX;
    if (level_syntax) begin
      error_code = `JK_STATUS_SYNTAX;
    end else if (result_live && m_bin_error) begin
      error_code = m_bin_status;
    end else if (escape_syntax) begin
      error_code = `JK_STATUS_SYNTAX;
    end else if (cap_error) begin
      error_code = `JK_STATUS_BINCAP;
    end else begin
      error_now = 1'b0;
    end
  end

  // ===========================================================================
  // Classification of the group after greater1 and greater2
  // ===========================================================================
  wire greater2_now = greater2_known_reg ? greater2_value_reg : result_bin;
  wire classify_ready = !has_first_reg || greater2_known_reg || greater2_result;

  reg [15:0] coded_mask;
  reg [15:0] fixed_mask;
  reg [15:0] fixed_two;
  integer j;
  always @(*) begin
    for (j = 0; j < 16; j = j + 1) begin
      if (j < 8) begin
        coded_mask[j] = (j < count_reg) && greater1_flags_reg[j] &&
            (!has_first_reg || (j[2:0] != first_reg) || greater2_now);
        fixed_mask[j] = (j < count_reg) && !coded_mask[j];
        fixed_two[j] = has_first_reg && (j[2:0] == first_reg);
      end else begin
        coded_mask[j] = (j < count_reg);
        fixed_mask[j] = 1'b0;
        fixed_two[j]  = 1'b0;
      end
    end
  end

  wire [3:0] classify_first = lowest_set(coded_mask);
  wire [15:0] classify_left = coded_mask & ~(16'd1 << classify_first);
  wire [3:0] next_coded = lowest_set(coded_left_reg);
  wire [15:0] next_left = coded_left_reg & ~(16'd1 << next_coded);
  wire more_coded = |coded_left_reg;

  // Flags with the last greater1 bin folded in
  wire [7:0] greater1_final = greater1_flags_reg | ({7'd0, result_bin} << head_index[2:0]);
  wire [3:0] greater1_total = (count_reg > 5'd8) ? 4'd8 : count_reg[3:0];
  wire [4:0] group_count = population(group_map);
  wire [2:0] greater1_first = lowest_of_eight(greater1_final);

  // Escape length k + 1 + ones, and the level before its suffix
  wire [4:0] escape_length = {2'd0, rice_reg} + {1'b0, ones_reg} + 5'd1;
  wire [LEVEL_W-1:0] escape_base = {{LEVEL_W - 2{1'b0}}, base_reg} +
      ({{LEVEL_W - 3{1'b0}}, 3'd4} << rice_reg) +
      ({{LEVEL_W - 16{1'b0}}, (16'd1 << ones_reg) - 16'd1} << (rice_reg + 3'd1));
  wire [LEVEL_W-1:0] unary_base = {{LEVEL_W - 2{1'b0}}, base_reg} +
      ({{LEVEL_W - 2{1'b0}}, unary_reg} << rice_reg);

  // ===========================================================================
  // Candidate request
  // ===========================================================================
  reg candidate_valid;
  reg [1:0] candidate_kind;
  reg [6:0] candidate_context;
  reg [2:0] candidate_count;
  reg candidate_uncapped;
  reg [2:0] candidate_tag;
  reg [3:0] candidate_index;
  reg candidate_last;
  reg candidate_first;
  reg candidate_rice;

  wire [4:0] signs_left = count_reg - sign_next_reg;
  wire [2:0] sign_chunk = (signs_left > 5'd4) ? 3'd4 : signs_left[2:0];
  wire [2:0] escape_chunk = (escape_length > 5'd4) ? 3'd4 : escape_length[2:0];
  wire [2:0] suffix_chunk = (suffix_left_reg > 5'd4) ? 3'd4 : suffix_left_reg[2:0];

  always @(*) begin
    candidate_valid    = 1'b0;
    candidate_kind     = `JK_BIN_BYPASS;
    candidate_context  = 7'd0;
    candidate_count    = 3'd1;
    candidate_uncapped = 1'b0;
    candidate_tag      = TAG_PREFIX;
    candidate_index    = current_reg;
    candidate_last     = 1'b0;
    candidate_first    = 1'b0;
    candidate_rice     = 1'b0;
    case (state_reg)
      STATE_IDLE: begin
        if (special_valid) begin
          candidate_valid    = 1'b1;
          candidate_kind     = special_terminate ? `JK_BIN_TERMINATE : `JK_BIN_INIT;
          candidate_uncapped = !special_terminate;
          candidate_tag      = special_terminate ? TAG_TERMINATE : TAG_INIT;
        end else if (group_valid) begin
          candidate_valid   = 1'b1;
          candidate_kind    = `JK_BIN_CONTEXT;
          candidate_context = {3'd0, group_set, 2'd0};
          candidate_tag     = TAG_GREATER1;
          candidate_index   = 4'd0;
        end
      end
      STATE_GREATER1: begin
        candidate_valid = 1'b1;
        candidate_kind = `JK_BIN_CONTEXT;
        candidate_context = {
          3'd0, set_reg, (greater1_issue_reg > 4'd3) ? 2'd3 : greater1_issue_reg[1:0]
        };
        candidate_tag = TAG_GREATER1;
        candidate_index = greater1_issue_reg;
      end
      STATE_GREATER1_WAIT: begin
        if (greater1_last_result) begin
          candidate_valid = 1'b1;
          if (|greater1_final) begin
            candidate_kind    = `JK_BIN_CONTEXT;
            candidate_context = GREATER2_CONTEXT + {5'd0, set_reg};
            candidate_tag     = TAG_GREATER2;
          end else begin
            candidate_count = sign_chunk;
            candidate_tag   = TAG_SIGN;
            candidate_index = 4'd0;
            candidate_last  = (count_reg <= 5'd4);
          end
        end
      end
      STATE_SIGN: begin
        candidate_valid = 1'b1;
        candidate_count = sign_chunk;
        candidate_tag   = TAG_SIGN;
        candidate_index = sign_next_reg[3:0];
        candidate_last  = (signs_left <= 5'd4);
      end
      STATE_CLASSIFY: begin
        if (classify_ready && (|coded_mask)) begin
          candidate_valid = 1'b1;
          candidate_index = classify_first;
        end
      end
      STATE_PREFIX: begin
        candidate_valid = 1'b1;
      end
      STATE_PREFIX_WAIT: begin
        if (prefix_result) begin
          if (result_bin) begin
            candidate_valid = 1'b1;
            candidate_tag   = (unary_reg == 2'd3) ? TAG_ESCAPE : TAG_PREFIX;
          end else if (rice_reg != 3'd0) begin
            candidate_valid = 1'b1;
            candidate_count = rice_reg;
            candidate_tag   = TAG_SUFFIX;
            candidate_last  = 1'b1;
            candidate_first = 1'b1;
            candidate_rice  = 1'b1;
          end else if (more_coded) begin
            candidate_valid = 1'b1;
            candidate_index = next_coded;
          end
        end
      end
      STATE_ESCAPE_WAIT: begin
        if (escape_result && !escape_syntax) begin
          candidate_valid = 1'b1;
          if (result_bin) begin
            candidate_tag = TAG_ESCAPE;
          end else begin
            candidate_count = escape_chunk;
            candidate_tag   = TAG_SUFFIX;
            candidate_last  = (escape_length <= 5'd4);
            candidate_first = 1'b1;
          end
        end
      end
      STATE_ESCAPE_SUFFIX: begin
        candidate_valid = 1'b1;
        candidate_count = suffix_chunk;
        candidate_tag   = TAG_SUFFIX;
        candidate_last  = (suffix_left_reg <= 5'd4);
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Request stage
  // ===========================================================================
  // A group is loaded in the same cycle as its first greater1 request
  wire tag_bank = (state_reg == STATE_IDLE) ? group_bank : bank_reg;
  wire [TAG_W-2:0] candidate_fields = {
    candidate_rice, candidate_first, candidate_last, tag_bank, candidate_index, candidate_tag
  };

  jk_pe_lvl_request #(
      .TAG_W(TAG_W)
  ) u_request (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_start       (slice_start),
      .ctu_advance       (ctu_advance),
      .bin_cap           (bin_cap),
      .candidate_valid   (candidate_valid),
      .candidate_kind    (candidate_kind),
      .candidate_context (candidate_context),
      .candidate_count   (candidate_count),
      .candidate_uncapped(candidate_uncapped),
      .candidate_tag     (candidate_fields),
      .candidate_block   (stopped || error_issue),
      .commit            (commit),
      .cap_cut           (cap_cut),
      .hold_valid        (hold_valid),
      .tag_head          (tag_head),
      .results_dropped   (decoder_error_seen_reg),
      .outstanding_zero  (outstanding_zero),
      .tags_empty        (tags_empty),
      .s_bin_valid       (s_bin_valid),
      .s_bin_ready       (s_bin_ready),
      .s_bin_kind        (s_bin_kind),
      .s_bin_context     (s_bin_context),
      .s_bin_count       (s_bin_count),
      .m_bin_valid       (m_bin_valid)
  );

  wire group_take = (state_reg == STATE_IDLE) && !special_valid && group_valid && !stopped &&
      !error_issue && !hold_valid;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always @(*) begin
    state_next          = state_reg;
    count_next          = count_reg;
    set_next            = set_reg;
    bank_next           = bank_reg;
    greater1_issue_next = greater1_issue_reg;
    greater1_flags_next = greater1_flags_reg;
    has_first_next      = has_first_reg;
    first_next          = first_reg;
    greater2_known_next = greater2_known_reg;
    greater2_value_next = greater2_value_reg;
    sign_next_next      = sign_next_reg;
    coded_left_next     = coded_left_reg;
    current_next        = current_reg;
    base_next           = base_reg;
    unary_next          = unary_reg;
    ones_next           = ones_reg;
    rice_next           = rice_reg;
    suffix_left_next    = suffix_left_reg;
    level_base_next     = level_base_reg;
    suffix_sum_next     = suffix_sum_reg;
    stage_valid_next    = 1'b0;
    stage_bank_next     = stage_bank_reg;
    stage_index_next    = stage_index_reg;
    stage_base_next     = stage_base_reg;
    stage_suffix_next   = stage_suffix_reg;

    // Data-only results, which may belong to the group before
    if (greater1_result) begin
      greater1_flags_next[head_index[2:0]] = result_bin;
    end
    if (greater2_result) begin
      greater2_known_next = 1'b1;
      greater2_value_next = result_bin;
    end
    if (suffix_result) begin
      suffix_sum_next = suffix_total;
      if (head_last) begin
        stage_valid_next  = 1'b1;
        stage_bank_next   = head_bank;
        stage_index_next  = head_index;
        stage_base_next   = level_base_reg;
        stage_suffix_next = suffix_total;
        if (head_rice && (head_bank == bank_reg) && (rice_level > rice_threshold)) begin
          rice_next = rice_raised;
        end
      end
    end

    case (state_reg)
      STATE_IDLE: begin
        if (group_take) begin
          count_next          = group_count;
          set_next            = group_set;
          bank_next           = group_bank;
          greater1_flags_next = 8'd0;
          has_first_next      = 1'b0;
          greater2_known_next = 1'b0;
          sign_next_next      = 5'd0;
          rice_next           = 3'd0;
          greater1_issue_next = commit ? 4'd1 : 4'd0;
          if (cap_cut) begin
            state_next = STATE_CAP;
          end else if (commit && (group_count == 5'd1)) begin
            state_next = STATE_GREATER1_WAIT;
          end else begin
            state_next = STATE_GREATER1;
          end
        end else if (special_valid && cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      STATE_GREATER1: begin
        if (commit) begin
          greater1_issue_next = greater1_issue_reg + 4'd1;
          if (greater1_issue_reg + 4'd1 == greater1_total) begin
            state_next = STATE_GREATER1_WAIT;
          end
        end else if (cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      STATE_GREATER1_WAIT: begin
        if (greater1_last_result) begin
          has_first_next = |greater1_final;
          first_next     = greater1_first;
          if (commit) begin
            if (|greater1_final) begin
              state_next = STATE_SIGN;
            end else begin
              sign_next_next = 5'd4;
              state_next     = (count_reg <= 5'd4) ? STATE_CLASSIFY : STATE_SIGN;
            end
          end
          if (cap_cut) begin
            state_next = STATE_CAP;
          end
        end
      end
      STATE_SIGN: begin
        if (commit) begin
          sign_next_next = sign_next_reg + 5'd4;
          if (signs_left <= 5'd4) begin
            state_next = STATE_CLASSIFY;
          end
        end
        if (cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      STATE_CLASSIFY: begin
        if (classify_ready) begin
          if (!(|coded_mask)) begin
            state_next = STATE_IDLE;
          end else begin
            coded_left_next = classify_left;
            current_next    = classify_first;
            base_next       = base_of(classify_first, has_first_reg, first_reg);
            unary_next      = 2'd0;
            if (commit) begin
              state_next = STATE_PREFIX_WAIT;
            end else if (cap_cut) begin
              state_next = STATE_CAP;
            end else begin
              state_next = STATE_PREFIX;
            end
          end
        end
      end
      STATE_PREFIX: begin
        if (commit) begin
          state_next = STATE_PREFIX_WAIT;
        end else if (cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      STATE_PREFIX_WAIT: begin
        if (prefix_result) begin
          if (result_bin) begin
            if (unary_reg == 2'd3) begin
              ones_next  = 4'd0;
              state_next = STATE_ESCAPE_WAIT;
            end else begin
              unary_next = unary_reg + 2'd1;
            end
          end else if (rice_reg != 3'd0) begin
            level_base_next = unary_base;
            if (more_coded) begin
              coded_left_next = next_left;
              current_next    = next_coded;
              base_next       = base_of(next_coded, has_first_reg, first_reg);
              unary_next      = 2'd0;
              state_next      = STATE_PREFIX;
            end else begin
              state_next = STATE_IDLE;
            end
          end else begin
            stage_valid_next  = 1'b1;
            stage_bank_next   = bank_reg;
            stage_index_next  = current_reg;
            stage_base_next   = unary_base;
            stage_suffix_next = {SUFFIX_W{1'b0}};
            if ({1'b0, base_reg} + {1'b0, unary_reg} > 3'd3) begin
              rice_next = 3'd1;
            end
            if (more_coded) begin
              coded_left_next = next_left;
              current_next    = next_coded;
              base_next       = base_of(next_coded, has_first_reg, first_reg);
              unary_next      = 2'd0;
            end else begin
              state_next = STATE_IDLE;
            end
          end
          if (cap_cut) begin
            state_next = STATE_CAP;
          end
        end
      end
      STATE_ESCAPE_WAIT: begin
        if (escape_result && !escape_syntax) begin
          if (result_bin) begin
            ones_next = ones_reg + 4'd1;
          end else begin
            level_base_next  = escape_base;
            rice_next        = rice_raised;
            suffix_left_next = escape_length - {2'd0, escape_chunk};
            if (escape_length > 5'd4) begin
              state_next = STATE_ESCAPE_SUFFIX;
            end else if (more_coded) begin
              coded_left_next = next_left;
              current_next    = next_coded;
              base_next       = base_of(next_coded, has_first_reg, first_reg);
              unary_next      = 2'd0;
              state_next      = STATE_PREFIX;
            end else begin
              state_next = STATE_IDLE;
            end
          end
          if (cap_cut) begin
            state_next = STATE_CAP;
          end
        end
      end
      STATE_ESCAPE_SUFFIX: begin
        if (commit) begin
          suffix_left_next = suffix_left_reg - {2'd0, suffix_chunk};
          if (suffix_left_reg <= 5'd4) begin
            if (more_coded) begin
              coded_left_next = next_left;
              current_next    = next_coded;
              base_next       = base_of(next_coded, has_first_reg, first_reg);
              unary_next      = 2'd0;
              state_next      = STATE_PREFIX;
            end else begin
              state_next = STATE_IDLE;
            end
          end
        end
        if (cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      default: begin
      end
    endcase

    if (error_now || stopped) begin
      state_next = STATE_HALT;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      state_reg       <= STATE_IDLE;
      stage_valid_reg <= 1'b0;
    end else begin
      state_reg       <= state_next;
      stage_valid_reg <= stage_valid_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg          <= 5'd0;
      set_reg            <= 2'd0;
      bank_reg           <= 1'b0;
      greater1_issue_reg <= 4'd0;
      greater1_flags_reg <= 8'd0;
      has_first_reg      <= 1'b0;
      first_reg          <= 3'd0;
      greater2_known_reg <= 1'b0;
      greater2_value_reg <= 1'b0;
      sign_next_reg      <= 5'd0;
      coded_left_reg     <= 16'd0;
      current_reg        <= 4'd0;
      base_reg           <= 2'd0;
      unary_reg          <= 2'd0;
      ones_reg           <= 4'd0;
      rice_reg           <= 3'd0;
      suffix_left_reg    <= 5'd0;
    end else begin
      count_reg          <= count_next;
      set_reg            <= set_next;
      bank_reg           <= bank_next;
      greater1_issue_reg <= greater1_issue_next;
      greater1_flags_reg <= greater1_flags_next;
      has_first_reg      <= has_first_next;
      first_reg          <= first_next;
      greater2_known_reg <= greater2_known_next;
      greater2_value_reg <= greater2_value_next;
      sign_next_reg      <= sign_next_next;
      coded_left_reg     <= coded_left_next;
      current_reg        <= current_next;
      base_reg           <= base_next;
      unary_reg          <= unary_next;
      ones_reg           <= ones_next;
      rice_reg           <= rice_next;
      suffix_left_reg    <= suffix_left_next;
    end
  end

  always @(posedge clk) begin
    level_base_reg   <= level_base_next;
    suffix_sum_reg   <= suffix_sum_next;
    stage_bank_reg   <= stage_bank_next;
    stage_index_reg  <= stage_index_next;
    stage_base_reg   <= stage_base_next;
    stage_suffix_reg <= stage_suffix_next;
  end

  // Error flags
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      error_seen_reg         <= 1'b0;
      decoder_error_seen_reg <= 1'b0;
    end else begin
      if (error_now) begin
        error_seen_reg <= 1'b1;
      end
      if (m_bin_valid && m_bin_error) begin
        decoder_error_seen_reg <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign group_ready = (state_reg == STATE_IDLE) && !special_valid && !stopped && !error_issue &&
      !hold_valid;
  assign special_ready = (state_reg == STATE_IDLE) && !stopped && !error_issue && !hold_valid;
  assign special_done = special_result;

  assign idle = (state_reg == STATE_IDLE) && outstanding_zero && !stage_valid_reg && !hold_valid;
  assign quiescent = !hold_valid && !stage_valid_reg && tags_empty &&
      (outstanding_zero || decoder_error_seen_reg);

  assign error_valid = error_now;
  assign error_status = error_code;

  assign fixed_write_valid = (state_reg == STATE_CLASSIFY) && classify_ready && !stopped &&
      !error_now;
  assign fixed_write_bank = bank_reg;
  assign fixed_write_mask = fixed_mask;
  assign fixed_write_two = fixed_two;

  assign level_write_valid = stage_valid_reg && !stage_overflow && !stopped;
  assign level_write_bank = stage_bank_reg;
  assign level_write_index = stage_index_reg;
  assign level_write_value = stage_level[14:0];

  assign sign_write_valid = sign_result;
  assign sign_write_bank = head_bank;
  assign sign_write_first = head_index;
  assign sign_write_count = m_bin_count;
  assign sign_write_values = m_bin_values;
  assign sign_write_last = head_last;


endmodule

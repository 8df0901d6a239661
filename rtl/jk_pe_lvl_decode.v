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
    input  wire [ 2:0] cap_headroom,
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
    // Front end
    output wire        s_bin_valid,
    input  wire        s_bin_ready,
    output wire [ 1:0] s_bin_kind,
    output wire [ 6:0] s_bin_context,
    output wire [ 2:0] s_bin_count,
    output wire [ 6:0] s_bin_tag,
    input  wire        m_bin_valid,
    input  wire [ 3:0] m_bin_values,
    input  wire [ 2:0] m_bin_count,
    input  wire        m_bin_error,
    input  wire [ 3:0] m_bin_status,
    input  wire [ 6:0] m_bin_tag,
    input  wire        in_flight
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_GREATER1 = 3'd1;
  localparam [2:0] STATE_GREATER1_WAIT = 3'd2;
  localparam [2:0] STATE_HANDOFF = 3'd3;
  localparam [2:0] STATE_RUN = 3'd4;
  localparam [2:0] STATE_CAP = 3'd5;
  localparam [2:0] STATE_HALT = 3'd6;

  // Tag of each request, kept in issue order
  localparam [2:0] TAG_GREATER1 = 3'd0;
  localparam [2:0] TAG_GREATER2 = 3'd1;
  localparam [2:0] TAG_RUN = 3'd2;
  localparam [2:0] TAG_INIT = 3'd3;
  localparam [2:0] TAG_TERMINATE = 3'd4;

  localparam TAG_W = 7;
  localparam TAG_KIND_LSB = 0;
  localparam TAG_INDEX_LSB = 3;

  localparam [6:0] GREATER2_CONTEXT = 7'd12;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  `include "jk_population.vh"

  function [2:0] lowest_of_eight;
    input [7:0] value;
    integer i;
    begin
      lowest_of_eight = 3'd0;
      for (i = 7; i >= 0; i = i - 1) if (value[i]) lowest_of_eight = i[2:0];
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [2:0] state_reg;
  reg [2:0] state_next;

  reg [4:0] count_reg;
  reg [1:0] set_reg;
  reg bank_reg;
  reg [3:0] greater1_issue_reg;
  reg [7:0] greater1_flags_reg;
  reg greater2_known_reg;
  reg greater2_value_reg;

  reg error_seen_reg;
  reg decoder_error_pending_reg;
  reg [3:0] decoder_status_reg;

  // ===========================================================================
  // Request stage outputs
  // ===========================================================================
  wire commit;
  wire [2:0] commit_grant;
  wire cap_cut;
  wire hold_valid;
  wire outstanding_zero = !in_flight && !hold_valid;

  wire [2:0] head_kind = m_bin_tag[TAG_KIND_LSB+:3];
  wire [3:0] head_index = m_bin_tag[TAG_INDEX_LSB+:4];

  // ===========================================================================
  // Run of bypass bins
  // ===========================================================================
  wire run_handoff_valid;
  wire run_handoff_ready;
  wire [7:0] run_handoff_flags;
  wire run_handoff_has_first;
  wire [2:0] run_handoff_first;
  wire run_handoff_greater2_known;
  wire run_handoff_greater2_value;
  wire run_request_valid;
  wire [2:0] run_request_count;
  wire run_requests_done;
  wire run_drained;
  wire run_stage_busy;
  wire run_escape_syntax;
  wire run_level_syntax;
  wire run_commit;

  // ===========================================================================
  // Results
  // ===========================================================================
  wire stopped = halt || error_seen_reg;
  wire result_live = m_bin_valid && !stopped;
  wire result_ok = result_live && !m_bin_error;
  wire result_bin = m_bin_values[0];

  wire greater1_result = result_ok && (head_kind == TAG_GREATER1);
  wire greater2_result = result_ok && (head_kind == TAG_GREATER2);
  wire run_result = result_ok && (head_kind == TAG_RUN);
  wire special_result = result_ok && ((head_kind == TAG_INIT) || (head_kind == TAG_TERMINATE));

  // ===========================================================================
  // Errors, oldest bin first
  // ===========================================================================
  // A decoder error waits until the bins carried ahead of it are parsed,
  // since one of them may hold a level error that comes first
  wire decoder_error_now = decoder_error_pending_reg && run_drained && !stopped;
  wire drained = outstanding_zero && !m_bin_valid && run_drained;
  wire cap_error = (state_reg == STATE_CAP) && drained && !stopped && !decoder_error_pending_reg;

  // Parse errors are left out of the commit path: a bin committed in their
  // cycle only adds a result that the error stop then ignores
  wire error_issue = (result_live && m_bin_error) || decoder_error_pending_reg || cap_error;

  reg error_now;
  reg [3:0] error_code;
  always @(*) begin
    error_now  = 1'b1;
    error_code = `JK_STATUS_SYNTAX;
    if (run_level_syntax || run_escape_syntax) begin
      error_code = `JK_STATUS_SYNTAX;
    end else if (decoder_error_now) begin
      error_code = decoder_status_reg;
    end else if (cap_error) begin
      error_code = `JK_STATUS_BINCAP;
    end else begin
      error_now = 1'b0;
    end
  end

  // ===========================================================================
  // Greater1 flags
  // ===========================================================================
  wire greater1_last_result = greater1_result && (state_reg == STATE_GREATER1_WAIT) &&
      (head_index == greater1_issue_reg - 4'd1);
  wire [7:0] greater1_final = greater1_flags_reg | ({7'd0, result_bin} << head_index[2:0]);
  wire [3:0] greater1_total = (count_reg > 5'd8) ? 4'd8 : count_reg[3:0];
  wire [4:0] group_count = population(group_map);

  // ===========================================================================
  // Candidate request
  // ===========================================================================
  wire group_slot = (state_reg == STATE_IDLE) || ((state_reg == STATE_RUN) && run_requests_done);
  wire special_slot = (state_reg == STATE_IDLE) && special_valid;
  wire run_slot = (state_reg == STATE_RUN) && !run_requests_done;

  reg candidate_valid;
  reg [1:0] candidate_kind;
  reg [6:0] candidate_context;
  reg [2:0] candidate_count;
  reg candidate_uncapped;
  reg [2:0] candidate_tag;
  reg [3:0] candidate_index;

  always @(*) begin
    candidate_valid    = 1'b0;
    candidate_kind     = `JK_BIN_BYPASS;
    candidate_context  = 7'd0;
    candidate_count    = 3'd1;
    candidate_uncapped = 1'b0;
    candidate_tag      = TAG_RUN;
    candidate_index    = 4'd0;
    if (special_slot) begin
      candidate_valid    = 1'b1;
      candidate_kind     = special_terminate ? `JK_BIN_TERMINATE : `JK_BIN_INIT;
      candidate_uncapped = !special_terminate;
      candidate_tag      = special_terminate ? TAG_TERMINATE : TAG_INIT;
    end else if (group_slot) begin
      if (group_valid) begin
        candidate_valid   = 1'b1;
        candidate_kind    = `JK_BIN_CONTEXT;
        candidate_context = {3'd0, group_set, 2'd0};
        candidate_tag     = TAG_GREATER1;
      end
    end else begin
      case (state_reg)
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
          if (greater1_last_result && (|greater1_final)) begin
            candidate_valid   = 1'b1;
            candidate_kind    = `JK_BIN_CONTEXT;
            candidate_context = GREATER2_CONTEXT + {5'd0, set_reg};
            candidate_tag     = TAG_GREATER2;
          end
        end
        STATE_RUN: begin
          candidate_valid = run_request_valid;
          candidate_count = run_request_count;
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Request stage
  // ===========================================================================
  wire [TAG_W-1:0] candidate_fields = {candidate_index, candidate_tag};

  jk_pe_lvl_request #(
      .TAG_W(TAG_W)
  ) u_request (
      .clk               (clk),
      .rst_n             (rst_n),
      .cap_headroom      (cap_headroom),
      .candidate_valid   (candidate_valid),
      .candidate_kind    (candidate_kind),
      .candidate_context (candidate_context),
      .candidate_count   (candidate_count),
      .candidate_uncapped(candidate_uncapped),
      .candidate_tag     (candidate_fields),
      .candidate_block   (stopped || error_issue),
      .commit            (commit),
      .commit_grant      (commit_grant),
      .cap_cut           (cap_cut),
      .hold_valid        (hold_valid),
      .s_bin_valid       (s_bin_valid),
      .s_bin_ready       (s_bin_ready),
      .s_bin_kind        (s_bin_kind),
      .s_bin_context     (s_bin_context),
      .s_bin_count       (s_bin_count),
      .s_bin_tag         (s_bin_tag)
  );

  wire group_take = group_slot && !special_slot && group_valid && !stopped && !error_issue &&
      !hold_valid;
  assign run_commit = commit && run_slot;

  // ===========================================================================
  // Hand-off to the run
  // ===========================================================================
  // Straight from the last greater1 result where the run is free, else from
  // the registers a cycle or more later. The greater2 request of that cycle
  // always commits unless the cap cuts it or an error stops the partition,
  // and either ends the slice, so the hand-off does not wait for it. An
  // error found in the same cycle stops the run a cycle later, before it
  // writes anything.
  wire handoff_direct = (state_reg == STATE_GREATER1_WAIT) && greater1_last_result && !stopped;
  wire handoff_waiting = (state_reg == STATE_HANDOFF) && !stopped;

  assign run_handoff_valid = handoff_direct || handoff_waiting;
  assign run_handoff_flags = handoff_direct ? greater1_final : greater1_flags_reg;
  assign run_handoff_has_first = |run_handoff_flags;
  assign run_handoff_first = lowest_of_eight(run_handoff_flags);
  assign run_handoff_greater2_known = handoff_waiting && (greater2_known_reg || greater2_result);
  assign run_handoff_greater2_value = greater2_known_reg ? greater2_value_reg : result_bin;

  jk_pe_lvl_run u_run (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slice_start           (slice_start),
      .stop                  (stopped),
      .handoff_valid         (run_handoff_valid),
      .handoff_ready         (run_handoff_ready),
      .handoff_count         (count_reg),
      .handoff_flags         (run_handoff_flags),
      .handoff_has_first     (run_handoff_has_first),
      .handoff_first         (run_handoff_first),
      .handoff_bank          (bank_reg),
      .handoff_greater2_known(run_handoff_greater2_known),
      .handoff_greater2_value(run_handoff_greater2_value),
      .greater2_valid        (greater2_result),
      .greater2_value        (result_bin),
      .result_valid          (run_result),
      .result_values         (m_bin_values),
      .result_count          (m_bin_count),
      .request_valid         (run_request_valid),
      .request_count         (run_request_count),
      .request_commit        (run_commit),
      .request_grant         (commit_grant),
      .requests_done         (run_requests_done),
      .drained               (run_drained),
      .stage_busy            (run_stage_busy),
      .escape_syntax         (run_escape_syntax),
      .level_syntax          (run_level_syntax),
      .fixed_write_valid     (fixed_write_valid),
      .fixed_write_bank      (fixed_write_bank),
      .fixed_write_mask      (fixed_write_mask),
      .fixed_write_two       (fixed_write_two),
      .level_write_valid     (level_write_valid),
      .level_write_bank      (level_write_bank),
      .level_write_index     (level_write_index),
      .level_write_value     (level_write_value),
      .sign_write_valid      (sign_write_valid),
      .sign_write_bank       (sign_write_bank),
      .sign_write_first      (sign_write_first),
      .sign_write_count      (sign_write_count),
      .sign_write_values     (sign_write_values),
      .sign_write_last       (sign_write_last)
  );

  wire handoff_taken = run_handoff_valid && run_handoff_ready;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (special_slot && cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      STATE_GREATER1: begin
        if (commit) begin
          if (greater1_issue_reg + 4'd1 == greater1_total) begin
            state_next = STATE_GREATER1_WAIT;
          end
        end else if (cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      STATE_GREATER1_WAIT: begin
        if (greater1_last_result) begin
          if (cap_cut) begin
            state_next = STATE_CAP;
          end else if (handoff_taken) begin
            state_next = STATE_RUN;
          end else begin
            state_next = STATE_HANDOFF;
          end
        end
      end
      STATE_HANDOFF: begin
        if (handoff_taken) begin
          state_next = STATE_RUN;
        end
      end
      STATE_RUN: begin
        if (run_requests_done) begin
          state_next = STATE_IDLE;
        end else if (cap_cut) begin
          state_next = STATE_CAP;
        end
      end
      default: begin
      end
    endcase

    // A group taken from the slot
    if (group_take) begin
      if (cap_cut) begin
        state_next = STATE_CAP;
      end else if (commit && (group_count == 5'd1)) begin
        state_next = STATE_GREATER1_WAIT;
      end else begin
        state_next = STATE_GREATER1;
      end
    end

    if (error_now || stopped) begin
      state_next = STATE_HALT;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg          <= 5'd0;
      set_reg            <= 2'd0;
      bank_reg           <= 1'b0;
      greater1_issue_reg <= 4'd0;
      greater1_flags_reg <= 8'd0;
      greater2_known_reg <= 1'b0;
      greater2_value_reg <= 1'b0;
    end else if (group_take) begin
      count_reg          <= group_count;
      set_reg            <= group_set;
      bank_reg           <= group_bank;
      greater1_issue_reg <= commit ? 4'd1 : 4'd0;
      greater1_flags_reg <= 8'd0;
      greater2_known_reg <= 1'b0;
    end else begin
      if ((state_reg == STATE_GREATER1) && commit) begin
        greater1_issue_reg <= greater1_issue_reg + 4'd1;
      end
      if (greater1_result) begin
        greater1_flags_reg[head_index[2:0]] <= result_bin;
      end
      if (greater2_result) begin
        greater2_known_reg <= 1'b1;
        greater2_value_reg <= result_bin;
      end
    end
  end

  // Error flags
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      error_seen_reg            <= 1'b0;
      decoder_error_pending_reg <= 1'b0;
      decoder_status_reg        <= `JK_STATUS_OK;
    end else begin
      if (error_now) begin
        error_seen_reg <= 1'b1;
      end
      if (result_live && m_bin_error && !decoder_error_pending_reg) begin
        decoder_error_pending_reg <= 1'b1;
        decoder_status_reg        <= m_bin_status;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign group_ready = group_slot && !special_slot && !stopped && !error_issue && !hold_valid;
  assign special_ready = (state_reg == STATE_IDLE) && !stopped && !error_issue && !hold_valid;
  assign special_done = special_result;

  assign idle = (state_reg == STATE_IDLE) && outstanding_zero && run_handoff_ready && run_drained &&
      !hold_valid;
  assign quiescent = !hold_valid && !run_stage_busy && !in_flight;

  assign error_valid = error_now;
  assign error_status = error_code;

endmodule

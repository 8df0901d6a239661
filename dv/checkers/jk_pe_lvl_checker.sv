// =============================================================================
// jk_pe_lvl_checker.sv
// Assertions on partition 4
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl_checker (
    input wire        clk,
    input wire        unit_rst_n,
    input wire        slice_start,
    input wire        slice_done,
    input wire        s_token_valid,
    input wire        s_token_ready,
    input wire [ 1:0] s_token_kind,
    input wire        m_record_valid,
    input wire        m_record_ready,
    input wire [63:0] m_record_data,
    input wire        m_record_end,
    input wire        error_valid,
    input wire        ctu_done_valid,
    input wire [ 6:0] ctu_done_row,
    input wire [ 6:0] ctu_done_column,
    input wire        stop_valid,
    input wire [ 6:0] stop_row,
    input wire [ 6:0] stop_column,
    input wire [ 2:0] stop_rank,
    // Request side of the group decoder
    input wire        bin_valid,
    input wire        bin_ready,
    input wire [ 1:0] bin_kind,
    input wire [ 6:0] bin_context,
    input wire [ 2:0] bin_count,
    input wire        in_flight,
    input wire        hold_valid,
    input wire        decision_result,
    input wire        commit,
    input wire        commit_capped,
    input wire [ 2:0] commit_grant,
    input wire [ 2:0] cap_headroom,
    // Coefficient buffers
    input wire [ 1:0] bank_busy,
    input wire        claim_valid,
    input wire        claim_bank,
    input wire        fixed_write_valid,
    input wire        fixed_write_bank,
    input wire        level_write_valid,
    input wire        level_write_bank,
    input wire        sign_write_valid,
    input wire        sign_write_bank,
    input wire        item_valid,
    input wire        item_ready,
    input wire        emit_enable,
    // Bypass run
    input wire [ 2:0] run_phase,
    input wire        run_handoff,
    input wire        run_result,
    input wire        run_commit,
    input wire [ 2:0] run_grant,
    input wire [ 2:0] run_offer,
    input wire [ 9:0] run_issued,
    input wire [ 9:0] run_parsed,
    input wire [ 4:0] run_ahead,
    input wire [ 9:0] run_lower,
    input wire        run_exact,
    input wire [ 4:0] run_carry,
    input wire        run_classified,
    input wire        run_stopped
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
  // Handshakes
  // ===========================================================================
  record_held :
  assert property (m_record_valid && !m_record_ready |=> m_record_valid && $stable(
      m_record_data
  ) && $stable(
      m_record_end
  ))
  else $error("jk_pe_lvl: record withdrawn or changed while waiting");

  // A stopped emitter offers nothing new
  quiet_when_stopped :
  assert property (!emit_enable && !m_record_valid |=> !m_record_valid)
  else $error("jk_pe_lvl: record offered for a stopped CTU");

  request_held :
  assert property (bin_valid && !bin_ready |=> bin_valid && $stable(
      {bin_kind, bin_context, bin_count}
  ))
  else $error("jk_pe_lvl: decoder request withdrawn or changed while waiting");

  token_kind_known :
  assert property (s_token_valid |-> s_token_kind != 2'd3)
  else $error("jk_pe_lvl: token of undefined kind 3");

  item_push_ready :
  assert property (item_valid |-> item_ready)
  else $error("jk_pe_lvl: item pushed into a full queue");

  // ===========================================================================
  // Outstanding requests
  // ===========================================================================
  requests_empty_at_start :
  assert property (slice_start |-> !in_flight && !hold_valid)
  else $error("jk_pe_lvl: slice started with requests of the last slice");

  // A decision on a result always finds the request slot free
  decision_slot_free :
  assert property (decision_result |-> !hold_valid)
  else $error("jk_pe_lvl: decision result while a request is held");

  // ===========================================================================
  // Bypass run
  // ===========================================================================
  localparam [2:0] RUN_DONE = 3'd0;
  localparam [2:0] RUN_SIGN = 3'd1;

  // Every requested bin is parsed by the end of the run, so the decoder
  // never holds a bin the syntax does not consume
  run_ends_exact :
  assert property (run_phase == RUN_DONE && !run_stopped |->
                   run_issued == run_parsed && run_carry == 5'd0)
  else
    $error("jk_pe_lvl: run ended with %0d bins requested and %0d parsed", run_issued, run_parsed);

  run_parse_behind :
  assert property (run_parsed <= run_issued)
  else $error("jk_pe_lvl: %0d run bins parsed of %0d requested", run_parsed, run_issued);

  run_room :
  assert property (run_issued - run_parsed <= 10'd12 && run_carry <= 5'd12)
  else $error("jk_pe_lvl: %0d run bins ahead of the parse", run_issued - run_parsed);

  run_ahead_count :
  assert property (run_phase == RUN_DONE || {5'd0, run_ahead} == run_issued - run_parsed)
  else
    $error(
        "jk_pe_lvl: %0d run bins counted ahead, %0d requested and %0d parsed",
        run_ahead,
        run_issued,
        run_parsed
    );

  run_exact_bound :
  assert property (run_exact && !run_stopped |-> run_issued <= run_lower)
  else $error("jk_pe_lvl: %0d run bins requested past the exact length %0d", run_issued, run_lower);

  run_grant_offered :
  assert property (run_commit |-> run_grant != 3'd0 && run_grant <= run_offer)
  else $error("jk_pe_lvl: %0d run bins committed where %0d were offered", run_grant, run_offer);

  run_result_open :
  assert property (run_result |-> run_phase != RUN_DONE)
  else $error("jk_pe_lvl: run bins arrived after the run ended");

  // A run hands over when done, or in the cycle it parses its last bins, and
  // then every bin it requested has arrived
  run_handoff_free :
  assert property (run_handoff |-> run_issued == run_parsed + {5'd0, run_carry})
  else
    $error(
        "jk_pe_lvl: group handed to a run with %0d bins in flight",
        run_issued - run_parsed - {5'd0, run_carry}
    );

  // The greater2 result always arrives ahead of the signs it precedes
  run_classified_after_signs :
  assert property (run_phase != RUN_DONE && run_phase != RUN_SIGN && !run_stopped |-> run_classified)
  else $error("jk_pe_lvl: remaining levels parsed before the group was classified");

  // ===========================================================================
  // Bin cap
  // ===========================================================================
  cap_respected :
  assert property (commit && commit_capped |-> commit_grant <= cap_headroom)
  else $error("jk_pe_lvl: %0d bins committed over the cap", commit_grant);

  // ===========================================================================
  // Coefficient buffers
  // ===========================================================================
  claim_free_bank :
  assert property (claim_valid |-> !bank_busy[claim_bank])
  else $error("jk_pe_lvl: claimed bank %0d while busy", claim_bank);

  fixed_write_owned :
  assert property (fixed_write_valid |-> bank_busy[fixed_write_bank])
  else $error("jk_pe_lvl: level write into free bank %0d", fixed_write_bank);

  level_write_owned :
  assert property (level_write_valid |-> bank_busy[level_write_bank])
  else $error("jk_pe_lvl: level write into free bank %0d", level_write_bank);

  sign_write_owned :
  assert property (sign_write_valid |-> bank_busy[sign_write_bank])
  else $error("jk_pe_lvl: sign write into free bank %0d", sign_write_bank);

  // ===========================================================================
  // Records
  // ===========================================================================
  wire [ 3:0] record_type = m_record_data[`JK_RECORD_TYPE_MSB:`JK_RECORD_TYPE_LSB];
  wire [15:0] record_level = m_record_data[`JK_RL_LEVEL_MSB:`JK_RL_LEVEL_LSB];

  record_kind :
  assert property (m_record_valid && !m_record_end |->
                   record_type == `JK_RECORD_TU || record_type == `JK_RECORD_RUN_LEVEL)
  else $error("jk_pe_lvl: record of type %0d", record_type);

  level_nonzero :
  assert property (m_record_valid && !m_record_end && record_type == `JK_RECORD_RUN_LEVEL |->
                   record_level != 16'd0 && record_level != 16'h8000)
  else $error("jk_pe_lvl: run-level record with level %h", record_level);

  quiet_when_done :
  assert property (slice_done && !slice_start |-> !m_record_valid)
  else $error("jk_pe_lvl: record offered after slice_done");

  // Nothing is finished before the first slice since reset
  reg slice_seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      slice_seen_reg <= 1'b0;
    end else if (slice_start) begin
      slice_seen_reg <= 1'b1;
    end
  end

  done_inside_slice :
  assert property (ctu_done_valid |-> slice_seen_reg)
  else $error("jk_pe_lvl: CTU reported done before any slice start");

  // ===========================================================================
  // Errors and the stop point
  // ===========================================================================
  reg error_reported_reg;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      error_reported_reg <= 1'b0;
    end else if (error_valid) begin
      error_reported_reg <= 1'b1;
    end
  end

  one_error :
  assert property (error_valid |-> !error_reported_reg)
  else $error("jk_pe_lvl: second error in a slice");

  // The partition samples the stop point through a register and reports a
  // finished CTU a cycle after it decides, so the point two cycles back is the
  // one it has seen; the point only ever moves earlier
  reg       stop_valid_seen_reg;
  reg [6:0] stop_row_seen_reg;
  reg [6:0] stop_column_seen_reg;
  reg [2:0] stop_rank_seen_reg;
  reg       stop_valid_past_reg;
  reg [6:0] stop_row_past_reg;
  reg [6:0] stop_column_past_reg;
  reg [2:0] stop_rank_past_reg;
  always @(posedge clk) begin
    stop_valid_past_reg  <= rst_n && stop_valid;
    stop_row_past_reg    <= stop_row;
    stop_column_past_reg <= stop_column;
    stop_rank_past_reg   <= stop_rank;
    stop_valid_seen_reg  <= rst_n && stop_valid_past_reg;
    stop_row_seen_reg    <= stop_row_past_reg;
    stop_column_seen_reg <= stop_column_past_reg;
    stop_rank_seen_reg   <= stop_rank_past_reg;
  end

  wire done_before_stop = !stop_valid_seen_reg || (ctu_done_row < stop_row_seen_reg) ||
      ((ctu_done_row == stop_row_seen_reg) &&
       ((ctu_done_column < stop_column_seen_reg) ||
        ((ctu_done_column == stop_column_seen_reg) && (stop_rank_seen_reg > 3'd4))));

  done_before_stop_point :
  assert property (ctu_done_valid |-> done_before_stop)
  else
    $error(
        "jk_pe_lvl: CTU (%0d, %0d) reported done at or after the stop point",
        ctu_done_row,
        ctu_done_column
    );

endmodule

bind jk_pe_lvl jk_pe_lvl_checker u_jk_pe_lvl_checker (
    .clk(clk),
    .unit_rst_n(rst_n),
    .slice_start(slice_start),
    .slice_done(slice_done),
    .s_token_valid(s_token_valid),
    .s_token_ready(s_token_ready),
    .s_token_kind(s_token_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB]),
    .m_record_valid(m_record_valid),
    .m_record_ready(m_record_ready),
    .m_record_data(m_record_data),
    .m_record_end(m_record_end),
    .error_valid(error_valid),
    .ctu_done_valid(ctu_done_valid),
    .ctu_done_row(ctu_done_row),
    .ctu_done_column(ctu_done_column),
    .stop_valid(stop_valid),
    .stop_row(stop_row),
    .stop_column(stop_column),
    .stop_rank(stop_rank),
    .bin_valid(bin_valid),
    .bin_ready(bin_ready),
    .bin_kind(bin_kind),
    .bin_context(bin_context),
    .bin_count(bin_count),
    .in_flight(in_flight),
    .hold_valid(u_decode.u_request.hold_valid_reg),
    .decision_result(u_decode.greater1_last_result),
    .commit(u_decode.u_request.commit),
    .commit_capped(!u_decode.candidate_uncapped),
    .commit_grant(u_decode.u_request.grant),
    .cap_headroom(cap_headroom),
    .bank_busy(u_emit.busy_reg),
    .claim_valid(u_emit.claim_valid),
    .claim_bank(u_emit.claim_bank),
    .fixed_write_valid(u_emit.fixed_write_valid),
    .fixed_write_bank(u_emit.fixed_write_bank),
    .level_write_valid(u_emit.level_write_valid),
    .level_write_bank(u_emit.level_write_bank),
    .sign_write_valid(u_emit.sign_write_valid),
    .sign_write_bank(u_emit.sign_write_bank),
    .item_valid(item_valid),
    .item_ready(item_ready),
    .emit_enable(u_emit.enable),
    .run_phase(u_decode.u_run.phase_reg),
    .run_handoff(u_decode.u_run.handoff_take),
    .run_result(u_decode.u_run.result_valid),
    .run_commit(u_decode.u_run.request_commit),
    .run_grant(u_decode.u_run.request_grant),
    .run_offer(u_decode.u_run.request_count),
    .run_issued(u_decode.u_run.issued_reg),
    .run_parsed(u_decode.u_run.parsed_reg),
    .run_ahead(u_decode.u_run.ahead_reg),
    .run_lower(u_decode.u_run.lower_reg),
    .run_exact(u_decode.u_run.exact_reg),
    .run_carry(u_decode.u_run.carry_count_reg),
    .run_classified(u_decode.u_run.classified_reg),
    .run_stopped(u_decode.u_run.stop)
);

// =============================================================================
// jk_pe_lvl.v
// Partition 4: levels, signs and run-level records
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl (
    input  wire                     clk,
    input  wire                     rst_n,
    // Slice
    input  wire                     slice_start,
    input  wire [              6:0] slice_first_row,
    input  wire [              3:0] slice_row_step,
    input  wire [             13:0] slice_ctus,
    input  wire [              7:0] frame_columns,
    /* verilator lint_off UNUSEDSIGNAL */  // common partition ports that levels do not need
    input  wire [              6:0] frame_rows,
    input  wire [             10:0] frame_width8,
    input  wire [              9:0] frame_height8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`JK_BIN_CAP_W-1:0] bin_cap,
    // Stop point
    input  wire                     stop_valid,
    input  wire [              6:0] stop_row,
    input  wire [              6:0] stop_column,
    input  wire [              2:0] stop_rank,
    // Progress and errors
    output wire                     ctu_done_valid,
    output wire [              6:0] ctu_done_row,
    output wire [              6:0] ctu_done_column,
    output wire                     error_valid,
    output wire [              3:0] error_status,
    output wire [              6:0] error_row,
    output wire [              6:0] error_column,
    output wire                     slice_done,
    output wire [              2:0] bins_decoded,
    // Tokens from partition 3
    input  wire                     s_token_valid,
    output wire                     s_token_ready,
    input  wire [  `JK_TOKEN_W-1:0] s_token_data,
    // Records
    output wire                     m_record_valid,
    input  wire                     m_record_ready,
    output wire [             63:0] m_record_data,
    output wire                     m_record_end,
    // Context bank
    output wire                     bank_read_enable,
    output wire [              6:0] bank_read_address,
    input  wire [             63:0] bank_read_data,
    output wire                     bank_write_enable,
    output wire [              6:0] bank_write_address,
    output wire [             63:0] bank_write_data,
    // Substream bits
    input  wire [             31:0] bits_window,
    input  wire [              5:0] bits_valid,
    input  wire [             31:0] bits_past_end,
    input  wire [             31:0] bits_poison_window,
    input  wire [             31:0] bits_poison_read,
    input  wire                     bits_length_zero,
    input  wire                     bits_at_end,
    output wire [              5:0] bits_consume,
    // Decoder state read-out and restore
    input  wire                     decoder_settle,
    output wire [              8:0] decoder_range,
    output wire [              8:0] decoder_offset,
    input  wire                     decoder_restore_valid,
    input  wire [              8:0] decoder_restore_range,
    input  wire [              8:0] decoder_restore_offset
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [2:0] RANK = 3'd4;
  localparam TOKEN_DEPTH = 2;
  localparam TOKEN_COUNT_W = 2;
  localparam ITEM_BANK = 22;
  localparam TAG_W = 7;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg        active_reg;
  reg  [3:0] row_step_reg;
  reg  [7:0] columns_reg;

  // CTU being emitted
  reg  [6:0] emit_row_reg;
  reg  [6:0] emit_column_reg;

  reg        init_pending_reg;
  reg        terminate_pending_reg;
  reg        terminate_wait_reg;
  reg        finished_reg;
  reg        final_marker_reg;
  reg  [1:0] component_reg;
  reg        next_bank_reg;

  reg        error_latched_reg;

  // ===========================================================================
  // Front end wires
  // ===========================================================================
  wire       stop_allowed;
  wire [6:0] parse_row;
  wire [6:0] parse_column;
  wire       last_ctu;
  wire [2:0] cap_headroom;

  // ===========================================================================
  // Stop rule
  // ===========================================================================
  function before_stop;
    input [6:0] row;
    input [6:0] column;
    input stop_on;
    input [6:0] limit_row;
    input [6:0] limit_column;
    input [2:0] limit_rank;
    begin
      before_stop = !stop_on || (row < limit_row) ||
          ((row == limit_row) && ((column < limit_column) ||
                                  ((column == limit_column) && (RANK < limit_rank))));
    end
  endfunction

  // The emitter samples the stop point through a register, as the front end
  // does for the parser, to keep the port delay off both. Work on a stopped
  // CTU in that cycle is dropped by the slice engine, which gates every
  // commit by the stop point itself.
  reg       stop_valid_reg;
  reg [6:0] stop_row_reg;
  reg [6:0] stop_column_reg;
  reg [2:0] stop_rank_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_valid_reg <= 1'b0;
    end else begin
      stop_valid_reg <= stop_valid;
    end
  end

  always @(posedge clk) begin
    stop_row_reg    <= stop_row;
    stop_column_reg <= stop_column;
    stop_rank_reg   <= stop_rank;
  end

  wire parse_allowed = stop_allowed && before_stop(
      parse_row, parse_column, error_latched_reg, error_row, error_column, RANK
  );
  wire emit_allowed = before_stop(
      emit_row_reg, emit_column_reg, stop_valid_reg, stop_row_reg, stop_column_reg, stop_rank_reg
  ) && before_stop(
      emit_row_reg, emit_column_reg, error_latched_reg, error_row, error_column, RANK
  );

  wire halted = !active_reg || !parse_allowed;

  // The decoder halts a cycle after the parser, which keeps the compare off
  // its commit path; a bin it commits meanwhile belongs to a stopped CTU and
  // its result is ignored
  reg decode_halt_reg;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      decode_halt_reg <= 1'b0;
    end else begin
      decode_halt_reg <= halted;
    end
  end

  // ===========================================================================
  // Token input
  // ===========================================================================
  wire token_valid;
  wire [`JK_TOKEN_W-1:0] token_data;
  wire token_take;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed, the head valid suffices
  wire [TOKEN_COUNT_W-1:0] token_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jk_fifo #(
      .WIDTH(`JK_TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_token_valid),
      .s_ready(s_token_ready),
      .s_data (s_token_data),
      .m_valid(token_valid),
      .m_ready(token_take),
      .m_data (token_data),
      .count  (token_count)
  );

  wire [1:0] token_kind = token_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB];
  wire [15:0] token_map = token_data[`JK_GROUP_MAP_MSB:`JK_GROUP_MAP_LSB];
  wire [5:0] token_group = token_data[`JK_GROUP_INDEX_MSB:`JK_GROUP_INDEX_LSB];

  // ===========================================================================
  // Submodule wires
  // ===========================================================================
  wire decode_group_ready;
  wire decode_special_ready;
  wire decode_special_done;
  wire decode_idle;
  wire decode_quiescent;
  wire decode_error_valid;
  wire [3:0] decode_error_status;

  wire fixed_write_valid;
  wire fixed_write_bank;
  wire [15:0] fixed_write_mask;
  wire [15:0] fixed_write_two;
  wire level_write_valid;
  wire level_write_bank;
  wire [3:0] level_write_index;
  wire [14:0] level_write_value;
  wire sign_write_valid;
  wire sign_write_bank;
  wire [3:0] sign_write_first;
  wire [2:0] sign_write_count;
  wire [3:0] sign_write_values;
  wire sign_write_last;

  wire item_ready;
  wire [1:0] bank_free;
  wire marker_sent;
  wire emit_idle;

  wire bin_valid;
  wire bin_ready;
  wire [1:0] bin_kind;
  wire [6:0] bin_context;
  wire [2:0] bin_count;
  wire [TAG_W-1:0] bin_tag;
  wire result_valid;
  wire [3:0] result_values;
  wire [2:0] result_count;
  wire result_error;
  wire [3:0] result_status;
  wire [TAG_W-1:0] result_tag;
  wire in_flight;

  // ===========================================================================
  // Token actions
  // ===========================================================================
  wire parse_live = !halted && !init_pending_reg && !terminate_pending_reg &&
      !terminate_wait_reg && !final_marker_reg && !finished_reg;

  wire head_tu = token_valid && (token_kind == `JK_TOKEN_TU);
  wire head_group = token_valid && (token_kind == `JK_TOKEN_GROUP);
  wire head_end = token_valid && (token_kind == `JK_TOKEN_CTU_END);
  wire head_empty_group = head_group && (token_map == 16'd0);

  wire [1:0] group_set = (component_reg != `JK_COMPONENT_LUMA) ? 2'd2 :
      (token_group == 6'd0) ? 2'd0 : 2'd1;

  wire group_valid = parse_live && head_group && !head_empty_group && item_ready &&
      bank_free[next_bank_reg];
  wire dispatch = group_valid && decode_group_ready;
  wire take_tu = parse_live && head_tu && item_ready;
  wire take_end = parse_live && head_end && item_ready && decode_idle;
  wire take_skip = parse_live && head_empty_group;

  assign token_take = take_tu || dispatch || take_end || take_skip || (halted && token_valid);

  // The last CTU's marker waits for its terminate bin, so that a CTU this
  // partition fails never gets one
  wire        final_marker_push = final_marker_reg && item_ready;

  reg         item_valid;
  reg  [65:0] item_data;
  always @(*) begin
    item_valid = take_tu || dispatch || (take_end && !(last_ctu && !bits_length_zero)) ||
        final_marker_push;
    item_data = token_data;
    if (final_marker_push) begin
      item_data = {`JK_TOKEN_CTU_END, 64'd0};
    end
    if (dispatch) begin
      item_data[ITEM_BANK] = next_bank_reg;
    end
  end

  // Initialization first, terminate after the last CTU
  wire special_valid = active_reg && parse_allowed && (init_pending_reg || terminate_pending_reg);
  wire special_take = special_valid && decode_special_ready;
  wire ctu_advance = take_end && !last_ctu;
  wire end_of_slice = take_end && last_ctu;

  // A terminate result that returns after a lower partition has stopped
  // this CTU finishes nothing, so no done report or marker follows it
  wire terminate_done = terminate_wait_reg && !halted && decode_special_done;


  // ===========================================================================
  // Slice sequence
  // ===========================================================================
  wire slice_finished = finished_reg && emit_idle && decode_quiescent;
  wire slice_stopped = active_reg && !parse_allowed && emit_idle && decode_quiescent;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg            <= 1'b0;
      init_pending_reg      <= 1'b0;
      terminate_pending_reg <= 1'b0;
      terminate_wait_reg    <= 1'b0;
      finished_reg          <= 1'b0;
      final_marker_reg      <= 1'b0;
      component_reg         <= 2'd0;
      next_bank_reg         <= 1'b0;
      row_step_reg          <= 4'd1;
      columns_reg           <= 8'd1;
    end else if (slice_start) begin
      active_reg            <= 1'b1;
      init_pending_reg      <= !bits_length_zero;
      terminate_pending_reg <= 1'b0;
      terminate_wait_reg    <= 1'b0;
      finished_reg          <= 1'b0;
      final_marker_reg      <= 1'b0;
      component_reg         <= 2'd0;
      next_bank_reg         <= 1'b0;
      row_step_reg          <= slice_row_step;
      columns_reg           <= frame_columns;
    end else begin
      if (slice_finished || slice_stopped) begin
        active_reg <= 1'b0;
      end
      if (special_take) begin
        init_pending_reg      <= 1'b0;
        terminate_pending_reg <= 1'b0;
        terminate_wait_reg    <= terminate_pending_reg;
      end
      if (end_of_slice) begin
        terminate_pending_reg <= !bits_length_zero;
        finished_reg          <= bits_length_zero;
      end
      if (terminate_done) begin
        terminate_wait_reg <= 1'b0;
        final_marker_reg   <= 1'b1;
      end
      if (final_marker_push) begin
        final_marker_reg <= 1'b0;
        finished_reg     <= 1'b1;
      end
      if (take_tu) begin
        component_reg <= token_data[`JK_TU_COMPONENT_MSB:`JK_TU_COMPONENT_LSB];
      end
      if (dispatch) begin
        next_bank_reg <= !next_bank_reg;
      end
    end
  end

  // Emitted CTU
  always @(posedge clk) begin
    if (!rst_n) begin
      emit_row_reg    <= 7'd0;
      emit_column_reg <= 7'd0;
    end else if (slice_start) begin
      emit_row_reg    <= slice_first_row;
      emit_column_reg <= 7'd0;
    end else begin
      if (marker_sent) begin
        if ({1'b0, emit_column_reg} + 8'd1 == columns_reg) begin
          emit_column_reg <= 7'd0;
          emit_row_reg    <= emit_row_reg + {3'd0, row_step_reg};
        end else begin
          emit_column_reg <= emit_column_reg + 7'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Progress and errors
  // ===========================================================================
  wire error_take = decode_error_valid && !halted && !error_latched_reg;
  wire ctu_finish = (ctu_advance || (end_of_slice && bits_length_zero) || terminate_done) &&
      !error_take;

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      error_latched_reg <= 1'b0;
    end else if (error_take) begin
      error_latched_reg <= 1'b1;
    end
  end

  // ===========================================================================
  // Group decoder
  // ===========================================================================
  jk_pe_lvl_decode u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_start      (slice_start),
      .halt             (decode_halt_reg),
      .cap_headroom     (cap_headroom),
      .group_valid      (group_valid),
      .group_ready      (decode_group_ready),
      .group_map        (token_map),
      .group_set        (group_set),
      .group_bank       (next_bank_reg),
      .special_valid    (special_valid),
      .special_ready    (decode_special_ready),
      .special_terminate(terminate_pending_reg),
      .special_done     (decode_special_done),
      .idle             (decode_idle),
      .quiescent        (decode_quiescent),
      .error_valid      (decode_error_valid),
      .error_status     (decode_error_status),
      .fixed_write_valid(fixed_write_valid),
      .fixed_write_bank (fixed_write_bank),
      .fixed_write_mask (fixed_write_mask),
      .fixed_write_two  (fixed_write_two),
      .level_write_valid(level_write_valid),
      .level_write_bank (level_write_bank),
      .level_write_index(level_write_index),
      .level_write_value(level_write_value),
      .sign_write_valid (sign_write_valid),
      .sign_write_bank  (sign_write_bank),
      .sign_write_first (sign_write_first),
      .sign_write_count (sign_write_count),
      .sign_write_values(sign_write_values),
      .sign_write_last  (sign_write_last),
      .s_bin_valid      (bin_valid),
      .s_bin_ready      (bin_ready),
      .s_bin_kind       (bin_kind),
      .s_bin_context    (bin_context),
      .s_bin_count      (bin_count),
      .s_bin_tag        (bin_tag),
      .m_bin_valid      (result_valid),
      .m_bin_values     (result_values),
      .m_bin_count      (result_count),
      .m_bin_error      (result_error),
      .m_bin_status     (result_status),
      .m_bin_tag        (result_tag),
      .in_flight        (in_flight)
  );

  // ===========================================================================
  // Record emitter
  // ===========================================================================
  jk_pe_lvl_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_start      (slice_start),
      .enable           (active_reg && emit_allowed),
      .s_item_valid     (item_valid),
      .s_item_ready     (item_ready),
      .s_item_data      (item_data),
      .claim_valid      (dispatch),
      .claim_bank       (next_bank_reg),
      .bank_free        (bank_free),
      .fixed_write_valid(fixed_write_valid),
      .fixed_write_bank (fixed_write_bank),
      .fixed_write_mask (fixed_write_mask),
      .fixed_write_two  (fixed_write_two),
      .level_write_valid(level_write_valid),
      .level_write_bank (level_write_bank),
      .level_write_index(level_write_index),
      .level_write_value(level_write_value),
      .sign_write_valid (sign_write_valid),
      .sign_write_bank  (sign_write_bank),
      .sign_write_first (sign_write_first),
      .sign_write_count (sign_write_count),
      .sign_write_values(sign_write_values),
      .sign_write_last  (sign_write_last),
      .m_record_valid   (m_record_valid),
      .m_record_ready   (m_record_ready),
      .m_record_data    (m_record_data),
      .m_record_end     (m_record_end),
      .marker_sent      (marker_sent),
      .idle             (emit_idle)
  );

  // ===========================================================================
  // Front end
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // queue room, decoder stop and report state are not needed
  wire tag_room;
  wire decoder_stopped;
  wire reports_quiet;
  /* verilator lint_on UNUSEDSIGNAL */

  jk_pe_front #(
      .PARTITION      (RANK),
      .TAG_W          (TAG_W),
      .STOP_REGISTERED(1)
  ) front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slice_start           (slice_start),
      .slice_first_row       (slice_first_row),
      .slice_row_step        (slice_row_step),
      .slice_ctus            (slice_ctus),
      .frame_columns         (frame_columns),
      .bin_cap               (bin_cap),
      .stop_valid            (stop_valid),
      .stop_row              (stop_row),
      .stop_column           (stop_column),
      .stop_rank             (stop_rank),
      .allowed               (stop_allowed),
      .ctu_advance           (ctu_advance),
      .cap_reload            (ctu_advance),
      .row                   (parse_row),
      .column                (parse_column),
      .last_ctu              (last_ctu),
      .cap_headroom          (cap_headroom),
      .s_bin_valid           (bin_valid),
      .s_bin_ready           (bin_ready),
      .s_bin_kind            (bin_kind),
      .s_bin_context         (bin_context),
      .s_bin_count           (bin_count),
      .s_bin_tag             (bin_tag),
      .tag_room              (tag_room),
      .m_bin_valid           (result_valid),
      .m_bin_values          (result_values),
      .m_bin_count           (result_count),
      .m_bin_error           (result_error),
      .m_bin_status          (result_status),
      .m_bin_tag             (result_tag),
      .in_flight             (in_flight),
      .decoder_stopped       (decoder_stopped),
      .report_ctu            (ctu_finish && !slice_start),
      .raise                 (error_take && !slice_start),
      .raise_status          (decode_error_status),
      .ctu_done_valid        (ctu_done_valid),
      .ctu_done_row          (ctu_done_row),
      .ctu_done_column       (ctu_done_column),
      .error_valid           (error_valid),
      .error_status          (error_status),
      .error_row             (error_row),
      .error_column          (error_column),
      .reports_quiet         (reports_quiet),
      .bins_decoded          (bins_decoded),
      .bank_read_enable      (bank_read_enable),
      .bank_read_address     (bank_read_address),
      .bank_read_data        (bank_read_data),
      .bank_write_enable     (bank_write_enable),
      .bank_write_address    (bank_write_address),
      .bank_write_data       (bank_write_data),
      .bits_window           (bits_window),
      .bits_valid            (bits_valid),
      .bits_past_end         (bits_past_end),
      .bits_poison_window    (bits_poison_window),
      .bits_poison_read      (bits_poison_read),
      .bits_length_zero      (bits_length_zero),
      .bits_at_end           (bits_at_end),
      .bits_consume          (bits_consume),
      .decoder_settle        (decoder_settle),
      .decoder_range         (decoder_range),
      .decoder_offset        (decoder_offset),
      .decoder_restore_valid (decoder_restore_valid),
      .decoder_restore_range (decoder_restore_range),
      .decoder_restore_offset(decoder_restore_offset)
  );

  assign slice_done = !active_reg;

endmodule

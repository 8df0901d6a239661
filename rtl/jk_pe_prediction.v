// =============================================================================
// jk_pe_prediction.v
// Partition 1: merge, motion vector and intra mode syntax
// =============================================================================

`include "jk_defs.vh"

module jk_pe_prediction (
    input  wire                           clk,
    input  wire                           rst_n,
    // Slice
    input  wire                           slice_start,
    input  wire [          `JK_ROW_W-1:0] slice_first_row,
    input  wire [                    3:0] slice_row_step,
    input  wire [                   13:0] slice_ctus,
    input  wire [                    7:0] frame_columns,
    /* verilator lint_off UNUSEDSIGNAL */
    // Common partition ports that the prediction syntax does not need
    input  wire [          `JK_ROW_W-1:0] frame_rows,
    input  wire [                   10:0] frame_width8,
    input  wire [                    9:0] frame_height8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `JK_BIN_CAP_W-1:0] bin_cap,
    // Stop point
    input  wire                           stop_valid,
    input  wire [          `JK_ROW_W-1:0] stop_row,
    input  wire [       `JK_COLUMN_W-1:0] stop_column,
    input  wire [    `JK_PARTITION_W-1:0] stop_rank,
    // Progress and errors
    output wire                           ctu_done_valid,
    output wire [          `JK_ROW_W-1:0] ctu_done_row,
    output wire [       `JK_COLUMN_W-1:0] ctu_done_column,
    output wire                           error_valid,
    output wire [       `JK_STATUS_W-1:0] error_status,
    output wire [          `JK_ROW_W-1:0] error_row,
    output wire [       `JK_COLUMN_W-1:0] error_column,
    output wire                           slice_done,
    output wire [                    2:0] bins_decoded,
    // CU descriptors and records
    input  wire                           s_cu_valid,
    output wire                           s_cu_ready,
    input  wire [      `JK_CU_DESC_W-1:0] s_cu_data,
    output wire                           m_record_valid,
    input  wire                           m_record_ready,
    output wire [       `JK_RECORD_W-1:0] m_record_data,
    output wire                           m_record_end,
    // Context bank
    output wire                           bank_read_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] bank_read_address,
    input  wire [`JK_CONTEXT_STATE_W-1:0] bank_read_data,
    output wire                           bank_write_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] bank_write_address,
    output wire [`JK_CONTEXT_STATE_W-1:0] bank_write_data,
    // Substream bits
    input  wire [    `JK_WINDOW_BITS-1:0] bits_window,
    input  wire [                    5:0] bits_valid,
    input  wire [    `JK_WINDOW_BITS-1:0] bits_past_end,
    input  wire [    `JK_WINDOW_BITS-1:0] bits_poison_window,
    input  wire [    `JK_WINDOW_BITS-1:0] bits_poison_read,
    input  wire                           bits_length_zero,
    input  wire                           bits_at_end,
    output wire [                    5:0] bits_consume
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd1;

  localparam RECORD_FIFO_DEPTH = 8;
  localparam RECORD_COUNT_W = 4;
  localparam [RECORD_COUNT_W-1:0] RECORD_CREDITS = RECORD_FIFO_DEPTH;

  // Contexts
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MERGE_FLAG = 7'd0;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MERGE_INDEX = 7'd1;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MVP = 7'd2;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_GREATER0 = 7'd3;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_GREATER1 = 7'd4;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MPM = 7'd5;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_CHROMA = 7'd6;

  // Exp-Golomb prefix limit and the prefix that makes |mvd| pass 32767
  localparam [4:0] PREFIX_LIMIT = 5'd16;
  localparam [4:0] PREFIX_TOO_LARGE = 5'd14;

  // Syntax elements, carried with each request to its result
  localparam ELEMENT_W = 5;
  localparam [ELEMENT_W-1:0] ELEMENT_INIT = 5'd0;
  localparam [ELEMENT_W-1:0] ELEMENT_TERMINATE = 5'd1;
  localparam [ELEMENT_W-1:0] ELEMENT_MERGE_FLAG = 5'd2;
  localparam [ELEMENT_W-1:0] ELEMENT_MERGE_INDEX = 5'd3;
  localparam [ELEMENT_W-1:0] ELEMENT_GREATER0_X = 5'd4;
  localparam [ELEMENT_W-1:0] ELEMENT_GREATER0_Y = 5'd5;
  localparam [ELEMENT_W-1:0] ELEMENT_GREATER1_X = 5'd6;
  localparam [ELEMENT_W-1:0] ELEMENT_GREATER1_Y = 5'd7;
  localparam [ELEMENT_W-1:0] ELEMENT_PREFIX = 5'd8;
  localparam [ELEMENT_W-1:0] ELEMENT_SUFFIX = 5'd9;
  localparam [ELEMENT_W-1:0] ELEMENT_SIGN_X = 5'd10;
  localparam [ELEMENT_W-1:0] ELEMENT_SIGN_Y = 5'd11;
  localparam [ELEMENT_W-1:0] ELEMENT_MVP = 5'd12;
  localparam [ELEMENT_W-1:0] ELEMENT_MPM_FLAG = 5'd13;
  localparam [ELEMENT_W-1:0] ELEMENT_MPM_INDEX = 5'd14;
  localparam [ELEMENT_W-1:0] ELEMENT_REM_MODE = 5'd15;
  localparam [ELEMENT_W-1:0] ELEMENT_CHROMA_FIRST = 5'd16;
  localparam [ELEMENT_W-1:0] ELEMENT_CHROMA_MODE = 5'd17;

  // Tag fields
  localparam TAG_ELEMENT_LSB = 0;
  localparam TAG_ELEMENT_MSB = ELEMENT_W - 1;
  localparam TAG_AWAIT = ELEMENT_W;
  localparam TAG_FIRST = ELEMENT_W + 1;
  localparam TAG_FINAL_ZERO = ELEMENT_W + 2;
  localparam TAG_FINAL_ONE = ELEMENT_W + 3;
  localparam TAG_LAST_CHUNK = ELEMENT_W + 4;
  localparam TAG_UNIT = ELEMENT_W + 5;
  localparam TAG_FIRST_PREFIX = ELEMENT_W + 6;
  localparam TAG_W = ELEMENT_W + 7;

  // Issue states
  localparam [4:0] STATE_IDLE = 5'd0;
  localparam [4:0] STATE_INIT = 5'd1;
  localparam [4:0] STATE_CTU_OPEN = 5'd2;
  localparam [4:0] STATE_CU_START = 5'd3;
  localparam [4:0] STATE_MERGE_INDEX = 5'd4;
  localparam [4:0] STATE_MERGE_FLAG = 5'd5;
  localparam [4:0] STATE_GREATER0_Y = 5'd6;
  localparam [4:0] STATE_GREATER1_X = 5'd7;
  localparam [4:0] STATE_GREATER1_Y = 5'd8;
  localparam [4:0] STATE_TAIL_X = 5'd9;
  localparam [4:0] STATE_PREFIX_X = 5'd10;
  localparam [4:0] STATE_SIGN_X = 5'd11;
  localparam [4:0] STATE_TAIL_Y = 5'd12;
  localparam [4:0] STATE_PREFIX_Y = 5'd13;
  localparam [4:0] STATE_SIGN_Y = 5'd14;
  localparam [4:0] STATE_MVP = 5'd15;
  localparam [4:0] STATE_MPM_FLAG = 5'd16;
  localparam [4:0] STATE_MPM_INDEX = 5'd17;
  localparam [4:0] STATE_CHROMA = 5'd18;
  localparam [4:0] STATE_CHROMA_FIRST = 5'd19;
  localparam [4:0] STATE_RUN = 5'd20;
  localparam [4:0] STATE_HALT = 5'd21;
  localparam [4:0] STATE_CTU_END = 5'd22;
  localparam [4:0] STATE_TERMINATE = 5'd23;
  localparam [4:0] STATE_TERMINATE_WAIT = 5'd24;
  localparam [4:0] STATE_DONE = 5'd25;
  localparam [4:0] STATE_CU_END = 5'd31;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [                    4:0] state_reg;
  reg  [                    4:0] state_next;

  // Slice
  reg                            length_zero_reg;

  // Issue side of the current CU
  reg  [      `JK_CU_DESC_W-1:0] unit_reg;
  reg  [                    1:0] merge_count_reg;
  reg  [                    4:0] prefix_count_reg;
  reg  [                    4:0] run_left_reg;
  reg  [          ELEMENT_W-1:0] run_element_reg;
  reg  [                    4:0] run_return_reg;

  // Awaited result and the greater flags
  reg                            await_pending_reg;
  reg                            await_value_reg;
  reg  [                    3:0] greater_known_reg;
  reg  [                    3:0] greater_value_reg;

  // Result side: the record being built and the motion vector magnitude
  reg  [       `JK_RECORD_W-1:0] record_reg;
  reg  [                   15:0] magnitude_reg;
  reg  [                    4:0] ones_reg;

  // Record space
  reg  [     RECORD_COUNT_W-1:0] record_credit_reg;

  // ===========================================================================
  // Front end
  // ===========================================================================
  reg                            request_valid;
  reg  [     `JK_BIN_KIND_W-1:0] request_kind;
  reg  [`JK_CONTEXT_INDEX_W-1:0] request_context;
  reg  [                    2:0] request_count;
  reg  [              TAG_W-1:0] request_tag;
  wire                           request_ready;
  wire                           tag_room;
  wire                           result_pop;
  wire [                    3:0] result_values;
  wire [                    2:0] result_count;
  wire                           result_error;
  wire [       `JK_STATUS_W-1:0] result_status;
  wire [              TAG_W-1:0] head_tag;
  wire                           in_flight;
  /* verilator lint_off UNUSEDSIGNAL */
  // A stopped decoder ends the partition through its error result
  wire                           decoder_stopped;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           allowed;
  wire [          `JK_ROW_W-1:0] row_reg;
  wire [       `JK_COLUMN_W-1:0] column_reg;
  wire                           last_ctu;
  wire [                    2:0] cap_headroom;
  wire                           reports_quiet;

  reg                            ctu_open;
  reg                            ctu_end;
  reg                            report_ctu;
  reg                            cap_raise;
  wire                           result_fault;
  wire                           raise;
  wire [       `JK_STATUS_W-1:0] raise_status;

  jk_pe_front #(
      .PARTITION      (PARTITION),
      .TAG_W          (TAG_W),
      .STOP_REGISTERED(1)
  ) front (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_start       (slice_start),
      .slice_first_row   (slice_first_row),
      .slice_row_step    (slice_row_step),
      .slice_ctus        (slice_ctus),
      .frame_columns     (frame_columns),
      .bin_cap           (bin_cap),
      .stop_valid        (stop_valid),
      .stop_row          (stop_row),
      .stop_column       (stop_column),
      .stop_rank         (stop_rank),
      .allowed           (allowed),
      .ctu_advance       (ctu_end && !last_ctu),
      .cap_reload        (ctu_open),
      .row               (row_reg),
      .column            (column_reg),
      .last_ctu          (last_ctu),
      .cap_headroom      (cap_headroom),
      .s_bin_valid       (request_valid),
      .s_bin_ready       (request_ready),
      .s_bin_kind        (request_kind),
      .s_bin_context     (request_context),
      .s_bin_count       (request_count),
      .s_bin_tag         (request_tag),
      .tag_room          (tag_room),
      .m_bin_valid       (result_pop),
      .m_bin_values      (result_values),
      .m_bin_count       (result_count),
      .m_bin_error       (result_error),
      .m_bin_status      (result_status),
      .m_bin_tag         (head_tag),
      .in_flight         (in_flight),
      .decoder_stopped   (decoder_stopped),
      .report_ctu        (report_ctu && !result_fault),
      .raise             (raise),
      .raise_status      (raise_status),
      .ctu_done_valid    (ctu_done_valid),
      .ctu_done_row      (ctu_done_row),
      .ctu_done_column   (ctu_done_column),
      .error_valid       (error_valid),
      .error_status      (error_status),
      .error_row         (error_row),
      .error_column      (error_column),
      .reports_quiet     (reports_quiet),
      .bins_decoded      (bins_decoded),
      .bank_read_enable  (bank_read_enable),
      .bank_read_address (bank_read_address),
      .bank_read_data    (bank_read_data),
      .bank_write_enable (bank_write_enable),
      .bank_write_address(bank_write_address),
      .bank_write_data   (bank_write_data),
      .bits_window       (bits_window),
      .bits_valid        (bits_valid),
      .bits_past_end     (bits_past_end),
      .bits_poison_window(bits_poison_window),
      .bits_poison_read  (bits_poison_read),
      .bits_length_zero  (bits_length_zero),
      .bits_at_end       (bits_at_end),
      .bits_consume      (bits_consume)
  );

  wire request_fire = request_valid && request_ready;
  wire result_bin = result_values[0];
  wire result_good = result_pop && !result_error;
  wire [ELEMENT_W-1:0] head_element = head_tag[TAG_ELEMENT_MSB:TAG_ELEMENT_LSB];

  // ===========================================================================
  // Known values for the issue side
  // ===========================================================================
  wire await_now = result_pop && head_tag[TAG_AWAIT];
  wire value_known = !await_pending_reg || await_now;
  wire value = await_now ? result_bin : await_value_reg;

  reg [3:0] greater_now;
  always @(*) begin
    greater_now[0] = result_pop && (head_element == ELEMENT_GREATER0_X);
    greater_now[1] = result_pop && (head_element == ELEMENT_GREATER0_Y);
    greater_now[2] = result_pop && (head_element == ELEMENT_GREATER1_X);
    greater_now[3] = result_pop && (head_element == ELEMENT_GREATER1_Y);
  end
  wire [3:0] greater_known = greater_known_reg | greater_now;
  wire [3:0] greater_value = (greater_value_reg & ~greater_now) | ({4{result_bin}} & greater_now);

  // ===========================================================================
  // Stop point
  // ===========================================================================
  wire active = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE);
  wire stop_now = active && !allowed;

  // ===========================================================================
  // Bin cap
  // ===========================================================================
  wire cap_open = cap_headroom != 3'd0;
  wire cap_wide = cap_headroom[2];
  wire [2:0] cap_small = {1'b0, cap_headroom[1:0]};

  // ===========================================================================
  // First request of a CU, also started in the cycle its previous CU ends
  // ===========================================================================
  wire start_skip = s_cu_data[`JK_CU_DESC_SKIP];
  wire start_intra = s_cu_data[`JK_CU_DESC_INTRA];
  wire [RECORD_COUNT_W-1:0] start_need = s_cu_data[`JK_CU_DESC_LAST] ? 4'd2 : 4'd1;
  wire start_possible = s_cu_valid && (record_credit_reg >= start_need) && tag_room;

  reg [`JK_CONTEXT_INDEX_W-1:0] start_context;
  reg [ELEMENT_W-1:0] start_element;
  reg [4:0] start_state;
  always @(*) begin
    if (start_skip) begin
      start_context = CONTEXT_MERGE_INDEX;
      start_element = ELEMENT_MERGE_INDEX;
      start_state   = STATE_MERGE_INDEX;
    end else if (start_intra) begin
      start_context = CONTEXT_MPM;
      start_element = ELEMENT_MPM_FLAG;
      start_state   = STATE_MPM_FLAG;
    end else begin
      start_context = CONTEXT_MERGE_FLAG;
      start_element = ELEMENT_MERGE_FLAG;
      start_state   = STATE_MERGE_FLAG;
    end
  end

  // ===========================================================================
  // Issue control
  // ===========================================================================
  // Fixed bypass runs: suffixes, the remaining intra mode and the chroma
  // mode, sent in chunks of up to four bins and cut at the cap
  reg [          4:0] run_source;
  reg [ELEMENT_W-1:0] run_element;
  reg [          4:0] run_return;
  always @(*) begin
    case (state_reg)
      STATE_PREFIX_X: begin
        run_source  = prefix_count_reg;
        run_element = ELEMENT_SUFFIX;
        run_return  = STATE_SIGN_X;
      end
      STATE_PREFIX_Y: begin
        run_source  = prefix_count_reg;
        run_element = ELEMENT_SUFFIX;
        run_return  = STATE_SIGN_Y;
      end
      STATE_MPM_FLAG: begin
        run_source  = 5'd5;
        run_element = ELEMENT_REM_MODE;
        run_return  = STATE_CHROMA;
      end
      STATE_CHROMA_FIRST: begin
        run_source  = 5'd2;
        run_element = ELEMENT_CHROMA_MODE;
        run_return  = STATE_CU_END;
      end
      default: begin
        run_source  = run_left_reg;
        run_element = run_element_reg;
        run_return  = run_return_reg;
      end
    endcase
  end

  reg [2:0] run_chunk;
  always @(*) begin
    run_chunk = (run_source >= 5'd4) ? 3'd4 : run_source[2:0];
    if (!cap_wide && (cap_small < run_chunk)) run_chunk = cap_small;
  end

  wire [4:0] run_after = run_source - {2'd0, run_chunk};
  wire run_last = run_after == 5'd0;

  reg [ELEMENT_W-1:0] request_element;
  reg request_await;
  reg request_first;
  reg request_final_zero;
  reg request_final_one;
  reg request_last_chunk;
  reg request_unit;
  reg request_first_prefix;
  reg unit_end;
  reg want;
  reg start_cu;
  reg run_begin;
  reg push_marker;
  reg finish;
  reg greater_clear;
  reg [1:0] merge_count_next;
  reg [4:0] prefix_count_next;

  always @(*) begin
    state_next           = state_reg;
    request_valid        = 1'b0;
    request_kind         = `JK_BIN_CONTEXT;
    request_context      = {`JK_CONTEXT_INDEX_W{1'b0}};
    request_count        = 3'd1;
    request_element      = ELEMENT_INIT;
    request_await        = 1'b0;
    request_first        = 1'b0;
    request_final_zero   = 1'b0;
    request_final_one    = 1'b0;
    request_last_chunk   = 1'b0;
    request_unit         = 1'b0;
    request_first_prefix = 1'b0;
    unit_end             = 1'b0;
    want                 = 1'b0;
    start_cu             = 1'b0;
    run_begin            = 1'b0;
    ctu_open             = 1'b0;
    ctu_end              = 1'b0;
    push_marker          = 1'b0;
    report_ctu           = 1'b0;
    finish               = 1'b0;
    greater_clear        = 1'b0;
    merge_count_next     = merge_count_reg;
    prefix_count_next    = prefix_count_reg;

    case (state_reg)
      STATE_INIT: begin
        if (length_zero_reg) begin
          state_next = STATE_CTU_OPEN;
        end else begin
          request_valid = tag_room;
          request_kind  = `JK_BIN_INIT;
          if (request_valid && request_ready) state_next = STATE_CTU_OPEN;
        end
      end

      // The CTU record goes out with nothing in flight, so it never meets a
      // CU record on the FIFO input
      STATE_CTU_OPEN: begin
        if (!in_flight && s_cu_valid && (record_credit_reg != {RECORD_COUNT_W{1'b0}})) begin
          ctu_open   = 1'b1;
          state_next = STATE_CU_START;
        end
      end

      STATE_CU_START: begin
        want = s_cu_valid && (record_credit_reg >= start_need);
        if (start_possible) start_cu = 1'b1;
      end

      STATE_MERGE_INDEX: begin
        if (value_known) begin
          if (value) begin
            want               = 1'b1;
            request_valid      = tag_room;
            request_kind       = `JK_BIN_BYPASS;
            request_element    = ELEMENT_MERGE_INDEX;
            request_final_zero = 1'b1;
            if (merge_count_reg == 2'd3) begin
              request_final_one = 1'b1;
              if (request_valid && request_ready) state_next = STATE_CU_END;
            end else begin
              request_await = 1'b1;
              if (request_valid && request_ready) merge_count_next = merge_count_reg + 2'd1;
            end
          end else begin
            unit_end = 1'b1;
          end
        end
      end

      STATE_MERGE_FLAG: begin
        if (value_known) begin
          want          = 1'b1;
          request_valid = tag_room;
          if (value) begin
            request_context    = CONTEXT_MERGE_INDEX;
            request_element    = ELEMENT_MERGE_INDEX;
            request_await      = 1'b1;
            request_final_zero = 1'b1;
            if (request_valid && request_ready) begin
              merge_count_next = 2'd1;
              state_next       = STATE_MERGE_INDEX;
            end
          end else begin
            request_context = CONTEXT_GREATER0;
            request_element = ELEMENT_GREATER0_X;
            if (request_valid && request_ready) begin
              greater_clear = 1'b1;
              state_next    = STATE_GREATER0_Y;
            end
          end
        end
      end

      STATE_GREATER0_Y: begin
        want            = 1'b1;
        request_valid   = tag_room;
        request_context = CONTEXT_GREATER0;
        request_element = ELEMENT_GREATER0_Y;
        if (request_valid && request_ready) state_next = STATE_GREATER1_X;
      end

      STATE_GREATER1_X: begin
        if (greater_known[0]) begin
          if (greater_value[0]) begin
            want            = 1'b1;
            request_valid   = tag_room;
            request_context = CONTEXT_GREATER1;
            request_element = ELEMENT_GREATER1_X;
            if (request_valid && request_ready) state_next = STATE_GREATER1_Y;
          end else begin
            state_next = STATE_GREATER1_Y;
          end
        end
      end

      STATE_GREATER1_Y: begin
        if (greater_known[1]) begin
          if (greater_value[1]) begin
            want            = 1'b1;
            request_valid   = tag_room;
            request_context = CONTEXT_GREATER1;
            request_element = ELEMENT_GREATER1_Y;
            if (request_valid && request_ready) state_next = STATE_TAIL_X;
          end else begin
            state_next = STATE_TAIL_X;
          end
        end
      end

      STATE_TAIL_X: begin
        if (!greater_value[0]) begin
          state_next = STATE_TAIL_Y;
        end else if (greater_known[2]) begin
          want          = 1'b1;
          request_valid = tag_room;
          request_kind  = `JK_BIN_BYPASS;
          if (greater_value[2]) begin
            request_element      = ELEMENT_PREFIX;
            request_await        = 1'b1;
            request_first_prefix = 1'b1;
            if (request_valid && request_ready) begin
              prefix_count_next = 5'd1;
              state_next        = STATE_PREFIX_X;
            end
          end else begin
            request_element = ELEMENT_SIGN_X;
            request_unit    = 1'b1;
            if (request_valid && request_ready) state_next = STATE_TAIL_Y;
          end
        end
      end

      STATE_PREFIX_X, STATE_PREFIX_Y: begin
        if (value_known) begin
          if (value && (prefix_count_reg == PREFIX_LIMIT)) begin
            state_next = STATE_HALT;
          end else if (value) begin
            want            = 1'b1;
            request_valid   = tag_room;
            request_kind    = `JK_BIN_BYPASS;
            request_element = ELEMENT_PREFIX;
            request_await   = 1'b1;
            if (request_valid && request_ready) prefix_count_next = prefix_count_reg + 5'd1;
          end else begin
            run_begin = 1'b1;
          end
        end
      end

      STATE_SIGN_X: begin
        want            = 1'b1;
        request_valid   = tag_room;
        request_kind    = `JK_BIN_BYPASS;
        request_element = ELEMENT_SIGN_X;
        if (request_valid && request_ready) state_next = STATE_TAIL_Y;
      end

      STATE_TAIL_Y: begin
        if (!greater_value[1]) begin
          want               = 1'b1;
          request_valid      = tag_room;
          request_context    = CONTEXT_MVP;
          request_element    = ELEMENT_MVP;
          request_final_zero = 1'b1;
          request_final_one  = 1'b1;
          if (request_valid && request_ready) state_next = STATE_CU_END;
        end else if (greater_known[3]) begin
          want          = 1'b1;
          request_valid = tag_room;
          request_kind  = `JK_BIN_BYPASS;
          if (greater_value[3]) begin
            request_element      = ELEMENT_PREFIX;
            request_await        = 1'b1;
            request_first_prefix = 1'b1;
            if (request_valid && request_ready) begin
              prefix_count_next = 5'd1;
              state_next        = STATE_PREFIX_Y;
            end
          end else begin
            request_element = ELEMENT_SIGN_Y;
            request_unit    = 1'b1;
            if (request_valid && request_ready) state_next = STATE_MVP;
          end
        end
      end

      STATE_SIGN_Y: begin
        want            = 1'b1;
        request_valid   = tag_room;
        request_kind    = `JK_BIN_BYPASS;
        request_element = ELEMENT_SIGN_Y;
        if (request_valid && request_ready) state_next = STATE_MVP;
      end

      STATE_MVP: begin
        want               = 1'b1;
        request_valid      = tag_room;
        request_context    = CONTEXT_MVP;
        request_element    = ELEMENT_MVP;
        request_final_zero = 1'b1;
        request_final_one  = 1'b1;
        if (request_valid && request_ready) state_next = STATE_CU_END;
      end

      STATE_MPM_FLAG: begin
        if (value_known) begin
          if (value) begin
            want            = 1'b1;
            request_valid   = tag_room;
            request_kind    = `JK_BIN_BYPASS;
            request_element = ELEMENT_MPM_INDEX;
            request_await   = 1'b1;
            if (request_valid && request_ready) state_next = STATE_MPM_INDEX;
          end else begin
            run_begin = 1'b1;
          end
        end
      end

      STATE_MPM_INDEX: begin
        if (value_known) begin
          want          = 1'b1;
          request_valid = tag_room;
          if (value) begin
            request_kind    = `JK_BIN_BYPASS;
            request_element = ELEMENT_MPM_INDEX;
            if (request_valid && request_ready) state_next = STATE_CHROMA;
          end else begin
            request_context    = CONTEXT_CHROMA;
            request_element    = ELEMENT_CHROMA_FIRST;
            request_await      = 1'b1;
            request_final_zero = 1'b1;
            if (request_valid && request_ready) state_next = STATE_CHROMA_FIRST;
          end
        end
      end

      STATE_CHROMA: begin
        want               = 1'b1;
        request_valid      = tag_room;
        request_context    = CONTEXT_CHROMA;
        request_element    = ELEMENT_CHROMA_FIRST;
        request_await      = 1'b1;
        request_final_zero = 1'b1;
        if (request_valid && request_ready) state_next = STATE_CHROMA_FIRST;
      end

      STATE_CHROMA_FIRST: begin
        if (value_known) begin
          if (value) begin
            run_begin = 1'b1;
          end else begin
            unit_end = 1'b1;
          end
        end
      end

      STATE_RUN: begin
        run_begin = 1'b1;
      end

      STATE_CTU_END: begin
        if (!in_flight) begin
          ctu_end     = 1'b1;
          push_marker = 1'b1;
          if (!last_ctu) begin
            report_ctu = 1'b1;
            state_next = STATE_CTU_OPEN;
          end else if (length_zero_reg) begin
            report_ctu = 1'b1;
            finish     = 1'b1;
          end else begin
            state_next = STATE_TERMINATE;
          end
        end
      end

      STATE_TERMINATE: begin
        want            = 1'b1;
        request_valid   = tag_room;
        request_kind    = `JK_BIN_TERMINATE;
        request_element = ELEMENT_TERMINATE;
        request_await   = 1'b1;
        if (request_valid && request_ready) state_next = STATE_TERMINATE_WAIT;
      end

      STATE_TERMINATE_WAIT: begin
        if (await_now && !result_error) begin
          report_ctu = 1'b1;
          finish     = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // Fixed bypass run: the first chunk goes out in the cycle it is known
    if (run_begin) begin
      want               = 1'b1;
      request_valid      = tag_room && (run_chunk != 3'd0);
      request_kind       = `JK_BIN_BYPASS;
      request_count      = run_chunk;
      request_element    = run_element;
      request_last_chunk = run_last;
      request_final_zero = run_last && (run_element == ELEMENT_CHROMA_MODE);
      request_final_one  = request_final_zero;
      state_next         = STATE_RUN;
      if (request_valid && request_ready && run_last) state_next = run_return;
    end

    // CU end: the next CU of the CTU starts now when its descriptor is there
    if (unit_end || (state_next == STATE_CU_END)) begin
      if (unit_reg[`JK_CU_DESC_LAST]) begin
        state_next = STATE_CTU_END;
      end else begin
        state_next = STATE_CU_START;
        if (unit_end && start_possible) start_cu = 1'b1;
      end
    end

    if (start_cu) begin
      want               = cap_open || (state_reg == STATE_CU_START);
      request_valid      = cap_open;
      request_context    = start_context;
      request_element    = start_element;
      request_first      = 1'b1;
      request_await      = 1'b1;
      request_final_zero = start_skip;
      if (request_valid && request_ready) begin
        merge_count_next = 2'd1;
        state_next       = start_state;
      end else begin
        state_next = STATE_CU_START;
      end
    end

    // Every request but the initialization counts toward the cap
    if (request_kind != `JK_BIN_INIT && !cap_open) begin
      request_valid = 1'b0;
    end

    cap_raise = want && !cap_open && !in_flight;

    if (cap_raise || finish) begin
      state_next = STATE_DONE;
    end

    if (stop_now) begin
      request_valid = 1'b0;
      ctu_open      = 1'b0;
      ctu_end       = 1'b0;
      push_marker   = 1'b0;
      report_ctu    = 1'b0;
      cap_raise     = 1'b0;
      state_next    = STATE_DONE;
    end

    if (slice_start) begin
      state_next = STATE_INIT;
    end
  end

  wire start_taken = start_cu && request_fire;

  always @(*) begin
    request_tag = {TAG_W{1'b0}};
    request_tag[TAG_ELEMENT_MSB:TAG_ELEMENT_LSB] = request_element;
    request_tag[TAG_AWAIT] = request_await;
    request_tag[TAG_FIRST] = request_first;
    request_tag[TAG_FINAL_ZERO] = request_final_zero;
    request_tag[TAG_FINAL_ONE] = request_final_one;
    request_tag[TAG_LAST_CHUNK] = request_last_chunk;
    request_tag[TAG_UNIT] = request_unit;
    request_tag[TAG_FIRST_PREFIX] = request_first_prefix;
  end

  // ===========================================================================
  // Result side
  // ===========================================================================
  // The first result of a CU comes before the CU after it can start, so
  // the issue side still holds its descriptor
  wire [`JK_CU_DESC_INTRA:0] head_unit = unit_reg[`JK_CU_DESC_INTRA:0];
  wire [3:0] chunk_mask = ~(4'b1111 << result_count);
  wire [3:0] chunk_bits = result_values & chunk_mask;
  wire [15:0] magnitude_shifted = (magnitude_reg << result_count) | {12'd0, chunk_bits};
  wire [15:0] sign_magnitude = head_tag[TAG_UNIT] ? 16'd1 : magnitude_reg;
  wire [15:0] signed_mvd = result_bin ? (~sign_magnitude + 16'd1) : sign_magnitude;
  wire [4:0] prefix_ones = head_tag[TAG_FIRST_PREFIX] ? 5'd0 : ones_reg;

  reg [`JK_RECORD_W-1:0] record_next;
  reg syntax_error;
  reg record_push;
  always @(*) begin
    record_next  = record_reg;
    syntax_error = 1'b0;
    record_push  = 1'b0;
    if (head_tag[TAG_FIRST]) begin
      record_next = {`JK_RECORD_W{1'b0}};
      record_next[`JK_RECORD_TYPE_MSB:`JK_RECORD_TYPE_LSB] = `JK_RECORD_CU;
      record_next[`JK_CU_X_MSB:`JK_CU_X_LSB] = head_unit[`JK_CU_DESC_X_MSB:`JK_CU_DESC_X_LSB];
      record_next[`JK_CU_Y_MSB:`JK_CU_Y_LSB] = head_unit[`JK_CU_DESC_Y_MSB:`JK_CU_DESC_Y_LSB];
      record_next[`JK_CU_SIZE_MSB:`JK_CU_SIZE_LSB] =
          head_unit[`JK_CU_DESC_SIZE_MSB:`JK_CU_DESC_SIZE_LSB];
      record_next[`JK_CU_SKIP] = head_unit[`JK_CU_DESC_SKIP];
      record_next[`JK_CU_INTRA] = head_unit[`JK_CU_DESC_INTRA];
      record_next[`JK_CU_MERGE] = head_unit[`JK_CU_DESC_SKIP];
    end
    case (head_element)
      ELEMENT_MERGE_FLAG: record_next[`JK_CU_MERGE] = result_bin;
      ELEMENT_MERGE_INDEX: begin
        record_next[`JK_CU_MERGE_INDEX_MSB:`JK_CU_MERGE_INDEX_LSB] =
            record_next[`JK_CU_MERGE_INDEX_MSB:`JK_CU_MERGE_INDEX_LSB] + {2'd0, result_bin};
      end
      ELEMENT_PREFIX: syntax_error = result_bin && (prefix_ones == PREFIX_LIMIT - 5'd1);
      ELEMENT_SUFFIX: begin
        syntax_error = head_tag[TAG_LAST_CHUNK] && (ones_reg >= PREFIX_TOO_LARGE);
      end
      ELEMENT_SIGN_X: record_next[`JK_CU_MVD_X_MSB:`JK_CU_MVD_X_LSB] = signed_mvd;
      ELEMENT_SIGN_Y: record_next[`JK_CU_MVD_Y_MSB:`JK_CU_MVD_Y_LSB] = signed_mvd;
      ELEMENT_MVP: record_next[`JK_CU_MVP] = result_bin;
      ELEMENT_MPM_FLAG: record_next[`JK_CU_MPM] = result_bin;
      ELEMENT_MPM_INDEX: begin
        record_next[`JK_CU_MPM_INDEX_MSB:`JK_CU_MPM_INDEX_LSB] =
            record_next[`JK_CU_MPM_INDEX_MSB:`JK_CU_MPM_INDEX_LSB] + {1'd0, result_bin};
      end
      ELEMENT_REM_MODE: begin
        record_next[`JK_CU_REM_MODE_MSB:`JK_CU_REM_MODE_LSB] =
            (record_next[`JK_CU_REM_MODE_MSB:`JK_CU_REM_MODE_LSB] << result_count) |
            {1'b0, chunk_bits};
      end
      ELEMENT_CHROMA_FIRST: begin
        if (!result_bin) record_next[`JK_CU_CHROMA_MODE_MSB:`JK_CU_CHROMA_MODE_LSB] = 3'd4;
      end
      ELEMENT_CHROMA_MODE: begin
        record_next[`JK_CU_CHROMA_MODE_MSB:`JK_CU_CHROMA_MODE_LSB] =
            (record_next[`JK_CU_CHROMA_MODE_MSB:`JK_CU_CHROMA_MODE_LSB] << result_count) |
            chunk_bits[2:0];
      end
      default: begin
      end
    endcase
    record_push = result_bin ? head_tag[TAG_FINAL_ONE] : head_tag[TAG_FINAL_ZERO];
  end

  wire result_taken = result_good && active && !stop_now;
  assign result_fault = result_pop && active && !stop_now && (result_error || syntax_error);
  wire record_store = result_taken && !syntax_error;

  always @(posedge clk) begin
    if (record_store) begin
      record_reg <= record_next;
    end
  end

  always @(posedge clk) begin
    if (record_store && (head_element == ELEMENT_PREFIX)) begin
      ones_reg      <= prefix_ones + {4'd0, result_bin};
      magnitude_reg <= 16'd1;
    end else if (record_store && (head_element == ELEMENT_SUFFIX)) begin
      magnitude_reg <= magnitude_shifted;
    end
  end

  // ===========================================================================
  // Issue-side registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (result_fault) begin
      state_reg <= slice_start ? STATE_INIT : STATE_DONE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (start_taken) begin
      unit_reg <= s_cu_data;
    end
    merge_count_reg  <= merge_count_next;
    prefix_count_reg <= prefix_count_next;
    if (run_begin) begin
      run_left_reg    <= request_fire ? run_after : run_source;
      run_element_reg <= run_element;
      run_return_reg  <= run_return;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      await_pending_reg <= 1'b0;
    end else if (request_fire && request_await) begin
      await_pending_reg <= 1'b1;
    end else if (await_now) begin
      await_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (await_now) begin
      await_value_reg <= result_bin;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start || greater_clear) begin
      greater_known_reg <= 4'd0;
    end else begin
      greater_known_reg <= greater_known_reg | (greater_now & {4{!result_error}});
    end
  end

  always @(posedge clk) begin
    greater_value_reg <= greater_value;
  end

  // ===========================================================================
  // Slice registers
  // ===========================================================================
  always @(posedge clk) begin
    if (slice_start) begin
      length_zero_reg <= bits_length_zero;
    end
  end

  // ===========================================================================
  // Records: CTU record, CU records and the end marker
  // ===========================================================================
  wire [`JK_RECORD_W-1:0] ctu_record = {
    `JK_RECORD_CTU, row_reg, column_reg, {(`JK_CTU_COLUMN_LSB) {1'b0}}
  };

  wire unit_push = record_store && record_push;
  wire record_push_valid = unit_push || ctu_open || push_marker;
  wire [`JK_RECORD_W:0] record_push_data = unit_push ? {1'b0, record_next} :
      ctu_open ? {1'b0, ctu_record} : {1'b1, {`JK_RECORD_W{1'b0}}};
  /* verilator lint_off UNUSEDSIGNAL */
  // Space is reserved ahead of every push; the bound checker watches s_ready
  wire record_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`JK_RECORD_W:0] record_pop_data;
  wire [RECORD_COUNT_W-1:0] record_fifo_count;

  jk_fifo #(
      .WIDTH(`JK_RECORD_W + 1),
      .DEPTH(RECORD_FIFO_DEPTH)
  ) record_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(record_push_valid),
      .s_ready(record_push_ready),
      .s_data (record_push_data),
      .m_valid(m_record_valid),
      .m_ready(m_record_ready),
      .m_data (record_pop_data),
      .count  (record_fifo_count)
  );

  assign m_record_data = record_pop_data[`JK_RECORD_W-1:0];
  assign m_record_end  = record_pop_data[`JK_RECORD_W];

  // Space for the CTU record is taken when the CTU opens, and for the CU
  // record and any end marker when the CU starts
  wire record_pop = m_record_valid && m_record_ready;
  wire [RECORD_COUNT_W-1:0] record_taken = ctu_open ? 4'd1 : start_taken ? start_need : 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_credit_reg <= RECORD_CREDITS;
    end else if (slice_start) begin
      record_credit_reg <= RECORD_CREDITS - record_fifo_count +
          {{(RECORD_COUNT_W - 1) {1'b0}}, record_pop};
    end else begin
      record_credit_reg <= record_credit_reg - record_taken +
          {{(RECORD_COUNT_W - 1) {1'b0}}, record_pop};
    end
  end

  // ===========================================================================
  // Reports
  // ===========================================================================
  assign raise = result_fault || cap_raise;
  assign raise_status = !result_fault ? `JK_STATUS_BINCAP :
      result_error ? result_status : `JK_STATUS_SYNTAX;

  // A stopped partition takes and drops its descriptors
  assign s_cu_ready = (state_reg == STATE_DONE) || start_taken;
  assign slice_done = (state_reg == STATE_DONE) &&
      (record_fifo_count == {RECORD_COUNT_W{1'b0}}) &&
      reports_quiet;

endmodule

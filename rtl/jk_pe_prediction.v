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
    output wire [                    5:0] bits_consume,
    // Decoder state read-out and restore
    input  wire                           decoder_settle,
    output wire [                    8:0] decoder_range,
    output wire [                    8:0] decoder_offset,
    input  wire                           decoder_restore_valid,
    input  wire [                    8:0] decoder_restore_range,
    input  wire [                    8:0] decoder_restore_offset
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd1;

  localparam RECORD_FIFO_DEPTH = 8;
  localparam RECORD_COUNT_W = 4;
  localparam [RECORD_COUNT_W-1:0] RECORD_CREDITS = RECORD_FIFO_DEPTH;

  // Prefix that makes |mvd| pass 32767
  localparam [4:0] PREFIX_TOO_LARGE = 5'd14;

  localparam ELEMENT_W = 5;
  localparam TAG_W = ELEMENT_W + 7;
  /* verilator lint_off UNUSEDPARAM */
  // The result side acts on only some of the elements
  `include "jk_pe_prediction_tags.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Result side: the record being built and the motion vector magnitude
  reg  [       `JK_RECORD_W-1:0] record_reg;
  reg  [                   15:0] magnitude_reg;
  reg  [                    4:0] ones_reg;

  // Record space
  reg  [     RECORD_COUNT_W-1:0] record_credit_reg;

  // ===========================================================================
  // Front end
  // ===========================================================================
  wire                           request_valid;
  wire [     `JK_BIN_KIND_W-1:0] request_kind;
  wire [`JK_CONTEXT_INDEX_W-1:0] request_context;
  wire [                    2:0] request_count;
  wire [              TAG_W-1:0] request_tag;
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

  wire                           ctu_open;
  wire                           ctu_end;
  wire                           report_ctu;
  wire                           cap_raise;
  wire                           push_marker;
  wire                           result_fault;
  wire                           raise;
  wire [       `JK_STATUS_W-1:0] raise_status;

  jk_pe_front #(
      .PARTITION      (PARTITION),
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
      .allowed               (allowed),
      .ctu_advance           (ctu_end && !last_ctu),
      .cap_reload            (ctu_open),
      .row                   (row_reg),
      .column                (column_reg),
      .last_ctu              (last_ctu),
      .cap_headroom          (cap_headroom),
      .s_bin_valid           (request_valid),
      .s_bin_ready           (request_ready),
      .s_bin_kind            (request_kind),
      .s_bin_context         (request_context),
      .s_bin_count           (request_count),
      .s_bin_tag             (request_tag),
      .tag_room              (tag_room),
      .m_bin_valid           (result_pop),
      .m_bin_values          (result_values),
      .m_bin_count           (result_count),
      .m_bin_error           (result_error),
      .m_bin_status          (result_status),
      .m_bin_tag             (head_tag),
      .in_flight             (in_flight),
      .decoder_stopped       (decoder_stopped),
      .report_ctu            (report_ctu && !result_fault),
      .raise                 (raise),
      .raise_status          (raise_status),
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

  wire                       result_bin = result_values[0];
  wire                       result_good = result_pop && !result_error;
  wire [      ELEMENT_W-1:0] head_element = head_tag[TAG_ELEMENT_MSB:TAG_ELEMENT_LSB];

  // ===========================================================================
  // Request issue
  // ===========================================================================
  wire                       start_taken;
  wire [ RECORD_COUNT_W-1:0] start_need;
  // The first result of a CU comes before the CU after it can start, so
  // the issue side still holds its descriptor
  wire [`JK_CU_DESC_INTRA:0] head_unit;
  wire                       active;
  wire                       stop_now;
  wire                       done;

  jk_pe_prediction_issue #(
      .RECORD_COUNT_W(RECORD_COUNT_W),
      .ELEMENT_W     (ELEMENT_W),
      .TAG_W         (TAG_W)
  ) issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_start     (slice_start),
      .bits_length_zero(bits_length_zero),
      .allowed         (allowed),
      .last_ctu        (last_ctu),
      .in_flight       (in_flight),
      .cap_headroom    (cap_headroom),
      .tag_room        (tag_room),
      .s_cu_valid      (s_cu_valid),
      .s_cu_data       (s_cu_data),
      .record_credit   (record_credit_reg),
      .start_taken     (start_taken),
      .start_need      (start_need),
      .unit            (head_unit),
      .request_valid   (request_valid),
      .request_ready   (request_ready),
      .request_kind    (request_kind),
      .request_context (request_context),
      .request_count   (request_count),
      .request_tag     (request_tag),
      .result_pop      (result_pop),
      .result_bin      (result_bin),
      .result_error    (result_error),
      .result_await    (head_tag[TAG_AWAIT]),
      .head_element    (head_element),
      .result_fault    (result_fault),
      .ctu_open        (ctu_open),
      .ctu_end         (ctu_end),
      .push_marker     (push_marker),
      .report_ctu      (report_ctu),
      .cap_raise       (cap_raise),
      .active          (active),
      .stop_now        (stop_now),
      .done            (done)
  );

  // ===========================================================================
  // Result side
  // ===========================================================================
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
    if (!rst_n) begin
      ones_reg <= 5'd0;
    end else if (record_store && (head_element == ELEMENT_PREFIX)) begin
      ones_reg <= prefix_ones + {4'd0, result_bin};
    end
  end

  always @(posedge clk) begin
    if (record_store && (head_element == ELEMENT_PREFIX)) begin
      magnitude_reg <= 16'd1;
    end else if (record_store && (head_element == ELEMENT_SUFFIX)) begin
      magnitude_reg <= magnitude_shifted;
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

  // Pushes are registered before the FIFO, because the push decision comes
  // late from the result and would otherwise reach every FIFO entry and its
  // read register. The staged record already holds its reserved space.
  reg record_stage_valid_reg;
  reg [`JK_RECORD_W:0] record_stage_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_stage_valid_reg <= 1'b0;
    end else begin
      record_stage_valid_reg <= record_push_valid;
    end
  end

  always @(posedge clk) begin
    if (record_push_valid) begin
      record_stage_data_reg <= record_push_data;
    end
  end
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
      .s_valid(record_stage_valid_reg),
      .s_ready(record_push_ready),
      .s_data (record_stage_data_reg),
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
      record_credit_reg <= RECORD_CREDITS - record_fifo_count -
          {{(RECORD_COUNT_W - 1) {1'b0}}, record_stage_valid_reg} +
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
  assign s_cu_ready = done || start_taken;
  assign slice_done = done && (record_fifo_count == {RECORD_COUNT_W{1'b0}}) &&
      !record_stage_valid_reg && reports_quiet;

endmodule

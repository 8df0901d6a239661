// =============================================================================
// jk_pe_front.v
// Partition front end: decoder, tags, position and reports
// =============================================================================

`include "jk_defs.vh"

module jk_pe_front #(
    parameter [`JK_PARTITION_W-1:0] PARTITION       = 3'd0,
    parameter                       TAG_W           = 1,
    parameter                       STOP_REGISTERED = 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // Slice
    input  wire                           slice_start,
    input  wire [          `JK_ROW_W-1:0] slice_first_row,
    input  wire [                    3:0] slice_row_step,
    input  wire [                   13:0] slice_ctus,
    input  wire [                    7:0] frame_columns,
    input  wire [      `JK_BIN_CAP_W-1:0] bin_cap,
    // Stop point
    input  wire                           stop_valid,
    input  wire [          `JK_ROW_W-1:0] stop_row,
    input  wire [       `JK_COLUMN_W-1:0] stop_column,
    input  wire [    `JK_PARTITION_W-1:0] stop_rank,
    output wire                           allowed,
    // CTU position and bin cap
    input  wire                           ctu_advance,
    input  wire                           cap_reload,
    output wire [          `JK_ROW_W-1:0] row,
    output wire [       `JK_COLUMN_W-1:0] column,
    output wire                           last_ctu,
    output wire [                    2:0] cap_headroom,
    // Bin requests with their tags
    input  wire                           s_bin_valid,
    output wire                           s_bin_ready,
    input  wire [     `JK_BIN_KIND_W-1:0] s_bin_kind,
    input  wire [`JK_CONTEXT_INDEX_W-1:0] s_bin_context,
    input  wire [                    2:0] s_bin_count,
    input  wire [              TAG_W-1:0] s_bin_tag,
    output wire                           tag_room,
    // Results paired with their tags
    output wire                           m_bin_valid,
    output wire [                    3:0] m_bin_values,
    output wire [                    2:0] m_bin_count,
    output wire                           m_bin_error,
    output wire [       `JK_STATUS_W-1:0] m_bin_status,
    output wire [              TAG_W-1:0] m_bin_tag,
    output wire                           in_flight,
    output wire                           decoder_stopped,
    // Reports
    input  wire                           report_ctu,
    input  wire                           raise,
    input  wire [       `JK_STATUS_W-1:0] raise_status,
    output wire                           ctu_done_valid,
    output wire [          `JK_ROW_W-1:0] ctu_done_row,
    output wire [       `JK_COLUMN_W-1:0] ctu_done_column,
    output wire                           error_valid,
    output wire [       `JK_STATUS_W-1:0] error_status,
    output wire [          `JK_ROW_W-1:0] error_row,
    output wire [       `JK_COLUMN_W-1:0] error_column,
    output wire                           reports_quiet,
    output wire [                    2:0] bins_decoded,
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
  localparam TAG_DEPTH = 4;
  localparam TAG_ADDRESS_W = 2;
  localparam TAG_COUNT_W = 3;
  localparam [TAG_COUNT_W-1:0] TAG_FULL = TAG_DEPTH;

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Slice
  reg  [             13:0] ctus_left_reg;
  reg  [              7:0] columns_last_reg;
  reg  [              3:0] row_step_reg;
  reg  [`JK_BIN_CAP_W-1:0] bin_cap_reg;

  // CTU position and bin cap
  reg  [    `JK_ROW_W-1:0] row_reg;
  reg  [ `JK_COLUMN_W-1:0] column_reg;
  reg  [`JK_BIN_CAP_W-1:0] cap_left_reg;
  reg  [              2:0] cap_spent_reg;

  // Tags in flight
  reg  [        TAG_W-1:0] tag_queue_reg       [0:TAG_DEPTH-1];
  reg  [TAG_ADDRESS_W-1:0] tag_write_reg;
  reg  [TAG_ADDRESS_W-1:0] tag_read_reg;
  reg  [  TAG_COUNT_W-1:0] tag_count_reg;
  reg                      decoder_stopped_reg;

  // Reports
  reg                      ctu_done_valid_reg;
  reg  [    `JK_ROW_W-1:0] ctu_done_row_reg;
  reg  [ `JK_COLUMN_W-1:0] ctu_done_column_reg;
  reg                      error_valid_reg;
  reg  [ `JK_STATUS_W-1:0] error_status_reg;
  reg  [    `JK_ROW_W-1:0] error_row_reg;
  reg  [ `JK_COLUMN_W-1:0] error_column_reg;

  // ===========================================================================
  // Arithmetic decoder
  // ===========================================================================
  wire                     result_valid;
  wire [              3:0] result_values;
  wire [              2:0] result_count;
  wire                     result_error;
  wire [ `JK_STATUS_W-1:0] result_status;

  jk_ad decoder (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_bin_valid       (s_bin_valid),
      .s_bin_ready       (s_bin_ready),
      .s_bin_kind        (s_bin_kind),
      .s_bin_context     (s_bin_context),
      .s_bin_count       (s_bin_count),
      .m_bin_valid       (result_valid),
      .m_bin_values      (result_values),
      .m_bin_count       (result_count),
      .m_bin_error       (result_error),
      .m_bin_status      (result_status),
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
      .bits_consume      (bits_consume),
      .settle            (decoder_settle),
      .state_range       (decoder_range),
      .state_offset      (decoder_offset),
      .restore_valid     (decoder_restore_valid),
      .restore_range     (decoder_restore_range),
      .restore_offset    (decoder_restore_offset)
  );

  wire request_fire = s_bin_valid && s_bin_ready;
  wire last_column = {1'b0, column_reg} == columns_last_reg;

  // ===========================================================================
  // Result tags
  // ===========================================================================
  // Results come back in request order, so a queue of tags pairs each with
  // what it decodes. After a decoder error the requests behind it return
  // nothing, and their tags are dropped one per cycle.
  wire tag_present = tag_count_reg != {TAG_COUNT_W{1'b0}};
  wire result_tagged = result_valid && tag_present;
  wire tag_pop = tag_present && (result_valid || decoder_stopped_reg);

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      tag_count_reg <= {TAG_COUNT_W{1'b0}};
      tag_write_reg <= {TAG_ADDRESS_W{1'b0}};
      tag_read_reg  <= {TAG_ADDRESS_W{1'b0}};
    end else begin
      tag_count_reg <= tag_count_reg + {{(TAG_COUNT_W - 1) {1'b0}}, request_fire} -
          {{(TAG_COUNT_W - 1) {1'b0}}, tag_pop};
      tag_write_reg <= tag_write_reg + {{(TAG_ADDRESS_W - 1) {1'b0}}, request_fire};
      tag_read_reg <= tag_read_reg + {{(TAG_ADDRESS_W - 1) {1'b0}}, tag_pop};
    end
  end

  // The free entry takes the tag every cycle, so that the late request
  // handshake steers only the pointers
  always @(posedge clk) begin
    if (tag_room) begin
      tag_queue_reg[tag_write_reg] <= s_bin_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      decoder_stopped_reg <= 1'b0;
    end else if (result_tagged && result_error) begin
      decoder_stopped_reg <= 1'b1;
    end
  end

  assign tag_room        = tag_count_reg != TAG_FULL;
  assign in_flight       = tag_present;
  assign decoder_stopped = decoder_stopped_reg;

  assign m_bin_valid     = result_tagged;
  assign m_bin_values    = result_values;
  assign m_bin_count     = result_count;
  assign m_bin_error     = result_error;
  assign m_bin_status    = result_status;
  assign m_bin_tag       = tag_queue_reg[tag_read_reg];

  assign bins_decoded    = (result_tagged && !result_error) ? result_count : 3'd0;

  // ===========================================================================
  // Stop point
  // ===========================================================================
  function precedes;
    input [`JK_ROW_W-1:0] row_value;
    input [`JK_COLUMN_W-1:0] column_value;
    input [`JK_ROW_W-1:0] stop_row_value;
    input [`JK_COLUMN_W-1:0] stop_column_value;
    input [`JK_PARTITION_W-1:0] stop_rank_value;
    begin
      precedes = (row_value < stop_row_value) ||
          ((row_value == stop_row_value) && ((column_value < stop_column_value) ||
          ((column_value == stop_column_value) && (PARTITION < stop_rank_value))));
    end
  endfunction

  generate
    if (STOP_REGISTERED != 0) begin : g_stop_registered
      // The stop point is taken one cycle late, off the request and push
      // paths, and one more cycle of lag only lets work past the stop be
      // discarded. The compare is made with the position of the next cycle
      // and registered, which gives the compare of both registers.
      reg allowed_reg;

      wire [`JK_ROW_W-1:0] advanced_row = last_column ?
          row_reg + {{(`JK_ROW_W - 4) {1'b0}}, row_step_reg} : row_reg;
      wire [`JK_COLUMN_W-1:0] advanced_column = last_column ? {`JK_COLUMN_W{1'b0}} :
          column_reg + {{(`JK_COLUMN_W - 1) {1'b0}}, 1'b1};
      wire before_same = precedes(row_reg, column_reg, stop_row, stop_column, stop_rank);
      wire before_advanced = precedes(
          advanced_row, advanced_column, stop_row, stop_column, stop_rank
      );

      always @(posedge clk) begin
        if (!rst_n || slice_start) begin
          allowed_reg <= 1'b1;
        end else begin
          allowed_reg <= !stop_valid || (ctu_advance ? before_advanced : before_same);
        end
      end

      assign allowed = allowed_reg;
    end else begin : g_stop_direct
      assign allowed = !stop_valid || precedes(
          row_reg, column_reg, stop_row, stop_column, stop_rank
      );
    end
  endgenerate

  // ===========================================================================
  // CTU position
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      columns_last_reg <= 8'd0;
      row_step_reg     <= 4'd0;
      bin_cap_reg      <= {`JK_BIN_CAP_W{1'b0}};
    end else if (slice_start) begin
      columns_last_reg <= frame_columns - 8'd1;
      row_step_reg     <= slice_row_step;
      bin_cap_reg      <= bin_cap;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctus_left_reg <= 14'd0;
      row_reg       <= {`JK_ROW_W{1'b0}};
      column_reg    <= {`JK_COLUMN_W{1'b0}};
    end else if (slice_start) begin
      ctus_left_reg <= slice_ctus;
      row_reg       <= slice_first_row;
      column_reg    <= {`JK_COLUMN_W{1'b0}};
    end else if (ctu_advance) begin
      ctus_left_reg <= ctus_left_reg - 14'd1;
      if (last_column) begin
        column_reg <= {`JK_COLUMN_W{1'b0}};
        row_reg    <= row_reg + {{(`JK_ROW_W - 4) {1'b0}}, row_step_reg};
      end else begin
        column_reg <= column_reg + {{(`JK_COLUMN_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign row      = row_reg;
  assign column   = column_reg;
  assign last_ctu = ctus_left_reg == 14'd1;

  // ===========================================================================
  // Bin cap
  // ===========================================================================
  // The bins of a request come off the count one cycle late, which keeps the
  // wide subtract off the request path. The headroom saturates at seven.
  wire [2:0] request_bins = (s_bin_kind == `JK_BIN_INIT) ? 3'd0 :
      (s_bin_kind == `JK_BIN_BYPASS) ? s_bin_count : 3'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_left_reg  <= {`JK_BIN_CAP_W{1'b0}};
      cap_spent_reg <= 3'd0;
    end else if (slice_start) begin
      cap_left_reg  <= bin_cap;
      cap_spent_reg <= 3'd0;
    end else if (cap_reload) begin
      cap_left_reg  <= bin_cap_reg;
      cap_spent_reg <= 3'd0;
    end else begin
      cap_left_reg  <= cap_left_reg - {{(`JK_BIN_CAP_W - 3) {1'b0}}, cap_spent_reg};
      cap_spent_reg <= request_fire ? request_bins : 3'd0;
    end
  end

  wire cap_high = cap_left_reg[`JK_BIN_CAP_W-1:4] != {(`JK_BIN_CAP_W - 4) {1'b0}};
  wire [3:0] cap_low = cap_left_reg[3:0] - {1'b0, cap_spent_reg};
  assign cap_headroom = (cap_high || cap_low[3]) ? 3'd7 : cap_low[2:0];

  // ===========================================================================
  // Reports
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_done_valid_reg <= 1'b0;
      error_valid_reg    <= 1'b0;
    end else begin
      ctu_done_valid_reg <= report_ctu;
      error_valid_reg    <= raise;
    end
  end

  always @(posedge clk) begin
    if (report_ctu) begin
      ctu_done_row_reg    <= row_reg;
      ctu_done_column_reg <= column_reg;
    end
    if (raise) begin
      error_status_reg <= raise_status;
      error_row_reg    <= row_reg;
      error_column_reg <= column_reg;
    end
  end

  assign ctu_done_valid  = ctu_done_valid_reg;
  assign ctu_done_row    = ctu_done_row_reg;
  assign ctu_done_column = ctu_done_column_reg;
  assign error_valid     = error_valid_reg;
  assign error_status    = error_status_reg;
  assign error_row       = error_row_reg;
  assign error_column    = error_column_reg;
  assign reports_quiet   = !ctu_done_valid_reg && !error_valid_reg;

endmodule

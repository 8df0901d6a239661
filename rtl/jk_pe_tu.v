// =============================================================================
// jk_pe_tu.v
// Partitions 2 and 3 joined by their token FIFO
// =============================================================================

`include "jk_defs.vh"

module jk_pe_tu (
    input  wire                           clk,
    input  wire                           rst_n,
    // Partition 2: slice, stop point and reports
    input  wire                           transform_slice_start,
    input  wire [          `JK_ROW_W-1:0] transform_slice_first_row,
    input  wire [                    3:0] transform_slice_row_step,
    input  wire [                   13:0] transform_slice_ctus,
    input  wire [                    7:0] transform_frame_columns,
    input  wire [          `JK_ROW_W-1:0] transform_frame_rows,
    input  wire [                   10:0] transform_frame_width8,
    input  wire [                    9:0] transform_frame_height8,
    input  wire [      `JK_BIN_CAP_W-1:0] transform_bin_cap,
    input  wire                           transform_stop_valid,
    input  wire [          `JK_ROW_W-1:0] transform_stop_row,
    input  wire [       `JK_COLUMN_W-1:0] transform_stop_column,
    input  wire [    `JK_PARTITION_W-1:0] transform_stop_rank,
    output wire                           transform_ctu_done_valid,
    output wire [          `JK_ROW_W-1:0] transform_ctu_done_row,
    output wire [       `JK_COLUMN_W-1:0] transform_ctu_done_column,
    output wire                           transform_error_valid,
    output wire [       `JK_STATUS_W-1:0] transform_error_status,
    output wire [          `JK_ROW_W-1:0] transform_error_row,
    output wire [       `JK_COLUMN_W-1:0] transform_error_column,
    output wire                           transform_slice_done,
    output wire [                    2:0] transform_bins_decoded,
    // Partition 2: context bank and substream bits
    output wire                           transform_bank_read_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] transform_bank_read_address,
    input  wire [`JK_CONTEXT_STATE_W-1:0] transform_bank_read_data,
    output wire                           transform_bank_write_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] transform_bank_write_address,
    output wire [`JK_CONTEXT_STATE_W-1:0] transform_bank_write_data,
    input  wire [    `JK_WINDOW_BITS-1:0] transform_bits_window,
    input  wire [                    5:0] transform_bits_valid,
    input  wire [    `JK_WINDOW_BITS-1:0] transform_bits_past_end,
    input  wire [    `JK_WINDOW_BITS-1:0] transform_bits_poison_window,
    input  wire [    `JK_WINDOW_BITS-1:0] transform_bits_poison_read,
    input  wire                           transform_bits_length_zero,
    input  wire                           transform_bits_at_end,
    output wire [                    5:0] transform_bits_consume,
    input  wire                           transform_decoder_settle,
    output wire [                    8:0] transform_decoder_range,
    output wire [                    8:0] transform_decoder_offset,
    input  wire                           transform_decoder_restore_valid,
    input  wire [                    8:0] transform_decoder_restore_range,
    input  wire [                    8:0] transform_decoder_restore_offset,
    // Partition 3: slice, stop point and reports
    input  wire                           significance_slice_start,
    input  wire [          `JK_ROW_W-1:0] significance_slice_first_row,
    input  wire [                    3:0] significance_slice_row_step,
    input  wire [                   13:0] significance_slice_ctus,
    input  wire [                    7:0] significance_frame_columns,
    input  wire [          `JK_ROW_W-1:0] significance_frame_rows,
    input  wire [                   10:0] significance_frame_width8,
    input  wire [                    9:0] significance_frame_height8,
    input  wire [      `JK_BIN_CAP_W-1:0] significance_bin_cap,
    input  wire                           significance_stop_valid,
    input  wire [          `JK_ROW_W-1:0] significance_stop_row,
    input  wire [       `JK_COLUMN_W-1:0] significance_stop_column,
    input  wire [    `JK_PARTITION_W-1:0] significance_stop_rank,
    output wire                           significance_ctu_done_valid,
    output wire [          `JK_ROW_W-1:0] significance_ctu_done_row,
    output wire [       `JK_COLUMN_W-1:0] significance_ctu_done_column,
    output wire                           significance_error_valid,
    output wire [       `JK_STATUS_W-1:0] significance_error_status,
    output wire [          `JK_ROW_W-1:0] significance_error_row,
    output wire [       `JK_COLUMN_W-1:0] significance_error_column,
    output wire                           significance_slice_done,
    output wire [                    2:0] significance_bins_decoded,
    // Partition 3: context bank and substream bits
    output wire                           significance_bank_read_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] significance_bank_read_address,
    input  wire [`JK_CONTEXT_STATE_W-1:0] significance_bank_read_data,
    output wire                           significance_bank_write_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] significance_bank_write_address,
    output wire [`JK_CONTEXT_STATE_W-1:0] significance_bank_write_data,
    input  wire [    `JK_WINDOW_BITS-1:0] significance_bits_window,
    input  wire [                    5:0] significance_bits_valid,
    input  wire [    `JK_WINDOW_BITS-1:0] significance_bits_past_end,
    input  wire [    `JK_WINDOW_BITS-1:0] significance_bits_poison_window,
    input  wire [    `JK_WINDOW_BITS-1:0] significance_bits_poison_read,
    input  wire                           significance_bits_length_zero,
    input  wire                           significance_bits_at_end,
    output wire [                    5:0] significance_bits_consume,
    input  wire                           significance_decoder_settle,
    output wire [                    8:0] significance_decoder_range,
    output wire [                    8:0] significance_decoder_offset,
    input  wire                           significance_decoder_restore_valid,
    input  wire [                    8:0] significance_decoder_restore_range,
    input  wire [                    8:0] significance_decoder_restore_offset,
    // CU descriptors in, groups out
    input  wire                           s_cu_valid,
    output wire                           s_cu_ready,
    input  wire [      `JK_CU_DESC_W-1:0] s_cu_data,
    output wire                           m_token_valid,
    input  wire                           m_token_ready,
    output wire [        `JK_TOKEN_W-1:0] m_token_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam LINK_DEPTH = 8;
  localparam LINK_COUNT_W = 4;

  // ===========================================================================
  // Partition 2
  // ===========================================================================
  wire                   link_in_valid;
  wire                   link_in_ready;
  wire [`JK_TOKEN_W-1:0] link_in_data;

  jk_pe_transform transform (
      .clk(clk),
      .rst_n(rst_n),
      .slice_start(transform_slice_start),
      .slice_first_row(transform_slice_first_row),
      .slice_row_step(transform_slice_row_step),
      .slice_ctus(transform_slice_ctus),
      .frame_columns(transform_frame_columns),
      .frame_rows(transform_frame_rows),
      .frame_width8(transform_frame_width8),
      .frame_height8(transform_frame_height8),
      .bin_cap(transform_bin_cap),
      .stop_valid(transform_stop_valid),
      .stop_row(transform_stop_row),
      .stop_column(transform_stop_column),
      .stop_rank(transform_stop_rank),
      .ctu_done_valid(transform_ctu_done_valid),
      .ctu_done_row(transform_ctu_done_row),
      .ctu_done_column(transform_ctu_done_column),
      .error_valid(transform_error_valid),
      .error_status(transform_error_status),
      .error_row(transform_error_row),
      .error_column(transform_error_column),
      .slice_done(transform_slice_done),
      .bins_decoded(transform_bins_decoded),
      .s_cu_valid(s_cu_valid),
      .s_cu_ready(s_cu_ready),
      .s_cu_data(s_cu_data),
      .m_token_valid(link_in_valid),
      .m_token_ready(link_in_ready),
      .m_token_data(link_in_data),
      .bank_read_enable(transform_bank_read_enable),
      .bank_read_address(transform_bank_read_address),
      .bank_read_data(transform_bank_read_data),
      .bank_write_enable(transform_bank_write_enable),
      .bank_write_address(transform_bank_write_address),
      .bank_write_data(transform_bank_write_data),
      .bits_window(transform_bits_window),
      .bits_valid(transform_bits_valid),
      .bits_past_end(transform_bits_past_end),
      .bits_poison_window(transform_bits_poison_window),
      .bits_poison_read(transform_bits_poison_read),
      .bits_length_zero(transform_bits_length_zero),
      .bits_at_end(transform_bits_at_end),
      .bits_consume(transform_bits_consume),
      .decoder_settle(transform_decoder_settle),
      .decoder_range(transform_decoder_range),
      .decoder_offset(transform_decoder_offset),
      .decoder_restore_valid(transform_decoder_restore_valid),
      .decoder_restore_range(transform_decoder_restore_range),
      .decoder_restore_offset(transform_decoder_restore_offset)
  );

  // ===========================================================================
  // Token FIFO from partition 2 to partition 3
  // ===========================================================================
  wire                    link_out_valid;
  wire                    link_out_ready;
  wire [ `JK_TOKEN_W-1:0] link_out_data;
  wire [LINK_COUNT_W-1:0] link_count;

  jk_fifo #(
      .WIDTH(`JK_TOKEN_W),
      .DEPTH(LINK_DEPTH)
  ) link (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(link_in_valid),
      .s_ready(link_in_ready),
      .s_data (link_in_data),
      .m_valid(link_out_valid),
      .m_ready(link_out_ready),
      .m_data (link_out_data),
      .count  (link_count)
  );

  // ===========================================================================
  // Partition 3
  // ===========================================================================
  // Partition 3 is done only once the link holds nothing of the slice, so
  // the next slice never sees a stale token.
  wire significance_stopped;
  assign significance_slice_done = significance_stopped && (link_count == {LINK_COUNT_W{1'b0}});

  jk_pe_significance significance (
      .clk(clk),
      .rst_n(rst_n),
      .slice_start(significance_slice_start),
      .slice_first_row(significance_slice_first_row),
      .slice_row_step(significance_slice_row_step),
      .slice_ctus(significance_slice_ctus),
      .frame_columns(significance_frame_columns),
      .frame_rows(significance_frame_rows),
      .frame_width8(significance_frame_width8),
      .frame_height8(significance_frame_height8),
      .bin_cap(significance_bin_cap),
      .stop_valid(significance_stop_valid),
      .stop_row(significance_stop_row),
      .stop_column(significance_stop_column),
      .stop_rank(significance_stop_rank),
      .ctu_done_valid(significance_ctu_done_valid),
      .ctu_done_row(significance_ctu_done_row),
      .ctu_done_column(significance_ctu_done_column),
      .error_valid(significance_error_valid),
      .error_status(significance_error_status),
      .error_row(significance_error_row),
      .error_column(significance_error_column),
      .slice_done(significance_stopped),
      .bins_decoded(significance_bins_decoded),
      .s_token_valid(link_out_valid),
      .s_token_ready(link_out_ready),
      .s_token_data(link_out_data),
      .m_token_valid(m_token_valid),
      .m_token_ready(m_token_ready),
      .m_token_data(m_token_data),
      .bank_read_enable(significance_bank_read_enable),
      .bank_read_address(significance_bank_read_address),
      .bank_read_data(significance_bank_read_data),
      .bank_write_enable(significance_bank_write_enable),
      .bank_write_address(significance_bank_write_address),
      .bank_write_data(significance_bank_write_data),
      .bits_window(significance_bits_window),
      .bits_valid(significance_bits_valid),
      .bits_past_end(significance_bits_past_end),
      .bits_poison_window(significance_bits_poison_window),
      .bits_poison_read(significance_bits_poison_read),
      .bits_length_zero(significance_bits_length_zero),
      .bits_at_end(significance_bits_at_end),
      .bits_consume(significance_bits_consume),
      .decoder_settle(significance_decoder_settle),
      .decoder_range(significance_decoder_range),
      .decoder_offset(significance_decoder_offset),
      .decoder_restore_valid(significance_decoder_restore_valid),
      .decoder_restore_range(significance_decoder_restore_range),
      .decoder_restore_offset(significance_decoder_restore_offset)
  );

endmodule

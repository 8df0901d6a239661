// =============================================================================
// jk_se.v
// Slice engine with five partitions
// =============================================================================

`include "jk_defs.vh"

module jk_se #(
    parameter NUM_ENGINES = 8,
    parameter MAX_WIDTH   = 8192
) (
    input wire clk,
    input wire rst_n,

    // Slice control from the scheduler
    input wire                     start_valid,
    input wire [`JK_CHANNEL_W-1:0] start_channel,
    input wire [   `JK_ADDR_W-1:0] start_frame_address,
    input wire [             31:0] start_frame_length,
    input wire [              1:0] start_slices_log2,
    input wire [              2:0] start_slice_index,
    input wire [    `JK_ROW_W-1:0] start_rows,
    input wire [`JK_BIN_CAP_W-1:0] start_bin_cap,
    input wire [             31:0] start_region_bytes,
    input wire                     start_first,
    input wire [  NUM_ENGINES-1:0] start_gang_mask,
    input wire [              2:0] start_gang_base,
    input wire [             31:0] watchdog_limit,
    input wire                     start_resume,
    input wire [   `JK_ADDR_W-1:0] start_save_address,
    // The scheduler contract names this port; it is no C++ symbol here
    /* verilator lint_off SYMRSVDWORD */
    input wire                     abort,
    /* verilator lint_on SYMRSVDWORD */

    // Status to the scheduler
    output wire                    header_done,
    output wire                    header_error,
    output wire                    error_valid,
    output wire [`JK_STATUS_W-1:0] error_status,
    output wire [   `JK_ROW_W-1:0] error_row,
    output wire [`JK_COLUMN_W-1:0] error_column,
    output wire [             2:0] error_rank,
    output wire                    slice_done,
    output wire [            31:0] committed_bytes,
    output wire [            15:0] committed_ctus,
    output wire [             5:0] bins_decoded,
    output wire                    busy,
    output wire [            14:0] partition_bins,

    // Gang-wide progress
    output wire progress,
    input  wire gang_progress,

    // Suspension
    input  wire        suspend_request,
    input  wire        suspend_group_valid,
    input  wire [ 7:0] suspend_group,
    output wire        suspend_ready,
    output wire [34:0] remaining_bits,
    output wire        suspend_answer_valid,
    output wire        suspend_answer_take,
    output wire [ 7:0] suspend_answer_group,
    output wire        suspend_done,

    // Earliest error of the frame
    input wire                    frame_stop_valid,
    input wire [   `JK_ROW_W-1:0] frame_stop_row,
    input wire [`JK_COLUMN_W-1:0] frame_stop_column,
    input wire [             2:0] frame_stop_rank,

    // Record lane
    output wire                    m_lane_valid,
    input  wire                    m_lane_ready,
    output wire [`JK_RECORD_W-1:0] m_lane_data,
    output wire                    m_lane_end,
    output wire                    m_lane_save,
    output wire [            36:0] m_lane_address,
    output wire                    m_lane_seek,

    // Neighbor properties to the next engine
    output wire                    m_neighbor_valid,
    input  wire                    m_neighbor_ready,
    output wire [            63:0] m_neighbor_data,
    output wire [`JK_COLUMN_W-1:0] m_neighbor_column,
    output wire                    m_neighbor_row_end,

    // Neighbor properties from the previous engine
    input  wire                    s_neighbor_valid,
    output wire                    s_neighbor_ready,
    input  wire [            63:0] s_neighbor_data,
    input  wire [`JK_COLUMN_W-1:0] s_neighbor_column,
    input  wire                    s_neighbor_row_end,
    input  wire                    s_neighbor_to_line_buffer,

    // Header reads
    output wire                     m_header_read_valid,
    input  wire                     m_header_read_ready,
    output wire [   `JK_ADDR_W-1:0] m_header_read_address,
    output wire                     m_header_read_beats,
    output wire [`JK_CHANNEL_W-1:0] m_header_read_channel,

    // Context image reads
    output wire                     m_context_read_valid,
    input  wire                     m_context_read_ready,
    output wire [   `JK_ADDR_W-1:0] m_context_read_address,
    output wire                     m_context_read_beats,
    output wire [`JK_CHANNEL_W-1:0] m_context_read_channel,
    output wire [  NUM_ENGINES-1:0] m_context_read_mask,

    // Context image staging shared by the block
    output wire                                          image_request,
    input  wire                                          image_grant,
    input  wire [                       NUM_ENGINES-1:0] image_mask,
    input  wire [                   `JK_IMAGE_LANES-1:0] image_write_enable,
    input  wire [`JK_PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] image_write_index,
    input  wire [                `JK_IMAGE_FIELDS_W-1:0] image_write_fields,
    input  wire                                          image_written,

    // Substream reads, stream p in field p
    output wire [              `JK_PARTITIONS-1:0] m_stream_read_valid,
    input  wire [              `JK_PARTITIONS-1:0] m_stream_read_ready,
    output wire [   `JK_PARTITIONS*`JK_ADDR_W-1:0] m_stream_read_address,
    output wire [              `JK_PARTITIONS-1:0] m_stream_read_beats,
    output wire [`JK_PARTITIONS*`JK_CHANNEL_W-1:0] m_stream_read_channel,

    // Read return bus
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [    NUM_ENGINES-1:0] return_engine_mask,
    input wire [ `JK_AXI_DATA_W-1:0] return_data,
    input wire                       return_poison,
    input wire                       return_poison_window
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam PARTITIONS = `JK_PARTITIONS;
  localparam CU_FIFO_DEPTH = 256;
  localparam TOKEN_FIFO_DEPTH = 16;
  localparam PREDICTION_FIFO_DEPTH = 8;
  localparam LEVEL_FIFO_DEPTH = 16;
  localparam RECORD_ENTRY_W = `JK_RECORD_W + 1;

  // ===========================================================================
  // Engine index and the return bus
  // ===========================================================================
  // Slice s of a gang runs on engine gang_base + s
  reg [NUM_ENGINES-1:0] engine_select_reg;
  reg [NUM_ENGINES-1:0] gang_mask_reg;
  reg [`JK_CHANNEL_W-1:0] channel_reg;
  reg first_engine_reg;
  reg [2:0] slice_index_reg;
  reg [1:0] slices_log2_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      engine_select_reg <= {NUM_ENGINES{1'b0}};
      gang_mask_reg     <= {NUM_ENGINES{1'b0}};
      channel_reg       <= {`JK_CHANNEL_W{1'b0}};
      first_engine_reg  <= 1'b0;
      slice_index_reg   <= 3'd0;
      slices_log2_reg   <= 2'd0;
    end else if (start_valid) begin
      engine_select_reg <= {{(NUM_ENGINES - 1) {1'b0}}, 1'b1} << (start_gang_base + start_slice_index);
      gang_mask_reg <= start_gang_mask;
      channel_reg <= start_channel;
      first_engine_reg <= start_first;
      slice_index_reg <= start_slice_index;
      slices_log2_reg <= start_slices_log2;
    end
  end

  wire return_mine = |(return_engine_mask & engine_select_reg);
  wire image_mine = |(image_mask & engine_select_reg);

  // ===========================================================================
  // Partition reset
  // ===========================================================================
  // The partitions, their decoders and the FIFOs between them restart from
  // reset with every frame, so a request that a stopped slice left waiting
  // for bits never reaches the next slice
  reg  partition_reset_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      partition_reset_reg <= 1'b1;
    end else begin
      partition_reset_reg <= start_valid;
    end
  end

  wire partition_rst_n = rst_n && !partition_reset_reg;

  // ===========================================================================
  // Partition signals, partition p in field p
  // ===========================================================================
  wire [PARTITIONS-1:0] part_ctu_done_valid;
  wire [PARTITIONS*`JK_ROW_W-1:0] part_ctu_done_row;
  wire [PARTITIONS*`JK_COLUMN_W-1:0] part_ctu_done_column;
  wire [PARTITIONS-1:0] part_error_valid;
  wire [PARTITIONS*`JK_STATUS_W-1:0] part_error_status;
  wire [PARTITIONS*`JK_ROW_W-1:0] part_error_row;
  wire [PARTITIONS*`JK_COLUMN_W-1:0] part_error_column;
  wire [PARTITIONS-1:0] part_slice_done;
  wire [PARTITIONS*3-1:0] part_bins;

  wire [PARTITIONS-1:0] bank_read_enable;
  wire [PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] bank_read_address;
  wire [PARTITIONS*`JK_CONTEXT_STATE_W-1:0] bank_read_data;
  wire [PARTITIONS-1:0] bank_write_enable;
  wire [PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] bank_write_address;
  wire [PARTITIONS*`JK_CONTEXT_STATE_W-1:0] bank_write_data;

  // ===========================================================================
  // Preemption
  // ===========================================================================
  // Save and restore ports of the banks and the line buffer
  wire save_read_enable;
  wire [7:0] save_read_index;
  wire [29:0] save_read_data;
  wire restore_write_enable;
  wire [7:0] restore_write_index;
  wire [29:0] restore_write_data;
  wire line_read_enable;
  wire [6:0] line_read_index;
  wire [63:0] line_read_data;
  wire line_write_enable;
  wire [6:0] line_write_index;
  wire [63:0] line_write_data;
  wire line_row_loaded;
  wire line_row_end;

  wire [PARTITIONS*`JK_WINDOW_BITS-1:0] bits_window;
  wire [PARTITIONS*6-1:0] bits_valid;
  wire [PARTITIONS*`JK_WINDOW_BITS-1:0] bits_past_end;
  wire [PARTITIONS*`JK_WINDOW_BITS-1:0] bits_poison_window;
  wire [PARTITIONS*`JK_WINDOW_BITS-1:0] bits_poison_read;
  wire [PARTITIONS-1:0] bits_length_zero;
  wire [PARTITIONS-1:0] bits_at_end;
  wire [PARTITIONS*6-1:0] bits_consume;

  // ===========================================================================
  // Decoder and stream state, partition p in field p
  // ===========================================================================
  wire decoder_settle;
  wire [PARTITIONS*9-1:0] decoder_range;
  wire [PARTITIONS*9-1:0] decoder_offset;
  wire decoder_restore_valid;
  wire [PARTITIONS*9-1:0] decoder_restore_range;
  wire [PARTITIONS*9-1:0] decoder_restore_offset;
  wire [PARTITIONS*32-1:0] stream_bit_count;
  wire [34:0] stream_remaining_bits;
  wire stream_resume;
  wire stream_restore_valid;
  wire [PARTITIONS*32-1:0] stream_restore_bit_count;

  // ===========================================================================
  // Preemption signals
  // ===========================================================================
  wire tree_ctu_begin;
  wire start_hold;
  wire boundary_valid;
  wire [`JK_ROW_W-1:0] boundary_row;
  wire lane_end_hold;
  wire save_end;
  wire save_settle;
  wire watchdog_pause;
  wire save_start;
  wire save_finished;
  wire restore_start;
  wire restore_stop;
  wire restore_done;
  wire restore_ended;
  wire restore_error;
  wire restore_quiet;
  wire [7:0] resume_group;
  wire [31:0] resume_bytes;
  wire [15:0] resume_ctus;
  wire resuming;

  // ===========================================================================
  // Control
  // ===========================================================================
  wire bsfe_header_done;
  wire bsfe_header_error;
  wire [15:0] bsfe_width;
  wire [15:0] bsfe_height;
  wire [`JK_ADDR_W-1:0] bsfe_image_address;
  wire bsfe_reads_idle;
  wire bsfe_abort;

  wire load_start_issue;
  wire load_issuer;
  wire load_done;
  wire load_error;
  wire [`JK_STATUS_W-1:0] load_status;

  wire slice_start;
  wire slice_skip;
  wire slice_running;
  wire neighbor_keep;
  wire [`JK_ROW_W-1:0] slice_first_row;
  wire [3:0] slice_row_step;
  wire [`JK_ROW_W-1:0] slice_rows;
  wire [13:0] slice_ctus;
  wire [7:0] frame_columns;
  wire [`JK_ROW_W-1:0] frame_rows;
  wire [10:0] frame_width8;
  wire [9:0] frame_height8;
  wire [`JK_BIN_CAP_W-1:0] bin_cap;
  wire [31:0] region_bytes;

  wire stop_valid;
  wire [`JK_ROW_W-1:0] stop_row;
  wire [`JK_COLUMN_W-1:0] stop_column;
  wire [2:0] stop_rank;
  wire halt;

  wire budget_valid;
  wire [`JK_ROW_W-1:0] budget_row;
  wire [`JK_COLUMN_W-1:0] budget_column;
  wire commit_valid;
  wire [`JK_ROW_W-1:0] commit_row;
  wire [`JK_COLUMN_W-1:0] commit_column;
  wire [`JK_ROW_W-1:0] current_row;
  wire [`JK_COLUMN_W-1:0] current_column;
  wire ctu_start_allowed;
  wire commit_start_allowed;
  wire assembler_done;
  wire assembler_progress;
  wire neighbor_done;
  wire neighbor_progress;
  wire partition_fifos_empty;

  wire engine_progress = (part_bins != {(PARTITIONS * 3) {1'b0}}) || (|part_ctu_done_valid) ||
      assembler_progress || neighbor_progress || (return_valid && return_mine);

  // Registered before it crosses the engine array to the gang
  reg progress_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      progress_reg <= 1'b0;
    end else begin
      progress_reg <= engine_progress;
    end
  end

  assign progress = progress_reg;

  jk_se_control control (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start_valid           (start_valid),
      .start_slices_log2     (start_slices_log2),
      .start_slice_index     (start_slice_index),
      .start_rows            (start_rows),
      .start_bin_cap         (start_bin_cap),
      .start_region_bytes    (start_region_bytes),
      .start_first           (start_first),
      .watchdog_limit        (watchdog_limit),
      .start_resume          (start_resume),
      .abort                 (abort),
      .frame_stop_valid      (frame_stop_valid),
      .frame_stop_row        (frame_stop_row),
      .frame_stop_column     (frame_stop_column),
      .frame_stop_rank       (frame_stop_rank),
      .bsfe_header_done      (bsfe_header_done),
      .bsfe_header_error     (bsfe_header_error),
      .bsfe_width            (bsfe_width),
      .bsfe_height           (bsfe_height),
      .bsfe_reads_idle       (bsfe_reads_idle),
      .bsfe_abort            (bsfe_abort),
      .load_start_issue      (load_start_issue),
      .load_issuer           (load_issuer),
      .load_done             (load_done),
      .load_error            (load_error),
      .load_status           (load_status),
      .slice_start           (slice_start),
      .slice_skip            (slice_skip),
      .slice_running         (slice_running),
      .neighbor_keep         (neighbor_keep),
      .slice_first_row       (slice_first_row),
      .slice_row_step        (slice_row_step),
      .slice_rows            (slice_rows),
      .slice_ctus            (slice_ctus),
      .frame_columns         (frame_columns),
      .frame_rows            (frame_rows),
      .frame_width8          (frame_width8),
      .frame_height8         (frame_height8),
      .bin_cap               (bin_cap),
      .region_bytes          (region_bytes),
      .partition_error_valid (part_error_valid),
      .partition_error_status(part_error_status),
      .partition_error_row   (part_error_row),
      .partition_error_column(part_error_column),
      .partition_slice_done  (part_slice_done),
      .partition_fifos_empty (partition_fifos_empty),
      .budget_valid          (budget_valid),
      .budget_row            (budget_row),
      .budget_column         (budget_column),
      .current_row           (current_row),
      .current_column        (current_column),
      .assembler_done        (assembler_done),
      .neighbor_done         (neighbor_done),
      .progress              (engine_progress),
      .gang_progress         (gang_progress),
      .boundary_valid        (boundary_valid),
      .boundary_row          (boundary_row),
      .watchdog_pause        (watchdog_pause),
      .save_start            (save_start),
      .save_finished         (save_finished),
      .restore_start         (restore_start),
      .restore_stop          (restore_stop),
      .restore_done          (restore_done),
      .restore_ended         (restore_ended),
      .restore_error         (restore_error),
      .restore_quiet         (restore_quiet),
      .resume_group          (resume_group[`JK_ROW_W-1:0]),
      .resuming              (resuming),
      .stop_valid            (stop_valid),
      .stop_row              (stop_row),
      .stop_column           (stop_column),
      .stop_rank             (stop_rank),
      .halt                  (halt),
      .header_done           (header_done),
      .header_error          (header_error),
      .error_valid           (error_valid),
      .error_status          (error_status),
      .error_row             (error_row),
      .error_column          (error_column),
      .error_rank            (error_rank),
      .slice_done            (slice_done),
      .busy                  (busy)
  );

  // ===========================================================================
  // Header reader and substream prefetch
  // ===========================================================================
  jk_bsfe #(
      .MAX_WIDTH(MAX_WIDTH)
  ) bsfe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start                   (start_valid),
      .frame_address           (start_frame_address),
      .frame_length            (start_frame_length),
      .channel                 (start_channel),
      .slice_index             (start_slice_index),
      .slices_log2             (start_slices_log2),
      .rows                    (start_rows),
      .first                   (start_first),
      .abort                   (bsfe_abort),
      .header_done             (bsfe_header_done),
      .header_error            (bsfe_header_error),
      .width                   (bsfe_width),
      .height                  (bsfe_height),
      .image_address           (bsfe_image_address),
      .reads_idle              (bsfe_reads_idle),
      .m_header_read_valid     (m_header_read_valid),
      .m_header_read_ready     (m_header_read_ready),
      .m_header_read_address   (m_header_read_address),
      .m_header_read_beats     (m_header_read_beats),
      .m_header_read_channel   (m_header_read_channel),
      .m_stream_read_valid     (m_stream_read_valid),
      .m_stream_read_ready     (m_stream_read_ready),
      .m_stream_read_address   (m_stream_read_address),
      .m_stream_read_beats     (m_stream_read_beats),
      .m_stream_read_channel   (m_stream_read_channel),
      .return_valid            (return_valid),
      .return_kind             (return_kind),
      .return_mine             (return_mine),
      .return_data             (return_data),
      .return_poison           (return_poison),
      .return_poison_window    (return_poison_window),
      .bits_window             (bits_window),
      .bits_valid              (bits_valid),
      .bits_past_end           (bits_past_end),
      .bits_poison_window      (bits_poison_window),
      .bits_poison_read        (bits_poison_read),
      .bits_length_zero        (bits_length_zero),
      .bits_at_end             (bits_at_end),
      .bits_consume            (bits_consume),
      .stream_resume           (stream_resume),
      .stream_restore_valid    (stream_restore_valid),
      .stream_restore_bit_count(stream_restore_bit_count),
      .stream_bit_count        (stream_bit_count),
      .stream_remaining_bits   (stream_remaining_bits)
  );

  // ===========================================================================
  // Context banks and image loader
  // ===========================================================================
  // Engines other than the first clear their load status at the frame start
  // and load with the gang's image beats; the first engine issues once its
  // header is checked
  wire load_start = (start_valid && !start_first) || load_start_issue;
  wire image_read_valid;
  wire [`JK_ADDR_W-1:0] image_read_address;
  wire image_read_beats;
  wire [`JK_CHANNEL_W-1:0] image_read_channel;
  wire [NUM_ENGINES-1:0] image_read_mask;
  wire load_issue = start_valid ? start_first : load_issuer;

  jk_ctx #(
      .NUM_ENGINES(NUM_ENGINES)
  ) ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .load_start          (load_start),
      .load_issue          (load_issue),
      .load_address        (bsfe_image_address),
      .load_channel        (channel_reg),
      .load_mask           (gang_mask_reg),
      .load_done           (load_done),
      .load_error          (load_error),
      .load_status         (load_status),
      .image_request       (image_request),
      .image_grant         (image_grant),
      .m_read_valid        (image_read_valid),
      .m_read_ready        (m_context_read_ready),
      .m_read_address      (image_read_address),
      .m_read_beats        (image_read_beats),
      .m_read_channel      (image_read_channel),
      .m_read_mask         (image_read_mask),
      .return_valid        (return_valid),
      .return_kind         (return_kind),
      .return_mine         (return_mine),
      .return_poison       (return_poison),
      .return_poison_window(return_poison_window),
      .image_mine          (image_mine),
      .image_write_enable  (image_write_enable),
      .image_write_index   (image_write_index),
      .image_write_fields  (image_write_fields),
      .image_written       (image_written),
      .bank_read_enable    (bank_read_enable),
      .bank_read_address   (bank_read_address),
      .bank_read_data      (bank_read_data),
      .bank_write_enable   (bank_write_enable),
      .bank_write_address  (bank_write_address),
      .bank_write_data     (bank_write_data),
      .save_read_enable    (save_read_enable),
      .save_read_index     (save_read_index),
      .save_read_data      (save_read_data),
      .restore_write_enable(restore_write_enable),
      .restore_write_index (restore_write_index),
      .restore_write_data  (restore_write_data)
  );

  // ===========================================================================
  // Partitions 0 and 1
  // ===========================================================================
  wire above_valid;
  wire above_ready;
  wire [63:0] above_data;
  wire below_valid;
  wire below_ready;
  wire [63:0] below_data;
  wire tree_cu_valid;
  wire tree_cu_ready;
  wire [`JK_CU_DESC_W-1:0] tree_cu_data;

  wire prediction_cu_valid;
  wire prediction_cu_ready;
  wire [`JK_CU_DESC_W-1:0] prediction_cu_data;
  wire prediction_record_valid;
  wire prediction_record_ready;
  wire [`JK_RECORD_W-1:0] prediction_record_data;
  wire prediction_record_end;

  jk_pe_tree tree (
      .clk(clk),
      .rst_n(partition_rst_n),
      .mode_slice_start(slice_start),
      .mode_slice_first_row(slice_first_row),
      .mode_slice_row_step(slice_row_step),
      .mode_slice_ctus(slice_ctus),
      .mode_frame_columns(frame_columns),
      .mode_frame_rows(frame_rows),
      .mode_frame_width8(frame_width8),
      .mode_frame_height8(frame_height8),
      .mode_bin_cap(bin_cap),
      .mode_stop_valid(stop_valid),
      .mode_stop_row(stop_row),
      .mode_stop_column(stop_column),
      .mode_stop_rank(stop_rank),
      .mode_ctu_done_valid(part_ctu_done_valid[0]),
      .mode_ctu_done_row(part_ctu_done_row[0*`JK_ROW_W+:`JK_ROW_W]),
      .mode_ctu_done_column(part_ctu_done_column[0*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .mode_error_valid(part_error_valid[0]),
      .mode_error_status(part_error_status[0*`JK_STATUS_W+:`JK_STATUS_W]),
      .mode_error_row(part_error_row[0*`JK_ROW_W+:`JK_ROW_W]),
      .mode_error_column(part_error_column[0*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .mode_slice_done(part_slice_done[0]),
      .mode_bins_decoded(part_bins[0*3+:3]),
      .mode_bank_read_enable(bank_read_enable[0]),
      .mode_bank_read_address(bank_read_address[0*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .mode_bank_read_data(bank_read_data[0*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .mode_bank_write_enable(bank_write_enable[0]),
      .mode_bank_write_address(bank_write_address[0*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .mode_bank_write_data(bank_write_data[0*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .mode_bits_window(bits_window[0*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .mode_bits_valid(bits_valid[0*6+:6]),
      .mode_bits_past_end(bits_past_end[0*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .mode_bits_poison_window(bits_poison_window[0*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .mode_bits_poison_read(bits_poison_read[0*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .mode_bits_length_zero(bits_length_zero[0]),
      .mode_bits_at_end(bits_at_end[0]),
      .mode_bits_consume(bits_consume[0*6+:6]),
      .mode_decoder_settle(decoder_settle),
      .mode_decoder_range(decoder_range[0*9+:9]),
      .mode_decoder_offset(decoder_offset[0*9+:9]),
      .mode_decoder_restore_valid(decoder_restore_valid),
      .mode_decoder_restore_range(decoder_restore_range[0*9+:9]),
      .mode_decoder_restore_offset(decoder_restore_offset[0*9+:9]),
      .mode_ctu_begin_valid(tree_ctu_begin),
      .ctu_start_allowed(ctu_start_allowed),
      .s_above_valid(above_valid),
      .s_above_ready(above_ready),
      .s_above_data(above_data),
      .m_below_valid(below_valid),
      .m_below_ready(below_ready),
      .m_below_data(below_data),
      .m_cu_valid(tree_cu_valid),
      .m_cu_ready(tree_cu_ready),
      .m_cu_data(tree_cu_data),
      .prediction_slice_start(slice_start),
      .prediction_slice_first_row(slice_first_row),
      .prediction_slice_row_step(slice_row_step),
      .prediction_slice_ctus(slice_ctus),
      .prediction_frame_columns(frame_columns),
      .prediction_frame_rows(frame_rows),
      .prediction_frame_width8(frame_width8),
      .prediction_frame_height8(frame_height8),
      .prediction_bin_cap(bin_cap),
      .prediction_stop_valid(stop_valid),
      .prediction_stop_row(stop_row),
      .prediction_stop_column(stop_column),
      .prediction_stop_rank(stop_rank),
      .prediction_ctu_done_valid(part_ctu_done_valid[1]),
      .prediction_ctu_done_row(part_ctu_done_row[1*`JK_ROW_W+:`JK_ROW_W]),
      .prediction_ctu_done_column(part_ctu_done_column[1*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .prediction_error_valid(part_error_valid[1]),
      .prediction_error_status(part_error_status[1*`JK_STATUS_W+:`JK_STATUS_W]),
      .prediction_error_row(part_error_row[1*`JK_ROW_W+:`JK_ROW_W]),
      .prediction_error_column(part_error_column[1*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .prediction_slice_done(part_slice_done[1]),
      .prediction_bins_decoded(part_bins[1*3+:3]),
      .prediction_bank_read_enable(bank_read_enable[1]),
      .prediction_bank_read_address(bank_read_address[1*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .prediction_bank_read_data(bank_read_data[1*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .prediction_bank_write_enable(bank_write_enable[1]),
      .prediction_bank_write_address(bank_write_address[1*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .prediction_bank_write_data(bank_write_data[1*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .prediction_bits_window(bits_window[1*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .prediction_bits_valid(bits_valid[1*6+:6]),
      .prediction_bits_past_end(bits_past_end[1*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .prediction_bits_poison_window(bits_poison_window[1*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .prediction_bits_poison_read(bits_poison_read[1*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .prediction_bits_length_zero(bits_length_zero[1]),
      .prediction_bits_at_end(bits_at_end[1]),
      .prediction_bits_consume(bits_consume[1*6+:6]),
      .prediction_decoder_settle(decoder_settle),
      .prediction_decoder_range(decoder_range[1*9+:9]),
      .prediction_decoder_offset(decoder_offset[1*9+:9]),
      .prediction_decoder_restore_valid(decoder_restore_valid),
      .prediction_decoder_restore_range(decoder_restore_range[1*9+:9]),
      .prediction_decoder_restore_offset(decoder_restore_offset[1*9+:9]),
      .s_cu_valid(prediction_cu_valid),
      .s_cu_ready(prediction_cu_ready),
      .s_cu_data(prediction_cu_data),
      .m_record_valid(prediction_record_valid),
      .m_record_ready(prediction_record_ready),
      .m_record_data(prediction_record_data),
      .m_record_end(prediction_record_end)
  );

  // ===========================================================================
  // CU descriptor FIFOs from partition 0 to partitions 1 and 2
  // ===========================================================================
  // Both FIFOs take each descriptor in the same cycle, so a push waits for
  // room in both; four worst-case CTUs fit, which the run-ahead rule needs
  wire prediction_queue_ready;
  wire transform_queue_ready;
  wire [$clog2(CU_FIFO_DEPTH+1)-1:0] prediction_queue_count;
  wire [$clog2(CU_FIFO_DEPTH+1)-1:0] transform_queue_count;
  wire cu_push = tree_cu_valid && prediction_queue_ready && transform_queue_ready;

  wire transform_cu_valid;
  wire transform_cu_ready;
  wire [`JK_CU_DESC_W-1:0] transform_cu_data;

  assign tree_cu_ready = prediction_queue_ready && transform_queue_ready;

  jk_fifo #(
      .WIDTH(`JK_CU_DESC_W),
      .DEPTH(CU_FIFO_DEPTH)
  ) prediction_queue (
      .clk    (clk),
      .rst_n  (partition_rst_n),
      .s_valid(cu_push),
      .s_ready(prediction_queue_ready),
      .s_data (tree_cu_data),
      .m_valid(prediction_cu_valid),
      .m_ready(prediction_cu_ready),
      .m_data (prediction_cu_data),
      .count  (prediction_queue_count)
  );

  jk_fifo #(
      .WIDTH(`JK_CU_DESC_W),
      .DEPTH(CU_FIFO_DEPTH)
  ) transform_queue (
      .clk    (clk),
      .rst_n  (partition_rst_n),
      .s_valid(cu_push),
      .s_ready(transform_queue_ready),
      .s_data (tree_cu_data),
      .m_valid(transform_cu_valid),
      .m_ready(transform_cu_ready),
      .m_data (transform_cu_data),
      .count  (transform_queue_count)
  );

  // ===========================================================================
  // Partitions 2 and 3
  // ===========================================================================
  wire significance_token_valid;
  wire significance_token_ready;
  wire [`JK_TOKEN_W-1:0] significance_token_data;

  jk_pe_tu tu (
      .clk(clk),
      .rst_n(partition_rst_n),
      .transform_slice_start(slice_start),
      .transform_slice_first_row(slice_first_row),
      .transform_slice_row_step(slice_row_step),
      .transform_slice_ctus(slice_ctus),
      .transform_frame_columns(frame_columns),
      .transform_frame_rows(frame_rows),
      .transform_frame_width8(frame_width8),
      .transform_frame_height8(frame_height8),
      .transform_bin_cap(bin_cap),
      .transform_stop_valid(stop_valid),
      .transform_stop_row(stop_row),
      .transform_stop_column(stop_column),
      .transform_stop_rank(stop_rank),
      .transform_ctu_done_valid(part_ctu_done_valid[2]),
      .transform_ctu_done_row(part_ctu_done_row[2*`JK_ROW_W+:`JK_ROW_W]),
      .transform_ctu_done_column(part_ctu_done_column[2*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .transform_error_valid(part_error_valid[2]),
      .transform_error_status(part_error_status[2*`JK_STATUS_W+:`JK_STATUS_W]),
      .transform_error_row(part_error_row[2*`JK_ROW_W+:`JK_ROW_W]),
      .transform_error_column(part_error_column[2*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .transform_slice_done(part_slice_done[2]),
      .transform_bins_decoded(part_bins[2*3+:3]),
      .transform_bank_read_enable(bank_read_enable[2]),
      .transform_bank_read_address(bank_read_address[2*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .transform_bank_read_data(bank_read_data[2*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .transform_bank_write_enable(bank_write_enable[2]),
      .transform_bank_write_address(bank_write_address[2*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .transform_bank_write_data(bank_write_data[2*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .transform_bits_window(bits_window[2*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .transform_bits_valid(bits_valid[2*6+:6]),
      .transform_bits_past_end(bits_past_end[2*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .transform_bits_poison_window(bits_poison_window[2*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .transform_bits_poison_read(bits_poison_read[2*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .transform_bits_length_zero(bits_length_zero[2]),
      .transform_bits_at_end(bits_at_end[2]),
      .transform_bits_consume(bits_consume[2*6+:6]),
      .transform_decoder_settle(decoder_settle),
      .transform_decoder_range(decoder_range[2*9+:9]),
      .transform_decoder_offset(decoder_offset[2*9+:9]),
      .transform_decoder_restore_valid(decoder_restore_valid),
      .transform_decoder_restore_range(decoder_restore_range[2*9+:9]),
      .transform_decoder_restore_offset(decoder_restore_offset[2*9+:9]),
      .significance_slice_start(slice_start),
      .significance_slice_first_row(slice_first_row),
      .significance_slice_row_step(slice_row_step),
      .significance_slice_ctus(slice_ctus),
      .significance_frame_columns(frame_columns),
      .significance_frame_rows(frame_rows),
      .significance_frame_width8(frame_width8),
      .significance_frame_height8(frame_height8),
      .significance_bin_cap(bin_cap),
      .significance_stop_valid(stop_valid),
      .significance_stop_row(stop_row),
      .significance_stop_column(stop_column),
      .significance_stop_rank(stop_rank),
      .significance_ctu_done_valid(part_ctu_done_valid[3]),
      .significance_ctu_done_row(part_ctu_done_row[3*`JK_ROW_W+:`JK_ROW_W]),
      .significance_ctu_done_column(part_ctu_done_column[3*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .significance_error_valid(part_error_valid[3]),
      .significance_error_status(part_error_status[3*`JK_STATUS_W+:`JK_STATUS_W]),
      .significance_error_row(part_error_row[3*`JK_ROW_W+:`JK_ROW_W]),
      .significance_error_column(part_error_column[3*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .significance_slice_done(part_slice_done[3]),
      .significance_bins_decoded(part_bins[3*3+:3]),
      .significance_bank_read_enable(bank_read_enable[3]),
      .significance_bank_read_address (bank_read_address[3*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .significance_bank_read_data(bank_read_data[3*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .significance_bank_write_enable(bank_write_enable[3]),
      .significance_bank_write_address(bank_write_address[3*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .significance_bank_write_data(bank_write_data[3*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .significance_bits_window(bits_window[3*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .significance_bits_valid(bits_valid[3*6+:6]),
      .significance_bits_past_end(bits_past_end[3*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .significance_bits_poison_window(bits_poison_window[3*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .significance_bits_poison_read(bits_poison_read[3*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .significance_bits_length_zero(bits_length_zero[3]),
      .significance_bits_at_end(bits_at_end[3]),
      .significance_bits_consume(bits_consume[3*6+:6]),
      .significance_decoder_settle(decoder_settle),
      .significance_decoder_range(decoder_range[3*9+:9]),
      .significance_decoder_offset(decoder_offset[3*9+:9]),
      .significance_decoder_restore_valid(decoder_restore_valid),
      .significance_decoder_restore_range(decoder_restore_range[3*9+:9]),
      .significance_decoder_restore_offset(decoder_restore_offset[3*9+:9]),
      .s_cu_valid(transform_cu_valid),
      .s_cu_ready(transform_cu_ready),
      .s_cu_data(transform_cu_data),
      .m_token_valid(significance_token_valid),
      .m_token_ready(significance_token_ready),
      .m_token_data(significance_token_data)
  );

  // ===========================================================================
  // Token FIFO from partition 3 to partition 4
  // ===========================================================================
  wire level_token_valid;
  wire level_token_ready;
  wire [$clog2(TOKEN_FIFO_DEPTH+1)-1:0] token_queue_count;
  wire [`JK_TOKEN_W-1:0] level_token_data;

  jk_fifo #(
      .WIDTH(`JK_TOKEN_W),
      .DEPTH(TOKEN_FIFO_DEPTH)
  ) token_queue (
      .clk    (clk),
      .rst_n  (partition_rst_n),
      .s_valid(significance_token_valid),
      .s_ready(significance_token_ready),
      .s_data (significance_token_data),
      .m_valid(level_token_valid),
      .m_ready(level_token_ready),
      .m_data (level_token_data),
      .count  (token_queue_count)
  );

  // ===========================================================================
  // Partition 4
  // ===========================================================================
  wire level_record_valid;
  wire level_record_ready;
  wire [`JK_RECORD_W-1:0] level_record_data;
  wire level_record_end;

  jk_pe_lvl level (
      .clk                   (clk),
      .rst_n                 (partition_rst_n),
      .slice_start           (slice_start),
      .slice_first_row       (slice_first_row),
      .slice_row_step        (slice_row_step),
      .slice_ctus            (slice_ctus),
      .frame_columns         (frame_columns),
      .frame_rows            (frame_rows),
      .frame_width8          (frame_width8),
      .frame_height8         (frame_height8),
      .bin_cap               (bin_cap),
      .stop_valid            (stop_valid),
      .stop_row              (stop_row),
      .stop_column           (stop_column),
      .stop_rank             (stop_rank),
      .ctu_done_valid        (part_ctu_done_valid[4]),
      .ctu_done_row          (part_ctu_done_row[4*`JK_ROW_W+:`JK_ROW_W]),
      .ctu_done_column       (part_ctu_done_column[4*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .error_valid           (part_error_valid[4]),
      .error_status          (part_error_status[4*`JK_STATUS_W+:`JK_STATUS_W]),
      .error_row             (part_error_row[4*`JK_ROW_W+:`JK_ROW_W]),
      .error_column          (part_error_column[4*`JK_COLUMN_W+:`JK_COLUMN_W]),
      .slice_done            (part_slice_done[4]),
      .bins_decoded          (part_bins[4*3+:3]),
      .bank_read_enable      (bank_read_enable[4]),
      .bank_read_address     (bank_read_address[4*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .bank_read_data        (bank_read_data[4*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .bank_write_enable     (bank_write_enable[4]),
      .bank_write_address    (bank_write_address[4*`JK_CONTEXT_INDEX_W+:`JK_CONTEXT_INDEX_W]),
      .bank_write_data       (bank_write_data[4*`JK_CONTEXT_STATE_W+:`JK_CONTEXT_STATE_W]),
      .bits_window           (bits_window[4*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .bits_valid            (bits_valid[4*6+:6]),
      .bits_past_end         (bits_past_end[4*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .bits_poison_window    (bits_poison_window[4*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .bits_poison_read      (bits_poison_read[4*`JK_WINDOW_BITS+:`JK_WINDOW_BITS]),
      .bits_length_zero      (bits_length_zero[4]),
      .bits_at_end           (bits_at_end[4]),
      .bits_consume          (bits_consume[4*6+:6]),
      .decoder_settle        (decoder_settle),
      .decoder_range         (decoder_range[4*9+:9]),
      .decoder_offset        (decoder_offset[4*9+:9]),
      .decoder_restore_valid (decoder_restore_valid),
      .decoder_restore_range (decoder_restore_range[4*9+:9]),
      .decoder_restore_offset(decoder_restore_offset[4*9+:9]),
      .s_token_valid         (level_token_valid),
      .s_token_ready         (level_token_ready),
      .s_token_data          (level_token_data),
      .m_record_valid        (level_record_valid),
      .m_record_ready        (level_record_ready),
      .m_record_data         (level_record_data),
      .m_record_end          (level_record_end)
  );

  // ===========================================================================
  // Record FIFOs from partitions 1 and 4
  // ===========================================================================
  wire prediction_out_valid;
  wire prediction_out_ready;
  wire [RECORD_ENTRY_W-1:0] prediction_out_entry;
  wire level_out_valid;
  wire level_out_ready;
  wire [RECORD_ENTRY_W-1:0] level_out_entry;
  wire [$clog2(PREDICTION_FIFO_DEPTH+1)-1:0] prediction_records_count;
  wire [$clog2(LEVEL_FIFO_DEPTH+1)-1:0] level_records_count;

  jk_fifo #(
      .WIDTH(RECORD_ENTRY_W),
      .DEPTH(PREDICTION_FIFO_DEPTH)
  ) prediction_records (
      .clk    (clk),
      .rst_n  (partition_rst_n),
      .s_valid(prediction_record_valid),
      .s_ready(prediction_record_ready),
      .s_data ({prediction_record_end, prediction_record_data}),
      .m_valid(prediction_out_valid),
      .m_ready(prediction_out_ready),
      .m_data (prediction_out_entry),
      .count  (prediction_records_count)
  );

  jk_fifo #(
      .WIDTH(RECORD_ENTRY_W),
      .DEPTH(LEVEL_FIFO_DEPTH)
  ) level_records (
      .clk    (clk),
      .rst_n  (partition_rst_n),
      .s_valid(level_record_valid),
      .s_ready(level_record_ready),
      .s_data ({level_record_end, level_record_data}),
      .m_valid(level_out_valid),
      .m_ready(level_out_ready),
      .m_data (level_out_entry),
      .count  (level_records_count)
  );

  assign partition_fifos_empty = (prediction_queue_count == 0) && (transform_queue_count == 0) &&
      (token_queue_count == 0) && (prediction_records_count == 0) && (level_records_count == 0);

  // ===========================================================================
  // Record assembly and commit
  // ===========================================================================
  wire record_lane_valid;
  wire [`JK_RECORD_W-1:0] record_lane_data;
  wire record_lane_end;

  jk_se_assembler assembler (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_start       (slice_start),
      .slice_skip        (slice_skip),
      .slice_first_row   (slice_first_row),
      .slice_row_step    (slice_row_step),
      .slice_ctus        (slice_ctus),
      .frame_columns     (frame_columns),
      .region_bytes      (region_bytes),
      .base_bytes        (resuming ? resume_bytes : 32'd0),
      .base_ctus         (resuming ? resume_ctus[13:0] : 14'd0),
      .lane_end_hold     (lane_end_hold),
      .lane_end_saved    (save_end),
      .stop_valid        (stop_valid),
      .stop_row          (stop_row),
      .stop_column       (stop_column),
      .halt              (halt),
      .ctu_done          (part_ctu_done_valid),
      .s_prediction_valid(prediction_out_valid),
      .s_prediction_ready(prediction_out_ready),
      .s_prediction_data (prediction_out_entry[`JK_RECORD_W-1:0]),
      .s_prediction_end  (prediction_out_entry[`JK_RECORD_W]),
      .s_level_valid     (level_out_valid),
      .s_level_ready     (level_out_ready),
      .s_level_data      (level_out_entry[`JK_RECORD_W-1:0]),
      .s_level_end       (level_out_entry[`JK_RECORD_W]),
      .m_lane_valid      (record_lane_valid),
      .m_lane_ready      (m_lane_ready),
      .m_lane_data       (record_lane_data),
      .m_lane_end        (record_lane_end),
      .budget_valid      (budget_valid),
      .budget_row        (budget_row),
      .budget_column     (budget_column),
      .commit_valid      (commit_valid),
      .commit_row        (commit_row),
      .commit_column     (commit_column),
      .current_row       (current_row),
      .current_column    (current_column),
      .ctu_start_allowed (commit_start_allowed),
      .committed_bytes   (committed_bytes),
      .committed_ctus    (committed_ctus),
      .done              (assembler_done),
      .progress          (assembler_progress)
  );

  // ===========================================================================
  // Neighbor properties
  // ===========================================================================
  jk_se_neighbor #(
      .MAX_WIDTH(MAX_WIDTH)
  ) neighbor (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_start              (start_valid),
      .slice_start              (slice_start),
      .keep                     (neighbor_keep),
      .partition_done           (slice_running && part_slice_done[0]),
      .halt                     (halt),
      .slice_first_row          (slice_first_row),
      .slice_rows               (slice_rows),
      .frame_columns            (frame_columns),
      .frame_rows               (frame_rows),
      .commit_valid             (commit_valid),
      .commit_row               (commit_row),
      .commit_column            (commit_column),
      .assembler_done           (assembler_done),
      .s_below_valid            (below_valid),
      .s_below_ready            (below_ready),
      .s_below_data             (below_data),
      .m_above_valid            (above_valid),
      .m_above_ready            (above_ready),
      .m_above_data             (above_data),
      .m_neighbor_valid         (m_neighbor_valid),
      .m_neighbor_ready         (m_neighbor_ready),
      .m_neighbor_data          (m_neighbor_data),
      .m_neighbor_column        (m_neighbor_column),
      .m_neighbor_row_end       (m_neighbor_row_end),
      .s_neighbor_valid         (s_neighbor_valid),
      .s_neighbor_ready         (s_neighbor_ready),
      .s_neighbor_data          (s_neighbor_data),
      .s_neighbor_column        (s_neighbor_column),
      .s_neighbor_row_end       (s_neighbor_row_end),
      .s_neighbor_to_line_buffer(s_neighbor_to_line_buffer),
      .line_read_enable         (line_read_enable),
      .line_read_index          (line_read_index),
      .line_read_data           (line_read_data),
      .line_write_enable        (line_write_enable),
      .line_write_index         (line_write_index),
      .line_write_data          (line_write_data),
      .line_row_loaded          (line_row_loaded),
      .line_row_end             (line_row_end),
      .done                     (neighbor_done),
      .progress                 (neighbor_progress)
  );

  // ===========================================================================
  // Preemption
  // ===========================================================================
  // Held low until the whole engine side has run at the top level
  assign suspend_ready  = 1'b0;

  // A resume holds the streams until the restore
  assign stream_resume  = start_resume;

  // Idle decoders take their pending shifts through the save
  assign decoder_settle = save_settle;

  // The save area starts on a 4 KB granule
  wire unused_save_offset = &{1'b0, start_save_address[11:0]};

  // CTU counts and groups stop below 2^14 and 2^7
  wire unused_position_top = &{1'b0, resume_ctus[15:14], resume_group[7]};

  assign remaining_bits = stream_remaining_bits;

  // Partition 0 waits while the first engine answers a request
  assign ctu_start_allowed = commit_start_allowed && !start_hold;

  // The engine has ended its row of the target group
  assign watchdog_pause = boundary_valid && (current_row == boundary_row);

  // Boundary and save
  wire save_valid;
  wire [63:0] save_data;
  wire [36:0] save_address;
  wire unused_ready;

  jk_se_suspend suspend (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (start_valid),
      .start_save_granule  (start_save_address[`JK_ADDR_W-1:12]),
      .first_engine        (first_engine_reg),
      .slice_index         (slice_index_reg),
      .slices_log2         (slices_log2_reg),
      .slice_start         (slice_start),
      .slice_first_row     (slice_first_row),
      .frame_rows          (frame_rows),
      .frame_columns       (frame_columns),
      .frame_width8        (frame_width8),
      .running             (slice_running),
      .tree_ctu_begin      (tree_ctu_begin),
      .suspend_request     (suspend_request),
      .suspend_group_valid (suspend_group_valid),
      .suspend_group       (suspend_group),
      .suspend_ready       (unused_ready),
      .suspend_answer_valid(suspend_answer_valid),
      .suspend_answer_take (suspend_answer_take),
      .suspend_answer_group(suspend_answer_group),
      .suspend_done        (suspend_done),
      .start_hold          (start_hold),
      .boundary_valid      (boundary_valid),
      .boundary_row        (boundary_row),
      .lane_end_hold       (lane_end_hold),
      .save_start          (save_start),
      .save_stop           (frame_stop_valid || abort),
      .save_finished       (save_finished),
      .save_settle         (save_settle),
      .committed_bytes     (committed_bytes),
      .committed_ctus      (committed_ctus),
      .decoder_range       (decoder_range),
      .decoder_offset      (decoder_offset),
      .stream_bit_count    (stream_bit_count),
      .save_read_enable    (save_read_enable),
      .save_read_index     (save_read_index),
      .save_read_data      (save_read_data),
      .line_read_enable    (line_read_enable),
      .line_read_index     (line_read_index),
      .line_read_data      (line_read_data),
      .line_row_end        (line_row_end),
      .m_save_valid        (save_valid),
      .m_save_ready        (m_lane_ready),
      .m_save_data         (save_data),
      .m_save_address      (save_address),
      .m_save_end          (save_end)
  );

  // Restore
  wire resume_read_valid;
  wire [`JK_ADDR_W-1:0] resume_read_address;
  wire resume_read_beats;
  wire [`JK_CHANNEL_W-1:0] resume_read_channel;
  wire [NUM_ENGINES-1:0] resume_read_mask;
  wire seek_valid;
  wire [63:0] seek_data;

  jk_se_resume #(
      .NUM_ENGINES(NUM_ENGINES)
  ) resume (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start_valid             (start_valid),
      .start_save_granule      (start_save_address[`JK_ADDR_W-1:12]),
      .start_channel           (start_channel),
      .engine_select           (engine_select_reg),
      .first_engine            (first_engine_reg),
      .slice_index             (slice_index_reg),
      .frame_columns           (frame_columns),
      .restore_start           (restore_start),
      .restore_stop            (restore_stop),
      .restore_done            (restore_done),
      .restore_ended           (restore_ended),
      .restore_error           (restore_error),
      .restore_quiet           (restore_quiet),
      .m_read_valid            (resume_read_valid),
      .m_read_ready            (m_context_read_ready),
      .m_read_address          (resume_read_address),
      .m_read_beats            (resume_read_beats),
      .m_read_channel          (resume_read_channel),
      .m_read_mask             (resume_read_mask),
      .return_valid            (return_valid),
      .return_kind             (return_kind),
      .return_mine             (return_mine),
      .return_data             (return_data),
      .return_poison           (return_poison),
      .restore_write_enable    (restore_write_enable),
      .restore_write_index     (restore_write_index),
      .restore_write_data      (restore_write_data),
      .line_write_enable       (line_write_enable),
      .line_write_index        (line_write_index),
      .line_write_data         (line_write_data),
      .line_row_loaded         (line_row_loaded),
      .decoder_restore_valid   (decoder_restore_valid),
      .decoder_restore_range   (decoder_restore_range),
      .decoder_restore_offset  (decoder_restore_offset),
      .stream_restore_valid    (stream_restore_valid),
      .stream_restore_bit_count(stream_restore_bit_count),
      .resume_group            (resume_group),
      .resume_bytes            (resume_bytes),
      .resume_ctus             (resume_ctus),
      .m_seek_valid            (seek_valid),
      .m_seek_ready            (m_lane_ready),
      .m_seek_data             (seek_data)
  );

  // Context read requester: the image load, then the save area
  assign m_context_read_valid = image_read_valid || resume_read_valid;
  assign m_context_read_address = resume_read_valid ? resume_read_address : image_read_address;
  assign m_context_read_beats = resume_read_valid ? resume_read_beats : image_read_beats;
  assign m_context_read_channel = resume_read_valid ? resume_read_channel : image_read_channel;
  assign m_context_read_mask = resume_read_valid ? resume_read_mask : image_read_mask;

  // Record lane: the seek word, the records, then the save words
  assign m_lane_valid = record_lane_valid || save_valid || seek_valid;
  assign m_lane_data = save_valid ? save_data : (seek_valid ? seek_data : record_lane_data);
  assign m_lane_end = record_lane_end || save_end;
  assign m_lane_save = save_valid;
  assign m_lane_address = save_address;
  assign m_lane_seek = seek_valid;

  // ===========================================================================
  // Statistics
  // ===========================================================================
  reg [5:0] bins_decoded_reg;
  reg [PARTITIONS*3-1:0] partition_bins_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      bins_decoded_reg   <= 6'd0;
      partition_bins_reg <= {(PARTITIONS * 3) {1'b0}};
    end else begin
      bins_decoded_reg <= {3'd0, part_bins[0+:3]} + {3'd0, part_bins[3+:3]} +
          {3'd0, part_bins[6+:3]} + {3'd0, part_bins[9+:3]} + {3'd0, part_bins[12+:3]};
      partition_bins_reg <= part_bins;
    end
  end

  assign bins_decoded   = bins_decoded_reg;
  assign partition_bins = partition_bins_reg;

  // The CTU positions of the reports are checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_positions = &{1'b0, part_ctu_done_row, part_ctu_done_column};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// =============================================================================
// tb_jk_pe_tu.sv
// Unit testbench of the transform and significance partitions
// =============================================================================

`include "jk_defs.vh"
`include "jk_ad_state.vh"

module tb_jk_pe_tu;


  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int MaxBytes = 65536;
  localparam int MaxCus = 8192;
  localparam int MaxCtus = 256;
  localparam int MaxTokens = 65536;
  localparam int BankDepth = 128;
  localparam int ImageWords = 256;
  localparam int CaseCycles = 2000000;
  localparam int Seed = 20261;

  // Partition index in the testbench arrays: 0 is partition 2, 1 is partition 3
  localparam int Transform = 0;
  localparam int Significance = 1;
  localparam int ImageBase[2] = '{`JK_IMAGE_BASE_2, `JK_IMAGE_BASE_3};
  localparam int Contexts[2] = '{`JK_CONTEXTS_2, `JK_CONTEXTS_3};

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  int case_cycles = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    case_cycles <= case_cycles + 1;
    if (case_cycles > CaseCycles) $fatal(1, "watchdog: case ran past %0d cycles", CaseCycles);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                           slice_start = 1'b0;
  logic [          `JK_ROW_W-1:0] slice_first_row = '0;
  logic [                    3:0] slice_row_step = 4'd1;
  logic [                   13:0] slice_ctus = 14'd1;
  logic [                    7:0] frame_columns = 8'd1;
  logic [          `JK_ROW_W-1:0] frame_rows = '0;
  logic [                   10:0] frame_width8 = '0;
  logic [                    9:0] frame_height8 = '0;
  logic [      `JK_BIN_CAP_W-1:0] bin_cap = '0;
  logic                           stop_valid = 1'b0;
  logic [          `JK_ROW_W-1:0] stop_row = '0;
  logic [       `JK_COLUMN_W-1:0] stop_column = '0;
  logic [    `JK_PARTITION_W-1:0] stop_rank = '0;

  logic                           ctu_done_valid        [2];
  logic [          `JK_ROW_W-1:0] ctu_done_row          [2];
  logic [       `JK_COLUMN_W-1:0] ctu_done_column       [2];
  logic                           error_valid           [2];
  logic [       `JK_STATUS_W-1:0] error_status          [2];
  logic [          `JK_ROW_W-1:0] error_row             [2];
  logic [       `JK_COLUMN_W-1:0] error_column          [2];
  logic                           slice_done            [2];
  logic [                    2:0] bins_decoded          [2];
  logic                           bank_read_enable      [2];
  logic [`JK_CONTEXT_INDEX_W-1:0] bank_read_address     [2];
  logic [`JK_CONTEXT_STATE_W-1:0] bank_read_data        [2];
  logic                           bank_write_enable     [2];
  logic [`JK_CONTEXT_INDEX_W-1:0] bank_write_address    [2];
  logic [`JK_CONTEXT_STATE_W-1:0] bank_write_data       [2];
  logic [    `JK_WINDOW_BITS-1:0] bits_window           [2];
  logic [                    5:0] bits_valid            [2];
  logic [    `JK_WINDOW_BITS-1:0] bits_past_end         [2];
  logic                           bits_length_zero      [2];
  logic                           bits_at_end           [2];
  logic [                    5:0] bits_consume          [2];

  logic                           cu_valid = 1'b0;
  logic                           cu_ready;
  logic [      `JK_CU_DESC_W-1:0] cu_data = '0;
  logic                           token_valid;
  logic                           token_ready = 1'b0;
  logic [        `JK_TOKEN_W-1:0] token_data;

  jk_pe_tu dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .transform_slice_start          (slice_start),
      .transform_slice_first_row      (slice_first_row),
      .transform_slice_row_step       (slice_row_step),
      .transform_slice_ctus           (slice_ctus),
      .transform_frame_columns        (frame_columns),
      .transform_frame_rows           (frame_rows),
      .transform_frame_width8         (frame_width8),
      .transform_frame_height8        (frame_height8),
      .transform_bin_cap              (bin_cap),
      .transform_stop_valid           (stop_valid),
      .transform_stop_row             (stop_row),
      .transform_stop_column          (stop_column),
      .transform_stop_rank            (stop_rank),
      .transform_ctu_done_valid       (ctu_done_valid[Transform]),
      .transform_ctu_done_row         (ctu_done_row[Transform]),
      .transform_ctu_done_column      (ctu_done_column[Transform]),
      .transform_error_valid          (error_valid[Transform]),
      .transform_error_status         (error_status[Transform]),
      .transform_error_row            (error_row[Transform]),
      .transform_error_column         (error_column[Transform]),
      .transform_slice_done           (slice_done[Transform]),
      .transform_bins_decoded         (bins_decoded[Transform]),
      .transform_bank_read_enable     (bank_read_enable[Transform]),
      .transform_bank_read_address    (bank_read_address[Transform]),
      .transform_bank_read_data       (bank_read_data[Transform]),
      .transform_bank_write_enable    (bank_write_enable[Transform]),
      .transform_bank_write_address   (bank_write_address[Transform]),
      .transform_bank_write_data      (bank_write_data[Transform]),
      .transform_bits_window          (bits_window[Transform]),
      .transform_bits_valid           (bits_valid[Transform]),
      .transform_bits_past_end        (bits_past_end[Transform]),
      .transform_bits_poison_window   ('0),
      .transform_bits_poison_read     ('0),
      .transform_bits_length_zero     (bits_length_zero[Transform]),
      .transform_bits_at_end          (bits_at_end[Transform]),
      .transform_bits_consume         (bits_consume[Transform]),
      .transform_decoder_settle       (1'b0),
      .transform_decoder_range        (),
      .transform_decoder_offset       (),
      .transform_decoder_restore_valid(1'b0),
      .transform_decoder_restore_range(9'd0),
      .transform_decoder_restore_offset(9'd0),
      .significance_slice_start       (slice_start),
      .significance_slice_first_row   (slice_first_row),
      .significance_slice_row_step    (slice_row_step),
      .significance_slice_ctus        (slice_ctus),
      .significance_frame_columns     (frame_columns),
      .significance_frame_rows        (frame_rows),
      .significance_frame_width8      (frame_width8),
      .significance_frame_height8     (frame_height8),
      .significance_bin_cap           (bin_cap),
      .significance_stop_valid        (stop_valid),
      .significance_stop_row          (stop_row),
      .significance_stop_column       (stop_column),
      .significance_stop_rank         (stop_rank),
      .significance_ctu_done_valid    (ctu_done_valid[Significance]),
      .significance_ctu_done_row      (ctu_done_row[Significance]),
      .significance_ctu_done_column   (ctu_done_column[Significance]),
      .significance_error_valid       (error_valid[Significance]),
      .significance_error_status      (error_status[Significance]),
      .significance_error_row         (error_row[Significance]),
      .significance_error_column      (error_column[Significance]),
      .significance_slice_done        (slice_done[Significance]),
      .significance_bins_decoded      (bins_decoded[Significance]),
      .significance_bank_read_enable  (bank_read_enable[Significance]),
      .significance_bank_read_address (bank_read_address[Significance]),
      .significance_bank_read_data    (bank_read_data[Significance]),
      .significance_bank_write_enable (bank_write_enable[Significance]),
      .significance_bank_write_address(bank_write_address[Significance]),
      .significance_bank_write_data   (bank_write_data[Significance]),
      .significance_bits_window       (bits_window[Significance]),
      .significance_bits_valid        (bits_valid[Significance]),
      .significance_bits_past_end     (bits_past_end[Significance]),
      .significance_bits_poison_window('0),
      .significance_bits_poison_read  ('0),
      .significance_bits_length_zero  (bits_length_zero[Significance]),
      .significance_bits_at_end       (bits_at_end[Significance]),
      .significance_bits_consume      (bits_consume[Significance]),
      .significance_decoder_settle    (1'b0),
      .significance_decoder_range     (),
      .significance_decoder_offset    (),
      .significance_decoder_restore_valid(1'b0),
      .significance_decoder_restore_range(9'd0),
      .significance_decoder_restore_offset(9'd0),
      .s_cu_valid                     (cu_valid),
      .s_cu_ready                     (cu_ready),
      .s_cu_data                      (cu_data),
      .m_token_valid                  (token_valid),
      .m_token_ready                  (token_ready),
      .m_token_data                   (token_data)
  );

  // ===========================================================================
  // Case data
  // ===========================================================================
  int                              failures = 0;
  string                           case_name;
  int                              measure;
  int                              ready_percent;
  int                              stall_percent;
  int                              gap_percent;
  int                              outside_valid;
  int                              outside_row;
  int                              outside_column;
  int                              outside_rank;
  int                              outside_delay;
  int                              reset_cycles;
  logic  [                   31:0] image          [ImageWords];
  int                              stream_length  [         2];
  int                              stream_count   [         2];
  logic  [                    7:0] stream_bytes   [         2] [ MaxBytes];
  int                              cu_count;
  logic  [                   10:0] cu_list        [    MaxCus];
  int                              ctu_count;
  int                              ctu_row_list   [   MaxCtus];
  int                              ctu_column_list[   MaxCtus];
  int                              token_count    [         2];
  int                              token_required [         2];
  int                              token_ends_most[         2];
  logic  [                   65:0] token_list     [         2] [MaxTokens];
  int                              final_valid;
  int                              final_status;
  int                              final_row;
  int                              final_column;
  int                              final_rank;
  int                              done_least     [         2];
  int                              done_most      [         2];

  // ===========================================================================
  // Context banks
  // ===========================================================================
  logic  [`JK_CONTEXT_STATE_W-1:0] bank           [         2] [BankDepth];

  // Decoder state of an image word: estimates, shifts, MPS and q of the mean
  function automatic logic [`JK_CONTEXT_STATE_W-1:0] state_word(input logic [31:0] word);
    logic [`JK_CONTEXT_STATE_W-1:0] state;
    logic [14:0] estimate;
    logic [6:0] mean;
    logic [6:0] q;
    logic [4:0] q_half;
    estimate = word[`JK_IMAGE_ESTIMATE_MSB:`JK_IMAGE_ESTIMATE_LSB];
    mean = {1'b0, estimate[14:9]} + {1'b0, estimate[14:9]};
    q = (mean >= 7'd64) ? 7'd127 - mean : mean;
    q_half = q[5:1];
    state = '0;
    state[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] = estimate;
    state[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] = estimate;
    state[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB] = word[`JK_IMAGE_SHIFT0_MSB:`JK_IMAGE_SHIFT0_LSB];
    state[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB] = word[`JK_IMAGE_SHIFT1_MSB:`JK_IMAGE_SHIFT1_LSB];
    state[`JK_STATE_MPS] = mean >= 7'd64;
    state[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB] = q_half;
    return state;
  endfunction

  // Registered read; a write to the address being read is forwarded
  for (genvar p = 0; p < 2; p++) begin : g_bank
    always @(posedge clk) begin
      if (bank_write_enable[p]) bank[p][bank_write_address[p]] <= bank_write_data[p];
      if (bank_read_enable[p]) begin
        bank_read_data[p] <= (bank_write_enable[p] && (bank_write_address[p] == bank_read_address[p]))
            ? bank_write_data[p] : bank[p][bank_read_address[p]];
      end
    end
  end

  // ===========================================================================
  // Substream bits
  // ===========================================================================
  // The window is registered from the position after this cycle's consume.
  // A stall leaves only part of the window fetched; bits at or past 8 x L
  // always count as delivered, as zeros flagged past the end.
  longint position[2];
  logic window_load = 1'b0;

  function automatic logic stream_bit(int p, longint index);
    longint byte_index = index >> 3;
    if (index >= 64'(8 * stream_length[p]) || byte_index >= stream_count[p]) return 1'b0;
    return stream_bytes[p][int'(byte_index)][7-int'(index&7)];
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_bits
    always @(posedge clk) begin
      longint next;
      longint end_bit;
      int fetched;
      logic [31:0] window;
      logic [31:0] past;
      next = window_load ? 0 : position[p] + longint'(bits_consume[p]);
      if (!window_load && (bits_consume[p] > bits_valid[p])) begin
        $error("partition %0d consumed %0d bits of %0d valid", p + 2, bits_consume[p],
               bits_valid[p]);
        failures++;
      end
      position[p] <= next;
      end_bit = 8 * stream_length[p];
      fetched = 32;
      if (!measure && ($urandom_range(0, 99) < stall_percent)) begin
        fetched = $urandom_range(0, 31);
        if (next + fetched >= end_bit) fetched = 32;
      end
      for (int i = 0; i < 32; i++) begin
        window[31-i] = (i < fetched) ? stream_bit(p, next + i) : 1'($urandom_range(0, 1));
        past[31-i]   = (i < fetched) && (next + i >= end_bit);
      end
      bits_window[p]      <= window;
      bits_past_end[p]    <= past;
      bits_valid[p]       <= 6'(fetched);
      bits_length_zero[p] <= stream_length[p] == 0;
      bits_at_end[p]      <= (next > end_bit - 8) && (next <= end_bit);
    end
  end

  // ===========================================================================
  // CU descriptors
  // ===========================================================================
  int   cu_next = 0;
  logic feeding = 1'b0;
  always @(posedge clk) begin
    if (!feeding) begin
      cu_valid <= 1'b0;
    end else if (!cu_valid || cu_ready) begin
      if ((cu_next < cu_count) && ($urandom_range(0, 99) >= gap_percent)) begin
        cu_valid <= 1'b1;
        cu_data  <= cu_list[cu_next];
        cu_next  <= cu_next + 1;
      end else begin
        cu_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Token monitors
  // ===========================================================================
  int token_seen[2];
  int ends_seen [2];

  task automatic take_token(input int p, input logic [65:0] value);
    if (token_seen[p] >= token_count[p]) begin
      $error("%s: partition %0d token %0d beyond the %0d expected: %h", case_name, p + 2,
             token_seen[p], token_count[p], value);
      failures++;
    end else if (value !== token_list[p][token_seen[p]]) begin
      $error("%s: partition %0d token %0d is %h, expected %h", case_name, p + 2, token_seen[p],
             value, token_list[p][token_seen[p]]);
      failures++;
    end
    if (value[65:64] == `JK_TOKEN_CTU_END) ends_seen[p] = ends_seen[p] + 1;
    token_seen[p] = token_seen[p] + 1;
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.link_in_valid && dut.link_in_ready) take_token(Transform, dut.link_in_data);
    if (rst_n && token_valid && token_ready) take_token(Significance, token_data);
  end

  always @(posedge clk) begin
    token_ready <= (measure != 0) || ($urandom_range(0, 99) < ready_percent);
  end

  // ===========================================================================
  // Progress, errors and the stop point
  // ===========================================================================
  int done_seen[2];
  int errors_seen[2];
  int reported_valid;
  int reported_status;
  int reported_row;
  int reported_column;
  int reported_rank;

  function automatic bit earlier(int row, int column, int rank, int than_row, int than_column,
                                 int than_rank);
    if (row != than_row) return row < than_row;
    if (column != than_column) return column < than_column;
    return rank < than_rank;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && ctu_done_valid[p]) begin
        if (done_seen[p] >= ctu_count) begin
          $error("%s: partition %0d finished more CTUs than the slice holds", case_name, p + 2);
          failures++;
        end else if ((ctu_done_row[p] != ctu_row_list[done_seen[p]]) ||
                     (ctu_done_column[p] != ctu_column_list[done_seen[p]])) begin
          $error("%s: partition %0d finished CTU (%0d, %0d), expected (%0d, %0d)", case_name,
                 p + 2, ctu_done_row[p], ctu_done_column[p], ctu_row_list[done_seen[p]],
                 ctu_column_list[done_seen[p]]);
          failures++;
        end
        done_seen[p] = done_seen[p] + 1;
      end
      if (rst_n && error_valid[p]) begin
        errors_seen[p] = errors_seen[p] + 1;
        if (!reported_valid || earlier(
                error_row[p], error_column[p], p + 2, reported_row, reported_column, reported_rank
            )) begin
          reported_valid  = 1;
          reported_status = error_status[p];
          reported_row    = error_row[p];
          reported_column = error_column[p];
          reported_rank   = p + 2;
        end
      end
    end
    // The engine's stop point: the earlier of the reported errors and the
    // stop given from outside
    if ((outside_valid != 0) && (case_cycles >= outside_delay) && ((reported_valid == 0) || earlier(
            outside_row, outside_column, outside_rank, reported_row, reported_column, reported_rank
        ))) begin
      stop_valid  <= 1'b1;
      stop_row    <= `JK_ROW_W'(outside_row);
      stop_column <= `JK_COLUMN_W'(outside_column);
      stop_rank   <= `JK_PARTITION_W'(outside_rank);
    end else begin
      stop_valid  <= reported_valid != 0;
      stop_row    <= `JK_ROW_W'(reported_row);
      stop_column <= `JK_COLUMN_W'(reported_column);
      stop_rank   <= `JK_PARTITION_W'(reported_rank);
    end
  end

  // ===========================================================================
  // Throughput
  // ===========================================================================
  longint bins_total[2];
  longint busy_cycles[2];
  longint starved_cycles;
  longint blocked_cycles;
  logic counting = 1'b0;
  always @(posedge clk) begin
    if (counting) begin
      for (int p = 0; p < 2; p++) begin
        bins_total[p] += bins_decoded[p];
        if (!slice_done[p]) busy_cycles[p] += 1;
      end
      if (!slice_done[Significance] && (dut.significance.state_reg == 4'd2) &&
          !dut.link_out_valid) begin
        starved_cycles += 1;
      end
      if (!slice_done[Transform] && !dut.transform.slot_free &&
          (dut.transform.slot_needed || (dut.transform.state_reg == 5'd18))) begin
        blocked_cycles += 1;
      end
    end
  end

  // ===========================================================================
  // Case file
  // ===========================================================================
  int file;

  function automatic longint read_value();
    longint value;
    int count;
    count = $fscanf(file, "%h", value);
    if (count != 1) $fatal(1, "cases.txt ends early");
    return value;
  endfunction

  task automatic read_case();
    measure        = int'(read_value());
    ready_percent  = int'(read_value());
    stall_percent  = int'(read_value());
    gap_percent    = int'(read_value());
    outside_valid  = int'(read_value());
    outside_row    = int'(read_value());
    outside_column = int'(read_value());
    outside_rank   = int'(read_value());
    outside_delay  = int'(read_value());
    reset_cycles   = int'(read_value());
    frame_columns   <= 8'(read_value());
    frame_rows      <= `JK_ROW_W'(read_value());
    frame_width8    <= 11'(read_value());
    frame_height8   <= 10'(read_value());
    slice_first_row <= `JK_ROW_W'(read_value());
    slice_row_step  <= 4'(read_value());
    slice_ctus      <= 14'(read_value());
    bin_cap         <= `JK_BIN_CAP_W'(read_value());
    for (int w = 0; w < ImageWords; w++) image[w] = 32'(read_value());
    for (int p = 0; p < 2; p++) begin
      stream_length[p] = int'(read_value());
      stream_count[p]  = int'(read_value());
      if (stream_count[p] > MaxBytes) $fatal(1, "substream of %0d bytes", stream_count[p]);
      for (int i = 0; i < stream_count[p]; i++) stream_bytes[p][i] = 8'(read_value());
    end
    cu_count = int'(read_value());
    if (cu_count > MaxCus) $fatal(1, "%0d CUs", cu_count);
    for (int i = 0; i < cu_count; i++) cu_list[i] = 11'(read_value());
    ctu_count = int'(read_value());
    if (ctu_count > MaxCtus) $fatal(1, "%0d CTUs", ctu_count);
    for (int i = 0; i < ctu_count; i++) begin
      ctu_row_list[i]    = int'(read_value());
      ctu_column_list[i] = int'(read_value());
    end
    for (int p = 0; p < 2; p++) begin
      token_count[p]     = int'(read_value());
      token_required[p]  = int'(read_value());
      token_ends_most[p] = int'(read_value());
      if (token_count[p] > MaxTokens) $fatal(1, "%0d tokens", token_count[p]);
      for (int i = 0; i < token_count[p]; i++) begin
        token_list[p][i][65:64] = 2'(read_value());
        token_list[p][i][63:0]  = read_value();
      end
    end
    final_valid              = int'(read_value());
    final_status             = int'(read_value());
    final_row                = int'(read_value());
    final_column             = int'(read_value());
    final_rank               = int'(read_value());
    done_least[Transform]    = int'(read_value());
    done_most[Transform]     = int'(read_value());
    done_least[Significance] = int'(read_value());
    done_most[Significance]  = int'(read_value());
  endtask

  // ===========================================================================
  // Running a case
  // ===========================================================================
  task automatic run_case();
    longint start;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < BankDepth; k++) begin
        bank[p][k] = (k < Contexts[p]) ? state_word(image[ImageBase[p]+k]) : '0;
      end
      token_seen[p]  = 0;
      ends_seen[p]   = 0;
      done_seen[p]   = 0;
      errors_seen[p] = 0;
      bins_total[p]  = 0;
      busy_cycles[p] = 0;
    end
    starved_cycles  = 0;
    blocked_cycles  = 0;
    reported_valid  = 0;
    reported_status = 0;
    reported_row    = 0;
    reported_column = 0;
    reported_rank   = 0;
    cu_next = 0;

    // Window at position 0, then the start pulse; after a reset the slice
    // starts in the first cycle out of reset
    window_load <= 1'b1;
    @(posedge clk);
    window_load <= 1'b0;
    @(posedge clk);
    case_cycles = 0;
    start = cycle;
    rst_n       <= 1'b1;
    slice_start <= 1'b1;
    feeding     <= 1'b1;
    counting    <= 1'b1;
    @(posedge clk);
    slice_start <= 1'b0;
    @(posedge clk);
    if (reset_cycles != 0) begin
      repeat (reset_cycles) @(posedge clk);
      rst_n    <= 1'b0;
      feeding  <= 1'b0;
      counting <= 1'b0;
      repeat (3) @(posedge clk);
      $display("%s: reset after %0d cycles, tokens %0d and %0d", case_name, reset_cycles,
               token_seen[Transform], token_seen[Significance]);
      return;
    end
    while (!(slice_done[Transform] && slice_done[Significance])) @(posedge clk);

    // Late outputs would still show within a few cycles
    repeat (20) @(posedge clk);
    check_case();
    counting <= 1'b0;
    feeding  <= 1'b0;
    @(posedge clk);
    if (measure != 0) begin
      $display("%s: partition 2 decoded %0d bins in %0d cycles, %0.3f bins per cycle", case_name,
               bins_total[Transform], busy_cycles[Transform],
               real'(bins_total[Transform]) / real'(busy_cycles[Transform]));
      $display("%s: partition 2 waited %0d cycles on its output, %0.3f bins per cycle free",
               case_name, blocked_cycles,
               real'(bins_total[Transform]) / real'(busy_cycles[Transform] - blocked_cycles));
      $display("%s: partition 3 decoded %0d bins in %0d cycles, %0.3f bins per cycle", case_name,
               bins_total[Significance], busy_cycles[Significance],
               real'(bins_total[Significance]) / real'(busy_cycles[Significance]));
      $display("%s: partition 3 waited %0d cycles for partition 2, %0.3f bins per cycle fed",
               case_name, starved_cycles,
               real'(bins_total[Significance]) / real'(busy_cycles[Significance] - starved_cycles));
    end
    $display("%s: done in %0d cycles, tokens %0d and %0d", case_name, cycle - start,
             token_seen[Transform], token_seen[Significance]);
  endtask

  task automatic check_case();
    for (int p = 0; p < 2; p++) begin
      if (token_seen[p] < token_required[p]) begin
        $error("%s: partition %0d passed %0d tokens, at least %0d expected", case_name, p + 2,
               token_seen[p], token_required[p]);
        failures++;
      end
      if (ends_seen[p] > token_ends_most[p]) begin
        $error("%s: partition %0d ended %0d CTUs, at most %0d allowed", case_name, p + 2,
               ends_seen[p], token_ends_most[p]);
        failures++;
      end
      if (!final_valid && !outside_valid && (token_seen[p] != token_count[p])) begin
        $error("%s: partition %0d passed %0d tokens, expected %0d", case_name, p + 2,
               token_seen[p], token_count[p]);
        failures++;
      end
      if ((done_seen[p] < done_least[p]) || (done_seen[p] > done_most[p])) begin
        $error("%s: partition %0d finished %0d CTUs, expected %0d to %0d", case_name, p + 2,
               done_seen[p], done_least[p], done_most[p]);
        failures++;
      end
      if (errors_seen[p] > 1) begin
        $error("%s: partition %0d reported %0d errors", case_name, p + 2, errors_seen[p]);
        failures++;
      end
    end
    if (final_valid != reported_valid) begin
      $error("%s: error expected %0d, reported %0d", case_name, final_valid, reported_valid);
      failures++;
    end else if ((final_valid != 0) && ((final_status != reported_status) ||
                                 (final_row != reported_row) ||
                                 (final_column != reported_column) ||
                                 (final_rank != reported_rank))) begin
      $error("%s: error status %0d at (%0d, %0d) partition %0d, expected %0d at (%0d, %0d) %0d",
             case_name, reported_status, reported_row, reported_column, reported_rank,
             final_status, final_row, final_column, final_rank);
      failures++;
    end
    if (!final_valid && !outside_valid && (cu_valid || (cu_next != cu_count))) begin
      $error("%s: %0d of %0d CU descriptors were taken", case_name, cu_next - int'(cu_valid),
             cu_count);
      failures++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int names;
    int count;
    int cases;
    void'($urandom(Seed));
    file  = $fopen("cases.txt", "r");
    names = $fopen("names.txt", "r");
    if ((file == 0) || (names == 0)) $fatal(1, "cases.txt or names.txt missing");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    cases = 0;
    while (1) begin
      count = $fscanf(names, "%s", case_name);
      if (count != 1) break;
      read_case();
      run_case();
      cases++;
    end
    if (cases == 0) $fatal(1, "no case ran");
    $display("%0d cases ran", cases);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d checks failed", failures);
    end
    $finish;
  end

endmodule

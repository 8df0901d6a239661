// =============================================================================
// tb_jk_pe_tree.sv
// Unit testbench of the tree and prediction partitions
// =============================================================================

`include "jk_defs.vh"
`include "jk_ad_state.vh"

module tb_jk_pe_tree;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int MaxBytes = 32768;
  localparam int MaxItems = 4096;
  localparam int MaxAbove = 256;
  localparam int BankDepth = 128;
  localparam int ImageWords = 22;
  localparam int CaseCycles = 400000;
  localparam longint WatchdogCycles = 20000000;
  localparam int ReadyPercent = 70;
  localparam logic [63:0] CaseEnd = 64'h5E1E_C7ED;

  localparam int ListCus = 0;
  localparam int ListBelow = 1;
  localparam int ListRecords = 2;
  localparam int ListDone0 = 3;
  localparam int ListDone1 = 4;
  localparam int Lists = 5;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test ran past %0d cycles", WatchdogCycles);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // Slice configuration, shared by both partitions
  logic                           slice_start = 1'b0;
  logic [          `JK_ROW_W-1:0] slice_first_row = '0;
  logic [                    3:0] slice_row_step = 4'd1;
  logic [                   13:0] slice_ctus = '0;
  logic [                    7:0] frame_columns = '0;
  logic [          `JK_ROW_W-1:0] frame_rows = '0;
  logic [                   10:0] frame_width8 = '0;
  logic [                    9:0] frame_height8 = '0;
  logic [      `JK_BIN_CAP_W-1:0] bin_cap = '0;
  logic                           stop_valid = 1'b0;
  logic [          `JK_ROW_W-1:0] stop_row = '0;
  logic [       `JK_COLUMN_W-1:0] stop_column = '0;
  logic [    `JK_PARTITION_W-1:0] stop_rank = '0;

  // Per partition reports, bank and bits
  logic                           ctu_done_valid           [2];
  logic [          `JK_ROW_W-1:0] ctu_done_row             [2];
  logic [       `JK_COLUMN_W-1:0] ctu_done_column          [2];
  logic                           error_valid              [2];
  logic [       `JK_STATUS_W-1:0] error_status             [2];
  logic [          `JK_ROW_W-1:0] error_row                [2];
  logic [       `JK_COLUMN_W-1:0] error_column             [2];
  logic                           slice_done               [2];
  logic [                    2:0] bins_decoded             [2];
  logic                           bank_read_enable         [2];
  logic [`JK_CONTEXT_INDEX_W-1:0] bank_read_address        [2];
  logic [`JK_CONTEXT_STATE_W-1:0] bank_read_data           [2];
  logic                           bank_write_enable        [2];
  logic [`JK_CONTEXT_INDEX_W-1:0] bank_write_address       [2];
  logic [`JK_CONTEXT_STATE_W-1:0] bank_write_data          [2];
  logic [    `JK_WINDOW_BITS-1:0] bits_window              [2];
  logic [                    5:0] bits_valid               [2];
  logic [    `JK_WINDOW_BITS-1:0] bits_past_end            [2];
  logic [    `JK_WINDOW_BITS-1:0] bits_poison_window       [2];
  logic [    `JK_WINDOW_BITS-1:0] bits_poison_read         [2];
  logic                           bits_length_zero         [2];
  logic                           bits_at_end              [2];
  logic [                    5:0] bits_consume             [2];

  // Data ports
  logic                           ctu_start_allowed = 1'b0;
  logic                           s_above_valid = 1'b0;
  logic                           s_above_ready;
  logic [                   63:0] s_above_data = '0;
  logic                           m_below_valid;
  logic                           m_below_ready = 1'b0;
  logic [                   63:0] m_below_data;
  logic                           m_cu_valid;
  logic                           m_cu_ready = 1'b0;
  logic [      `JK_CU_DESC_W-1:0] m_cu_data;
  logic                           s_cu_valid = 1'b0;
  logic                           s_cu_ready;
  logic [      `JK_CU_DESC_W-1:0] s_cu_data = '0;
  logic                           m_record_valid;
  logic                           m_record_ready = 1'b0;
  logic [       `JK_RECORD_W-1:0] m_record_data;
  logic                           m_record_end;

  jk_pe_tree dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .mode_slice_start             (slice_start),
      .mode_slice_first_row         (slice_first_row),
      .mode_slice_row_step          (slice_row_step),
      .mode_slice_ctus              (slice_ctus),
      .mode_frame_columns           (frame_columns),
      .mode_frame_rows              (frame_rows),
      .mode_frame_width8            (frame_width8),
      .mode_frame_height8           (frame_height8),
      .mode_bin_cap                 (bin_cap),
      .mode_stop_valid              (stop_valid),
      .mode_stop_row                (stop_row),
      .mode_stop_column             (stop_column),
      .mode_stop_rank               (stop_rank),
      .mode_ctu_done_valid          (ctu_done_valid[0]),
      .mode_ctu_done_row            (ctu_done_row[0]),
      .mode_ctu_done_column         (ctu_done_column[0]),
      .mode_error_valid             (error_valid[0]),
      .mode_error_status            (error_status[0]),
      .mode_error_row               (error_row[0]),
      .mode_error_column            (error_column[0]),
      .mode_slice_done              (slice_done[0]),
      .mode_bins_decoded            (bins_decoded[0]),
      .mode_bank_read_enable        (bank_read_enable[0]),
      .mode_bank_read_address       (bank_read_address[0]),
      .mode_bank_read_data          (bank_read_data[0]),
      .mode_bank_write_enable       (bank_write_enable[0]),
      .mode_bank_write_address      (bank_write_address[0]),
      .mode_bank_write_data         (bank_write_data[0]),
      .mode_bits_window             (bits_window[0]),
      .mode_bits_valid              (bits_valid[0]),
      .mode_bits_past_end           (bits_past_end[0]),
      .mode_bits_poison_window      (bits_poison_window[0]),
      .mode_bits_poison_read        (bits_poison_read[0]),
      .mode_bits_length_zero        (bits_length_zero[0]),
      .mode_bits_at_end             (bits_at_end[0]),
      .mode_bits_consume            (bits_consume[0]),
      .mode_decoder_settle          (1'b0),
      .mode_decoder_range           (),
      .mode_decoder_offset          (),
      .mode_decoder_restore_valid   (1'b0),
      .mode_decoder_restore_range   (9'd0),
      .mode_decoder_restore_offset  (9'd0),
      .prediction_slice_start       (slice_start),
      .prediction_slice_first_row   (slice_first_row),
      .prediction_slice_row_step    (slice_row_step),
      .prediction_slice_ctus        (slice_ctus),
      .prediction_frame_columns     (frame_columns),
      .prediction_frame_rows        (frame_rows),
      .prediction_frame_width8      (frame_width8),
      .prediction_frame_height8     (frame_height8),
      .prediction_bin_cap           (bin_cap),
      .prediction_stop_valid        (stop_valid),
      .prediction_stop_row          (stop_row),
      .prediction_stop_column       (stop_column),
      .prediction_stop_rank         (stop_rank),
      .prediction_ctu_done_valid    (ctu_done_valid[1]),
      .prediction_ctu_done_row      (ctu_done_row[1]),
      .prediction_ctu_done_column   (ctu_done_column[1]),
      .prediction_error_valid       (error_valid[1]),
      .prediction_error_status      (error_status[1]),
      .prediction_error_row         (error_row[1]),
      .prediction_error_column      (error_column[1]),
      .prediction_slice_done        (slice_done[1]),
      .prediction_bins_decoded      (bins_decoded[1]),
      .prediction_bank_read_enable  (bank_read_enable[1]),
      .prediction_bank_read_address (bank_read_address[1]),
      .prediction_bank_read_data    (bank_read_data[1]),
      .prediction_bank_write_enable (bank_write_enable[1]),
      .prediction_bank_write_address(bank_write_address[1]),
      .prediction_bank_write_data   (bank_write_data[1]),
      .prediction_bits_window       (bits_window[1]),
      .prediction_bits_valid        (bits_valid[1]),
      .prediction_bits_past_end     (bits_past_end[1]),
      .prediction_bits_poison_window(bits_poison_window[1]),
      .prediction_bits_poison_read  (bits_poison_read[1]),
      .prediction_bits_length_zero  (bits_length_zero[1]),
      .prediction_bits_at_end       (bits_at_end[1]),
      .prediction_bits_consume      (bits_consume[1]),
      .prediction_decoder_settle    (1'b0),
      .prediction_decoder_range     (),
      .prediction_decoder_offset    (),
      .prediction_decoder_restore_valid(1'b0),
      .prediction_decoder_restore_range(9'd0),
      .prediction_decoder_restore_offset(9'd0),
      .ctu_start_allowed            (ctu_start_allowed),
      .s_above_valid                (s_above_valid),
      .s_above_ready                (s_above_ready),
      .s_above_data                 (s_above_data),
      .m_below_valid                (m_below_valid),
      .m_below_ready                (m_below_ready),
      .m_below_data                 (m_below_data),
      .m_cu_valid                   (m_cu_valid),
      .m_cu_ready                   (m_cu_ready),
      .m_cu_data                    (m_cu_data),
      .s_cu_valid                   (s_cu_valid),
      .s_cu_ready                   (s_cu_ready),
      .s_cu_data                    (s_cu_data),
      .m_record_valid               (m_record_valid),
      .m_record_ready               (m_record_ready),
      .m_record_data                (m_record_data),
      .m_record_end                 (m_record_end)
  );

  // ===========================================================================
  // Case data, written by the main sequence only
  // ===========================================================================
  logic [7:0] stream_data[2][MaxBytes];
  logic [3:0] stream_poison[2][MaxBytes];
  int stream_length[2];
  logic [31:0] image_word[ImageWords];
  logic [63:0] above_word[MaxAbove];
  int above_count;
  logic [64:0] expected[Lists][MaxItems];
  int expected_count[Lists];
  int expected_required[Lists];
  logic [3:0] expected_status[2];
  logic [6:0] expected_row[2];
  logic [6:0] expected_column[2];
  logic expected_mandatory[2];
  logic external_valid;
  logic [6:0] external_row;
  logic [6:0] external_column;
  logic [2:0] external_rank;
  logic final_valid;
  logic [6:0] final_row;
  logic [6:0] final_column;
  logic [2:0] final_rank;
  logic measure = 1'b0;
  logic case_begin = 1'b0;
  logic running = 1'b0;

  // ===========================================================================
  // Context banks
  // ===========================================================================
  function automatic logic [63:0] state_word(input logic [31:0] image);
    logic [14:0] estimate;
    logic [ 6:0] mean;
    logic        mps;
    logic [ 6:0] q;
    logic [ 4:0] q_half;
    logic [63:0] word;
    estimate = image[14:0];
    mean = {1'b0, estimate[14:9]} + {1'b0, estimate[14:9]};
    mps = mean >= 7'd64;
    q = mps ? 7'd127 - mean : mean;
    q_half = q[5:1];
    word = '0;
    word[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] = estimate;
    word[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] = estimate;
    word[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB] = image[19:16];
    word[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB] = image[23:20];
    word[`JK_STATE_MPS] = mps;
    word[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB] = q_half;
    return word;
  endfunction

  logic [63:0] bank_memory[2][BankDepth];

  for (genvar p = 0; p < 2; p++) begin : g_bank
    localparam int Base = (p == 0) ? 0 : 15;
    localparam int Contexts = (p == 0) ? 15 : 7;
    always @(posedge clk) begin
      if (case_begin) begin
        for (int k = 0; k < BankDepth; k++) begin
          bank_memory[p][k] <= (k < Contexts) ? state_word(image_word[Base+k]) : 64'hDEAD_BEEF;
        end
      end else if (bank_write_enable[p]) begin
        bank_memory[p][bank_write_address[p]] <= bank_write_data[p];
      end
      if (bank_read_enable[p]) begin
        bank_read_data[p] <= (bank_write_enable[p] &&
            (bank_write_address[p] == bank_read_address[p])) ? bank_write_data[p] :
            bank_memory[p][bank_read_address[p]];
      end
    end
  end

  // ===========================================================================
  // Substream bits
  // ===========================================================================
  longint position[2];
  logic [5:0] window_valid[2];

  for (genvar p = 0; p < 2; p++) begin : g_bits
    always @(posedge clk) begin
      if (case_begin) begin
        position[p] <= 0;
      end else begin
        position[p] <= position[p] + longint'(bits_consume[p]);
      end
      if (measure || ($urandom_range(0, 3) != 0)) begin
        window_valid[p] <= 6'd32;
      end else begin
        window_valid[p] <= 6'($urandom_range(0, 32));
      end
    end

    always_comb begin
      longint bit_index;
      longint byte_index;
      for (int i = 0; i < 32; i++) begin
        bit_index = position[p] + longint'(i);
        byte_index = bit_index >>> 3;
        bits_window[p][31-i] = 1'b0;
        bits_poison_window[p][31-i] = 1'b0;
        bits_poison_read[p][31-i] = 1'b0;
        bits_past_end[p][31-i] = bit_index >= 8 * longint'(stream_length[p]);
        if (!bits_past_end[p][31-i] && (byte_index < MaxBytes)) begin
          bits_window[p][31-i] = stream_data[p][byte_index][7-(bit_index&7)];
          bits_poison_window[p][31-i] = stream_poison[p][byte_index] == `JK_STATUS_WINDOW;
          bits_poison_read[p][31-i] = stream_poison[p][byte_index] == `JK_STATUS_READ;
        end
      end
      bits_valid[p] = window_valid[p];
      bits_length_zero[p] = stream_length[p] == 0;
      bits_at_end[p] = (position[p] > 8 * longint'(stream_length[p]) - 8) &&
          (position[p] <= 8 * longint'(stream_length[p]));
    end
  end

  // ===========================================================================
  // Drivers and monitors
  // ===========================================================================
  int received[Lists];
  int above_index;
  logic [`JK_CU_DESC_W-1:0] forward[$];
  int errors_seen[2];
  logic [3:0] seen_status[2];
  logic [6:0] seen_row[2];
  logic [6:0] seen_column[2];
  longint bins_total[2];
  int failures = 0;

  function automatic logic earlier(input logic [6:0] row_a, input logic [6:0] column_a,
                                   input logic [2:0] rank_a, input logic [6:0] row_b,
                                   input logic [6:0] column_b, input logic [2:0] rank_b);
    return {row_a, column_a, rank_a} < {row_b, column_b, rank_b};
  endfunction

  task automatic check_item(input int list, input logic [64:0] value, input string what);
    if (received[list] >= expected_count[list]) begin
      $error("%s: unexpected item %0d %h (the model has %0d)", what, received[list], value,
             expected_count[list]);
      failures++;
    end else if (value !== expected[list][received[list]]) begin
      $error("%s: item %0d is %h, the model gives %h", what, received[list], value,
             expected[list][received[list]]);
      failures++;
    end
    received[list]++;
  endtask

  function automatic logic chance(input int percent);
    return measure || ($urandom_range(0, 99) < percent);
  endfunction

  always @(posedge clk) begin
    if (case_begin) begin
      for (int l = 0; l < Lists; l++) received[l] = 0;
      above_index = 0;
      forward.delete();
      for (int p = 0; p < 2; p++) begin
        errors_seen[p] = 0;
        bins_total[p]  = 0;
      end
      s_above_valid <= 1'b0;
      s_cu_valid <= 1'b0;
      stop_valid <= external_valid;
      stop_row <= external_row;
      stop_column <= external_column;
      stop_rank <= external_rank;
    end else if (!rst_n) begin
      s_above_valid <= 1'b0;
      s_cu_valid <= 1'b0;
    end else begin
      // CU descriptors, looped back into partition 1
      if (m_cu_valid && m_cu_ready) begin
        check_item(ListCus, {54'd0, m_cu_data}, "CU descriptor");
        forward.push_back(m_cu_data);
      end
      if (m_below_valid && m_below_ready) begin
        check_item(ListBelow, {1'b0, m_below_data}, "below properties");
      end
      if (m_record_valid && m_record_ready) begin
        check_item(ListRecords, {m_record_end, m_record_end ? 64'd0 : m_record_data}, "record");
      end
      if (ctu_done_valid[0]) begin
        check_item(ListDone0, {51'd0, ctu_done_row[0], ctu_done_column[0]}, "partition 0 CTU done");
      end
      if (ctu_done_valid[1]) begin
        check_item(ListDone1, {51'd0, ctu_done_row[1], ctu_done_column[1]}, "partition 1 CTU done");
      end

      // Errors and the stop point they give
      begin
        logic       next_valid;
        logic [6:0] next_row;
        logic [6:0] next_column;
        logic [2:0] next_rank;
        next_valid  = stop_valid;
        next_row    = stop_row;
        next_column = stop_column;
        next_rank   = stop_rank;
        for (int p = 0; p < 2; p++) begin
          bins_total[p] += longint'(bins_decoded[p]);
          if (error_valid[p]) begin
            errors_seen[p]++;
            seen_status[p] <= error_status[p];
            seen_row[p] <= error_row[p];
            seen_column[p] <= error_column[p];
            if (!next_valid || earlier(
                    error_row[p], error_column[p], 3'(p), next_row, next_column, next_rank
                )) begin
              next_valid  = 1'b1;
              next_row    = error_row[p];
              next_column = error_column[p];
              next_rank   = 3'(p);
            end
          end
        end
        stop_valid  <= next_valid;
        stop_row    <= next_row;
        stop_column <= next_column;
        stop_rank   <= next_rank;
      end

      // Above properties, held until taken
      if (s_above_valid && s_above_ready) begin
        above_index = above_index + 1;
      end
      if (!s_above_valid || s_above_ready) begin
        s_above_valid <= running && (above_index < above_count) && chance(60);
        s_above_data  <= above_word[above_index];
      end

      // Descriptors to partition 1
      if (s_cu_valid && s_cu_ready) begin
        void'(forward.pop_front());
      end
      if (!s_cu_valid || s_cu_ready) begin
        s_cu_valid <= running && (forward.size() > 0) && chance(75);
        if (forward.size() > 0) s_cu_data <= forward[0];
      end

      ctu_start_allowed <= chance(80);
      m_cu_ready <= chance(ReadyPercent);
      m_below_ready <= chance(ReadyPercent);
      m_record_ready <= chance(ReadyPercent);
    end
  end

  // ===========================================================================
  // Case file
  // ===========================================================================
  int file;

  function automatic logic [63:0] read_value();
    logic [63:0] value;
    int count;
    count = $fscanf(file, "%h", value);
    if (count != 1) $fatal(1, "cases.txt ended early or holds an unparsed value");
    return value;
  endfunction

  task automatic read_case(input int index_expected, output logic reset_first,
                           output int interrupt);
    logic [63:0] value;
    int count;
    int bytes;
    int poisoned;
    int index;
    reset_first = read_value() != 0;
    measure = read_value() != 0;
    interrupt = int'(read_value());
    frame_width8 = 11'(read_value());
    frame_height8 = 10'(read_value());
    frame_columns = 8'(read_value());
    frame_rows = 7'(read_value());
    slice_first_row = 7'(read_value());
    slice_row_step = 4'(read_value());
    slice_ctus = 14'(read_value());
    bin_cap = 20'(read_value());
    external_valid = read_value() != 0;
    external_row = 7'(read_value());
    external_column = 7'(read_value());
    external_rank = 3'(read_value());
    final_valid = read_value() != 0;
    final_row = 7'(read_value());
    final_column = 7'(read_value());
    final_rank = 3'(read_value());
    for (int w = 0; w < ImageWords; w++) image_word[w] = 32'(read_value());
    for (int p = 0; p < 2; p++) begin
      stream_length[p] = int'(read_value());
      bytes = int'(read_value());
      poisoned = int'(read_value());
      if (bytes > MaxBytes) $fatal(1, "substream of %0d bytes is too long", bytes);
      for (int b = 0; b < MaxBytes; b++) begin
        stream_data[p][b]   = (b < bytes) ? 8'(read_value()) : 8'd0;
        stream_poison[p][b] = 4'd0;
      end
      for (int n = 0; n < poisoned; n++) begin
        index = int'(read_value());
        stream_poison[p][index] = 4'(read_value());
      end
    end
    above_count = int'(read_value());
    if (above_count > MaxAbove) $fatal(1, "too many above words");
    for (int a = 0; a < above_count; a++) above_word[a] = read_value();
    for (int l = 0; l < Lists; l++) begin
      expected_count[l] = int'(read_value());
      expected_required[l] = int'(read_value());
      if (expected_count[l] > MaxItems) $fatal(1, "list %0d too long", l);
      for (int i = 0; i < expected_count[l]; i++) begin
        if (l == ListRecords) begin
          count = int'(read_value());
          value = read_value();
          expected[l][i] = {count[0], count[0] ? 64'd0 : value};
        end else if (l >= ListDone0) begin
          value = read_value();
          expected[l][i] = {51'd0, 7'(value), 7'(read_value())};
        end else begin
          expected[l][i] = {1'b0, read_value()};
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      expected_status[p] = 4'(read_value());
      expected_row[p] = 7'(read_value());
      expected_column[p] = 7'(read_value());
      expected_mandatory[p] = read_value() != 0;
    end
    if ((read_value() != CaseEnd) || (read_value() != 64'(index_expected))) begin
      $fatal(1, "cases.txt: case %0d does not end where its fields do", index_expected);
    end
  endtask

  // ===========================================================================
  // Final checks of a case
  // ===========================================================================
  localparam string ListName[Lists] = '{
      "CU descriptors",
      "below properties",
      "records",
      "partition 0 CTU done",
      "partition 1 CTU done"
  };

  task automatic check_case(input string name);
    for (int l = 0; l < Lists; l++) begin
      if (received[l] < expected_required[l]) begin
        $error("%s: %0d %s received, %0d required", name, received[l], ListName[l],
               expected_required[l]);
        failures++;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (errors_seen[p] > 1) begin
        $error("%s: partition %0d reported %0d errors", name, p, errors_seen[p]);
        failures++;
      end
      if (errors_seen[p] != 0) begin
        if (expected_status[p] == 4'd0) begin
          $error("%s: partition %0d reported status %0d at (%0d, %0d), the model has none", name,
                 p, seen_status[p], seen_row[p], seen_column[p]);
          failures++;
        end else if ({seen_status[p], seen_row[p], seen_column[p]} !==
                     {expected_status[p], expected_row[p], expected_column[p]}) begin
          $error(
              "%s: partition %0d reported status %0d at (%0d, %0d), the model gives %0d at (%0d, %0d)",
              name, p, seen_status[p], seen_row[p], seen_column[p], expected_status[p],
              expected_row[p], expected_column[p]);
          failures++;
        end
      end else if (expected_mandatory[p]) begin
        $error("%s: partition %0d reported no error, the model gives %0d at (%0d, %0d)", name, p,
               expected_status[p], expected_row[p], expected_column[p]);
        failures++;
      end
    end
    if (final_valid != stop_valid ||
        (final_valid && ({final_row, final_column, final_rank} !==
                         {stop_row, stop_column, stop_rank}))) begin
      $error("%s: stop point %0d (%0d, %0d, %0d), the model gives %0d (%0d, %0d, %0d)", name,
             stop_valid, stop_row, stop_column, stop_rank, final_valid, final_row, final_column,
             final_rank);
      failures++;
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Load the banks and rewind the bits, then start the slice
  task automatic begin_slice();
    @(negedge clk);
    case_begin = 1'b1;
    @(negedge clk);
    case_begin  = 1'b0;
    slice_start = 1'b1;
    @(negedge clk);
    slice_start = 1'b0;
    running = 1'b1;
  endtask

  initial begin
    int cases;
    int names;
    string name;
    logic reset_first;
    int interrupt;
    longint start_cycle;
    longint cycles;
    longint finish_cycle[2];
    int count;

    file = $fopen("cases.txt", "r");
    if (file == 0) $fatal(1, "cases.txt not found");
    names = $fopen("case_names.txt", "r");
    if (names == 0) $fatal(1, "case_names.txt not found");
    cases = int'(read_value());
    if (cases == 0) $fatal(1, "cases.txt holds no case");

    for (int c = 0; c < cases; c++) begin
      count = $fscanf(names, "%s", name);
      if (count != 1) $fatal(1, "case_names.txt ended early");
      read_case(c, reset_first, interrupt);
      if (reset_first || (c == 0)) apply_reset();
      begin_slice();
      start_cycle = cycle;

      // Reset under traffic, then the same slice again from the start
      if (interrupt != 0) begin
        repeat (interrupt) @(negedge clk);
        $display("%s: reset after %0d cycles, %0d CU descriptors and %0d records out", name,
                 interrupt, received[ListCus], received[ListRecords]);
        running = 1'b0;
        apply_reset();
        begin_slice();
        start_cycle = cycle;
      end

      finish_cycle[0] = 0;
      finish_cycle[1] = 0;
      while (!(slice_done[0] && slice_done[1])) begin
        @(posedge clk);
        for (int p = 0; p < 2; p++) begin
          if (slice_done[p] && (finish_cycle[p] == 0)) finish_cycle[p] = cycle - start_cycle;
        end
        if (cycle - start_cycle > CaseCycles) begin
          $fatal(1, "%s: no slice_done after %0d cycles", name, CaseCycles);
        end
      end
      cycles  = cycle - start_cycle;
      running = 1'b0;
      repeat (4) @(posedge clk);
      check_case(name);
      if (measure) begin
        for (int p = 0; p < 2; p++) begin
          $display("%s: partition %0d decoded %0d bins in %0d cycles, %0.3f bins per cycle", name,
                   p, bins_total[p], finish_cycle[p],
                   real'(bins_total[p]) / real'(finish_cycle[p]));
        end
        $display("%s: both partitions %0.3f bins per cycle over %0d cycles", name,
                 real'(bins_total[0] + bins_total[1]) / real'(cycles), cycles);
      end
      $display("case %0d %s: %0d CU descriptors, %0d records, errors %0d %0d", c, name,
               received[ListCus], received[ListRecords], errors_seen[0], errors_seen[1]);
    end

    $fclose(file);
    $fclose(names);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d checks failed", failures);
    end
    $finish;
  end

endmodule

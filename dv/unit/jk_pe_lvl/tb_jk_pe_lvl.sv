// =============================================================================
// tb_jk_pe_lvl.sv
// Unit testbench of partition 4
// =============================================================================

`include "jk_defs.vh"

module tb_jk_pe_lvl;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int MaxBytes = 16384;
  localparam int MaxTokens = 8192;
  localparam int MaxRecords = 32768;
  localparam int MaxCtus = 256;
  localparam int BankDepth = 128;
  localparam int BankWords = 15;
  localparam int CaseCycles = 1000000;
  localparam longint WatchdogCycles = 40000000;
  localparam int QuietCycles = 40;
  localparam int ResetEvery = 7;

  localparam int FlagThroughput = 1;
  localparam int FlagStarve = 2;
  localparam int FlagRecordStall = 4;
  localparam logic [63:0] Seed = 64'h4C56_4C34_7462_0001;

  // ===========================================================================
  // Clock, reset and the partition
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                     slice_start = 1'b0;
  logic [              6:0] slice_first_row = 7'd0;
  logic [              3:0] slice_row_step = 4'd1;
  logic [             13:0] slice_ctus = 14'd1;
  logic [              7:0] frame_columns = 8'd1;
  logic [              6:0] frame_rows = 7'd1;
  logic [             10:0] frame_width8 = 11'd8;
  logic [              9:0] frame_height8 = 10'd8;
  logic [`JK_BIN_CAP_W-1:0] bin_cap = '1;
  logic                     stop_valid = 1'b0;
  logic [              6:0] stop_row = 7'd0;
  logic [              6:0] stop_column = 7'd0;
  logic [              2:0] stop_rank = 3'd0;
  logic                     ctu_done_valid;
  logic [              6:0] ctu_done_row;
  logic [              6:0] ctu_done_column;
  logic                     error_valid;
  logic [              3:0] error_status;
  logic [              6:0] error_row;
  logic [              6:0] error_column;
  logic                     slice_done;
  logic [              2:0] bins_decoded;
  logic                     s_token_valid = 1'b0;
  logic                     s_token_ready;
  logic [  `JK_TOKEN_W-1:0] s_token_data = '0;
  logic                     m_record_valid;
  logic                     m_record_ready = 1'b0;
  logic [             63:0] m_record_data;
  logic                     m_record_end;
  logic                     bank_read_enable;
  logic [              6:0] bank_read_address;
  logic [             63:0] bank_read_data;
  logic                     bank_write_enable;
  logic [              6:0] bank_write_address;
  logic [             63:0] bank_write_data;
  logic [             31:0] bits_window = '0;
  logic [              5:0] bits_valid = '0;
  logic [             31:0] bits_past_end = '0;
  logic [             31:0] bits_poison_window = '0;
  logic [             31:0] bits_poison_read = '0;
  logic                     bits_length_zero = 1'b0;
  logic                     bits_at_end = 1'b0;
  logic [              5:0] bits_consume;

  jk_pe_lvl dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_start       (slice_start),
      .slice_first_row   (slice_first_row),
      .slice_row_step    (slice_row_step),
      .slice_ctus        (slice_ctus),
      .frame_columns     (frame_columns),
      .frame_rows        (frame_rows),
      .frame_width8      (frame_width8),
      .frame_height8     (frame_height8),
      .bin_cap           (bin_cap),
      .stop_valid        (stop_valid),
      .stop_row          (stop_row),
      .stop_column       (stop_column),
      .stop_rank         (stop_rank),
      .ctu_done_valid    (ctu_done_valid),
      .ctu_done_row      (ctu_done_row),
      .ctu_done_column   (ctu_done_column),
      .error_valid       (error_valid),
      .error_status      (error_status),
      .error_row         (error_row),
      .error_column      (error_column),
      .slice_done        (slice_done),
      .bins_decoded      (bins_decoded),
      .s_token_valid     (s_token_valid),
      .s_token_ready     (s_token_ready),
      .s_token_data      (s_token_data),
      .m_record_valid    (m_record_valid),
      .m_record_ready    (m_record_ready),
      .m_record_data     (m_record_data),
      .m_record_end      (m_record_end),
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
      .decoder_settle    (1'b0),
      .decoder_range     (),
      .decoder_offset    (),
      .decoder_restore_valid(1'b0),
      .decoder_restore_range(9'd0),
      .decoder_restore_offset(9'd0)
  );

  // ===========================================================================
  // Random numbers (xorshift, the same in every simulator)
  // ===========================================================================
  logic [63:0] random_state = Seed;

  function automatic logic [63:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // ===========================================================================
  // Context bank: registered read, a write forwarded to a read of its address
  // ===========================================================================
  logic [63:0] bank             [BankDepth];
  logic [63:0] bank_init        [BankDepth];
  logic        bank_load = 1'b0;

  always @(posedge clk) begin
    if (bank_load) begin
      for (int i = 0; i < BankDepth; i++) bank[i] <= bank_init[i];
    end else if (bank_write_enable) begin
      bank[bank_write_address] <= bank_write_data;
    end
    if (bank_read_enable) begin
      if (bank_write_enable && bank_write_address == bank_read_address) begin
        bank_read_data <= bank_write_data;
      end else begin
        bank_read_data <= bank[bank_read_address];
      end
    end
  end

  // ===========================================================================
  // Case data
  // ===========================================================================
  int            case_flags;
  int            case_first_row;
  int            case_step;
  int            case_ctus;
  int            case_columns;
  int            case_bin_cap;
  int            case_length;
  int            case_bytes;
  int            poison_count;
  int            token_count;
  int            case_stop_valid;
  int            case_stop_row;
  int            case_stop_column;
  int            case_stop_rank;
  int            case_stop_delay;
  int            expect_error;
  int            expect_status;
  int            expect_row;
  int            expect_column;
  int            done_ctus;
  longint        expect_bins;

  logic   [ 7:0] data                [  MaxBytes];
  logic   [ 3:0] poison_status       [  MaxBytes];
  logic   [ 1:0] token_kind          [ MaxTokens];
  logic   [63:0] token_payload       [ MaxTokens];
  int            ctu_row             [   MaxCtus];
  int            ctu_column          [   MaxCtus];
  int            ctu_records         [   MaxCtus];
  int            ctu_offset          [   MaxCtus];
  logic   [63:0] records             [MaxRecords];

  int            file;
  int            errors = 0;
  int            cases_run = 0;
  longint        cycle = 0;
  longint        records_checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_pe_lvl: watchdog after %0d cycles", cycle);
  end

  function automatic logic [63:0] read_word();
    logic [63:0] value;
    int          count;
    count = $fscanf(file, "%h", value);
    if (count != 1) $fatal(1, "tb_jk_pe_lvl: vectors.txt ends early");
    return value;
  endfunction

  task automatic read_case();
    logic [63:0] word;
    int          total;
    case_flags       = int'(read_word());
    case_first_row   = int'(read_word());
    case_step        = int'(read_word());
    case_ctus        = int'(read_word());
    case_columns     = int'(read_word());
    case_bin_cap     = int'(read_word());
    case_length      = int'(read_word());
    case_bytes       = int'(read_word());
    poison_count     = int'(read_word());
    token_count      = int'(read_word());
    case_stop_valid  = int'(read_word());
    case_stop_row    = int'(read_word());
    case_stop_column = int'(read_word());
    case_stop_rank   = int'(read_word());
    case_stop_delay  = int'(read_word());
    expect_error     = int'(read_word());
    expect_status    = int'(read_word());
    expect_row       = int'(read_word());
    expect_column    = int'(read_word());
    done_ctus        = int'(read_word());
    expect_bins      = longint'(read_word());
    if (case_bytes > MaxBytes || token_count > MaxTokens || done_ctus > MaxCtus) begin
      $fatal(1, "tb_jk_pe_lvl: case larger than the testbench holds");
    end
    for (int i = 0; i < MaxBytes; i++) begin
      data[i] = 8'd0;
      poison_status[i] = 4'd0;
    end
    for (int i = 0; i < case_bytes; i++) data[i] = 8'(read_word());
    for (int i = 0; i < poison_count; i++) begin
      word = read_word();
      poison_status[int'(word)] = 4'(read_word());
    end
    for (int i = 0; i < BankDepth; i++) bank_init[i] = '0;
    for (int i = 0; i < BankWords; i++) bank_init[i] = read_word();
    for (int i = 0; i < token_count; i++) begin
      token_kind[i]    = 2'(read_word());
      token_payload[i] = read_word();
    end
    total = 0;
    for (int i = 0; i < done_ctus; i++) begin
      ctu_row[i]     = int'(read_word());
      ctu_column[i]  = int'(read_word());
      ctu_records[i] = int'(read_word());
      ctu_offset[i]  = total;
      if (total + ctu_records[i] > MaxRecords) $fatal(1, "tb_jk_pe_lvl: too many records");
      for (int j = 0; j < ctu_records[i]; j++) records[total+j] = read_word();
      total += ctu_records[i];
    end
  endtask

  // ===========================================================================
  // Substream bits, as the front end delivers them
  // ===========================================================================
  longint consumed;
  longint delivered;

  function automatic logic stream_bit(longint position);
    longint index;
    index = position >> 3;
    if (index >= case_length || index >= MaxBytes) return 1'b0;
    return data[index][7-(position&7)];
  endfunction

  // Bits at or past 8 x L are always there; earlier ones arrive in bursts
  task automatic drive_window();
    longint limit;
    longint available;
    longint position;
    logic [3:0] poison;
    limit = 8 * longint'(case_length);
    if ((case_flags & FlagThroughput) != 0) begin
      delivered = limit;
    end else if ((case_flags & FlagStarve) != 0) begin
      if (random_below(2) != 0) delivered = delivered + random_below(4);
      if (delivered > limit) delivered = limit;
    end else if (random_below(3) != 0) begin
      delivered = delivered + random_below(48);
      if (delivered > limit) delivered = limit;
    end
    available = (delivered >= limit) ? 64 : delivered - consumed;
    if (available < 0) $fatal(1, "tb_jk_pe_lvl: consumed past the delivered bits");
    bits_valid <= (available > 32) ? 6'd32 : 6'(available);
    for (int i = 0; i < 32; i++) begin
      position = consumed + i;
      if (i < available) begin
        poison = (position < limit) ? poison_status[position>>3] : 4'd0;
        bits_window[31-i]        <= stream_bit(position);
        bits_past_end[31-i]      <= position >= limit;
        bits_poison_window[31-i] <= poison == `JK_STATUS_WINDOW;
        bits_poison_read[31-i]   <= poison == `JK_STATUS_READ;
      end else begin
        bits_window[31-i]        <= random_below(2) == 0;
        bits_past_end[31-i]      <= 1'b0;
        bits_poison_window[31-i] <= random_below(4) == 0;
        bits_poison_read[31-i]   <= random_below(4) == 0;
      end
    end
    bits_length_zero <= case_length == 0;
    bits_at_end      <= (consumed > limit - 8) && (consumed <= limit);
  endtask

  // ===========================================================================
  // One case
  // ===========================================================================
  task automatic run_case();
    int     token_index;
    int     token_gap;
    int     markers;
    int     dones;
    int     in_ctu;
    int     required;
    int     quiet;
    int     partial;
    logic   error_seen;
    logic   finished;
    longint start_cycle;
    longint end_cycle;
    longint bin_total;
    logic   throughput;

    throughput = (case_flags & FlagThroughput) != 0;

    // Fresh bank, bits and stop point
    @(negedge clk);
    bank_load <= 1'b1;
    consumed  = 0;
    delivered = 0;
    drive_window();
    stop_valid <= 1'b0;
    @(negedge clk);
    bank_load       <= 1'b0;
    slice_first_row <= 7'(case_first_row);
    slice_row_step  <= 4'(case_step);
    slice_ctus      <= 14'(case_ctus);
    frame_columns   <= 8'(case_columns);
    bin_cap         <= `JK_BIN_CAP_W'(case_bin_cap);
    slice_start     <= 1'b1;
    if (case_stop_valid != 0 && case_stop_delay == 0) begin
      stop_valid  <= 1'b1;
      stop_row    <= 7'(case_stop_row);
      stop_column <= 7'(case_stop_column);
      stop_rank   <= 3'(case_stop_rank);
    end
    drive_window();
    @(posedge clk);
    start_cycle = cycle;
    consumed    = consumed + bits_consume;

    // CTUs that must finish
    required = done_ctus;
    if (case_stop_valid != 0 && case_stop_delay != 0) begin
      required = 0;
      for (int i = 0; i < done_ctus; i++) begin
        if (ctu_row[i] < case_stop_row || (ctu_row[i] == case_stop_row &&
            (ctu_column[i] < case_stop_column ||
             (ctu_column[i] == case_stop_column && 4 < case_stop_rank)))) begin
          required = i + 1;
        end
      end
    end

    token_index = 0;
    token_gap   = 0;
    markers     = 0;
    dones       = 0;
    in_ctu      = 0;
    partial     = 0;
    quiet       = 0;
    bin_total   = 0;
    error_seen  = 1'b0;
    finished    = 1'b0;
    end_cycle   = 0;

    while (quiet < QuietCycles) begin
      // Drive
      @(negedge clk);
      slice_start <= 1'b0;
      drive_window();
      if (case_stop_valid != 0 && case_stop_delay != 0 &&
          cycle - start_cycle >= longint'(case_stop_delay)) begin
        stop_valid  <= 1'b1;
        stop_row    <= 7'(case_stop_row);
        stop_column <= 7'(case_stop_column);
        stop_rank   <= 3'(case_stop_rank);
      end
      if (!s_token_valid) begin
        if (token_gap > 0) begin
          token_gap--;
        end else if (token_index < token_count) begin
          s_token_valid <= 1'b1;
          s_token_data  <= {token_kind[token_index], token_payload[token_index]};
        end
      end
      if ((case_flags & FlagRecordStall) != 0) begin
        m_record_ready <= random_below(16) == 0;
      end else begin
        m_record_ready <= throughput || (random_below(10) < 7);
      end

      // Sample
      @(posedge clk);
      consumed = consumed + bits_consume;
      bin_total += bins_decoded;

      if (s_token_valid && s_token_ready) begin
        token_index++;
        s_token_valid <= 1'b0;
        token_gap = throughput ? 0 : ((random_below(4) == 0) ? random_below(6) : 0);
      end

      if (m_record_valid && m_record_ready) begin
        if (finished) begin
          $error("tb_jk_pe_lvl: case %0d: record after slice_done", cases_run);
          errors++;
        end
        if (m_record_end) begin
          if (markers >= done_ctus) begin
            $error("tb_jk_pe_lvl: case %0d: end marker of CTU %0d, only %0d expected", cases_run,
                   markers, done_ctus);
            errors++;
          end else if (in_ctu != ctu_records[markers]) begin
            $error("tb_jk_pe_lvl: case %0d CTU (%0d, %0d): %0d records, expected %0d", cases_run,
                   ctu_row[markers], ctu_column[markers], in_ctu, ctu_records[markers]);
            errors++;
          end
          markers++;
          in_ctu = 0;
        end else begin
          if (markers < done_ctus && in_ctu < ctu_records[markers]) begin
            if (m_record_data !== records[ctu_offset[markers]+in_ctu]) begin
              $error("tb_jk_pe_lvl: case %0d CTU (%0d, %0d) record %0d: %h, expected %h",
                     cases_run, ctu_row[markers], ctu_column[markers], in_ctu, m_record_data,
                     records[ctu_offset[markers]+in_ctu]);
              errors++;
            end
            records_checked++;
          end else if (markers >= done_ctus) begin
            partial++;
          end
          in_ctu++;
        end
      end

      if (ctu_done_valid) begin
        if (dones >= done_ctus) begin
          $error("tb_jk_pe_lvl: case %0d: CTU (%0d, %0d) done, only %0d expected", cases_run,
                 ctu_done_row, ctu_done_column, done_ctus);
          errors++;
        end else if (int'(ctu_done_row) != ctu_row[dones] ||
                     int'(ctu_done_column) != ctu_column[dones]) begin
          $error("tb_jk_pe_lvl: case %0d: CTU (%0d, %0d) done, expected (%0d, %0d)", cases_run,
                 ctu_done_row, ctu_done_column, ctu_row[dones], ctu_column[dones]);
          errors++;
        end
        dones++;
      end

      if (error_valid) begin
        if (error_seen || expect_error == 0) begin
          $error("tb_jk_pe_lvl: case %0d: unexpected error %0d at (%0d, %0d)", cases_run,
                 error_status, error_row, error_column);
          errors++;
        end else if (int'(error_status) != expect_status || int'(error_row) != expect_row ||
                     int'(error_column) != expect_column) begin
          $error("tb_jk_pe_lvl: case %0d: error %0d at (%0d, %0d), expected %0d at (%0d, %0d)",
                 cases_run, error_status, error_row, error_column, expect_status, expect_row,
                 expect_column);
          errors++;
        end
        error_seen = 1'b1;
      end

      if (slice_done && !finished) begin
        finished  = 1'b1;
        end_cycle = cycle;
      end
      if (finished) quiet++;
      if (cycle - start_cycle > CaseCycles) begin
        $fatal(1, "tb_jk_pe_lvl: case %0d stalled: %0d of %0d tokens, %0d CTUs ended", cases_run,
               token_index, token_count, markers);
      end
    end

    // Outcome
    if (case_stop_valid != 0 && case_stop_delay != 0) begin
      if (markers < required || dones < required) begin
        $error("tb_jk_pe_lvl: case %0d: %0d CTUs ended and %0d done, %0d required", cases_run,
               markers, dones, required);
        errors++;
      end
    end else if (markers != done_ctus || dones != done_ctus) begin
      $error("tb_jk_pe_lvl: case %0d: %0d CTUs ended and %0d done, expected %0d", cases_run,
             markers, dones, done_ctus);
      errors++;
    end
    if (expect_error != 0 && !error_seen) begin
      $error("tb_jk_pe_lvl: case %0d: error %0d at (%0d, %0d) not raised", cases_run,
             expect_status, expect_row, expect_column);
      errors++;
    end
    if (expect_bins != 0 && bin_total != expect_bins) begin
      $error("tb_jk_pe_lvl: case %0d: %0d bins decoded, expected %0d", cases_run, bin_total,
             expect_bins);
      errors++;
    end
    if (s_token_valid && expect_error == 0 && case_stop_valid == 0) begin
      $error("tb_jk_pe_lvl: case %0d: token %0d of %0d left", cases_run, token_index, token_count);
      errors++;
    end
    s_token_valid <= 1'b0;
    stop_valid    <= 1'b0;
    if (throughput) begin
      $display("tb_jk_pe_lvl: dense slice: %0d bins in %0d cycles, %0d.%02d bins per cycle",
               bin_total, end_cycle - start_cycle, bin_total / (end_cycle - start_cycle),
               (100 * bin_total / (end_cycle - start_cycle)) % 100);
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  int case_total;

  initial begin
    file = $fopen("vectors.txt", "r");
    if (file == 0) $fatal(1, "tb_jk_pe_lvl: vectors.txt not found");
    case_total = int'(read_word());

    for (int i = 0; i < case_total; i++) begin
      read_case();
      if (i % ResetEvery == 0) begin
        @(negedge clk);
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        rst_n <= 1'b1;
        repeat (2) @(negedge clk);
      end
      run_case();
      cases_run++;
    end
    $fclose(file);

    $display("tb_jk_pe_lvl: %0d cases, %0d records checked", cases_run, records_checked);
    if (errors == 0 && cases_run == case_total && records_checked > 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_jk_ad.sv
// Unit testbench of the arithmetic decoder
// =============================================================================

`include "jk_defs.vh"

module tb_jk_ad;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int MaxBytes = 4096;
  localparam int MaxRequests = 1024;
  localparam int BankDepth = 128;
  localparam int CaseCycles = 100000;
  localparam longint WatchdogCycles = 3000000;
  localparam int QuietCycles = 12;

  localparam int FlagPastEndValid = 1;
  localparam int FlagFullWindow = 2;
  localparam int FlagThroughput = 4;
  localparam int NoRestore = 'hFFFF;
  localparam int RestoreWait = 4;

  // ===========================================================================
  // Clock, reset and the decoder
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic        s_bin_valid = 1'b0;
  logic        s_bin_ready;
  logic [ 1:0] s_bin_kind = 2'd0;
  logic [ 6:0] s_bin_context = 7'd0;
  logic [ 2:0] s_bin_count = 3'd0;
  logic        m_bin_valid;
  logic [ 3:0] m_bin_values;
  logic [ 2:0] m_bin_count;
  logic        m_bin_error;
  logic [ 3:0] m_bin_status;
  logic        bank_read_enable;
  logic [ 6:0] bank_read_address;
  logic [63:0] bank_read_data;
  logic        bank_write_enable;
  logic [ 6:0] bank_write_address;
  logic [63:0] bank_write_data;
  logic [31:0] bits_window = 32'd0;
  logic [ 5:0] bits_valid = 6'd0;
  logic [31:0] bits_past_end = 32'd0;
  logic [31:0] bits_poison_window = 32'd0;
  logic [31:0] bits_poison_read = 32'd0;
  logic        bits_length_zero = 1'b0;
  logic        bits_at_end = 1'b0;
  logic [ 5:0] bits_consume;
  logic        settle = 1'b0;
  logic [ 8:0] state_range;
  logic [ 8:0] state_offset;
  logic        restore_valid = 1'b0;
  logic [ 8:0] restore_range = 9'd0;
  logic [ 8:0] restore_offset = 9'd0;

  jk_ad dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_bin_valid       (s_bin_valid),
      .s_bin_ready       (s_bin_ready),
      .s_bin_kind        (s_bin_kind),
      .s_bin_context     (s_bin_context),
      .s_bin_count       (s_bin_count),
      .m_bin_valid       (m_bin_valid),
      .m_bin_values      (m_bin_values),
      .m_bin_count       (m_bin_count),
      .m_bin_error       (m_bin_error),
      .m_bin_status      (m_bin_status),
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
      .settle            (settle),
      .state_range       (state_range),
      .state_offset      (state_offset),
      .restore_valid     (restore_valid),
      .restore_range     (restore_range),
      .restore_offset    (restore_offset)
  );

  // ===========================================================================
  // Random numbers, the same in every simulator
  // ===========================================================================
  logic [31:0] random_state = 32'h4A4B_4144;

  function automatic int unsigned next_random();
    logic [31:0] x;
    x = random_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    random_state = x;
    return x;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return next_random() % limit;
  endfunction

  // ===========================================================================
  // Context bank: registered read, write forwarded to a read of its address
  // ===========================================================================
  logic [63:0] bank             [BankDepth];
  logic [63:0] bank_init        [BankDepth];
  logic [63:0] bank_final       [BankDepth];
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
  int           case_length;
  int           case_bytes;
  int           case_flags;
  int           poison_count;
  int           request_count;
  int           extra_count;
  int           check_final;
  int           restore_at;
  int           restore_reset;
  int           saved_range;
  int           saved_offset;
  longint       saved_count;
  int           given_range;
  int           given_offset;
  logic   [7:0] data                   [   MaxBytes];
  logic   [3:0] poison_status          [   MaxBytes];
  logic   [1:0] request_kind           [MaxRequests];
  logic   [6:0] request_context        [MaxRequests];
  logic   [2:0] request_count_field    [MaxRequests];
  logic   [3:0] expected_values        [MaxRequests];
  logic   [2:0] expected_count         [MaxRequests];
  logic         expected_error         [MaxRequests];
  logic   [3:0] expected_status        [MaxRequests];
  longint       accept_cycle           [MaxRequests];

  int           file;
  int           errors = 0;
  int           cases_run = 0;
  longint       bins_checked = 0;
  longint       cycle = 0;
  int           waits_total = 0;
  int           restores_run = 0;
  logic         restore_pending = 1'b0;
  int           inits_with_restore = 0;
  logic   [8:0] restore_range_value;
  logic   [8:0] restore_offset_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_ad: watchdog after %0d cycles", cycle);
  end

  function automatic logic [63:0] read_word();
    logic [63:0] value;
    int          count;
    count = $fscanf(file, "%h", value);
    if (count != 1) $fatal(1, "tb_jk_ad: vectors.txt ends early");
    return value;
  endfunction

  task automatic read_case();
    logic [63:0] word;
    case_length   = int'(read_word());
    case_bytes    = int'(read_word());
    case_flags    = int'(read_word());
    poison_count  = int'(read_word());
    request_count = int'(read_word());
    extra_count   = int'(read_word());
    check_final   = int'(read_word());
    restore_at    = int'(read_word());
    restore_reset = int'(read_word());
    saved_range   = int'(read_word());
    saved_offset  = int'(read_word());
    saved_count   = longint'(read_word());
    given_range   = int'(read_word());
    given_offset  = int'(read_word());
    if (case_bytes > MaxBytes || request_count + extra_count > MaxRequests) begin
      $fatal(1, "tb_jk_ad: case larger than the testbench holds");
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
    for (int i = 0; i < BankDepth; i++) bank_init[i] = read_word();
    for (int i = 0; i < request_count; i++) begin
      request_kind[i]        = 2'(read_word());
      request_context[i]     = 7'(read_word());
      request_count_field[i] = 3'(read_word());
      expected_values[i]     = 4'(read_word());
      expected_count[i]      = 3'(read_word());
      expected_error[i]      = 1'(read_word());
      expected_status[i]     = 4'(read_word());
    end
    for (int i = request_count; i < request_count + extra_count; i++) begin
      request_kind[i]        = 2'(read_word());
      request_context[i]     = 7'(read_word());
      request_count_field[i] = 3'(read_word());
    end
    if (check_final != 0) begin
      for (int i = 0; i < BankDepth; i++) bank_final[i] = read_word();
    end
  endtask

  // ===========================================================================
  // Substream bits
  // ===========================================================================
  longint consumed;
  longint delivered;
  longint deliver_limit;

  function automatic logic stream_bit(longint position);
    longint index;
    index = position >> 3;
    if (index >= case_bytes || index >= MaxBytes) return 1'b0;
    return data[index][7-(position&7)];
  endfunction

  function automatic logic [3:0] poison_at(longint position);
    longint index;
    index = position >> 3;
    if (index >= MaxBytes) return 4'd0;
    return poison_status[index];
  endfunction

  // Bits past the valid count carry random values and poison flags
  task automatic drive_window();
    longint available;
    longint position;
    logic [3:0] poison;
    if ((case_flags & FlagFullWindow) != 0) begin
      delivered = deliver_limit;
    end else if (random_below(2) == 0) begin
      delivered = delivered + random_below(22);
      if (delivered > deliver_limit) delivered = deliver_limit;
    end
    available = delivered - consumed;
    if (available < 0) $fatal(1, "tb_jk_ad: consumed past the delivered bits");
    bits_valid <= (available > 32) ? 6'd32 : 6'(available);
    for (int i = 0; i < 32; i++) begin
      position = consumed + i;
      if (i < available) begin
        poison = poison_at(position);
        bits_window[31-i]        <= stream_bit(position);
        bits_poison_window[31-i] <= poison == `JK_STATUS_WINDOW;
        bits_poison_read[31-i]   <= poison == `JK_STATUS_READ;
      end else begin
        bits_window[31-i]        <= random_below(2) == 0;
        bits_poison_window[31-i] <= random_below(4) == 0;
        bits_poison_read[31-i]   <= random_below(4) == 0;
      end
      bits_past_end[31-i] <= position >= 8 * case_length;
    end
    bits_length_zero <= case_length == 0;
    bits_at_end      <= (consumed > 8 * case_length - 8) && (consumed <= 8 * case_length);
  endtask

  // ===========================================================================
  // Restore: read the state out, optionally reset, restart the bits at C
  // ===========================================================================
  task automatic restore_decoder();
    logic [8:0] read_range;
    logic [8:0] read_offset;
    repeat (RestoreWait) begin
      @(negedge clk);
      settle <= 1'b1;
      drive_window();
      @(posedge clk);
      consumed = consumed + bits_consume;
    end
    // A zero-length partition is fresh from its frame reset
    if (case_length == 0) begin
      @(negedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      rst_n <= 1'b1;
    end
    @(negedge clk);
    read_range  = state_range;
    read_offset = state_offset;
    if (int'(read_range) != saved_range || int'(read_offset) != saved_offset ||
        consumed != saved_count) begin
      $error("tb_jk_ad: case %0d restore point %0d: R %0d V %0d C %0d, expected %0d %0d %0d",
             cases_run, restore_at, read_range, read_offset, consumed, saved_range, saved_offset,
             saved_count);
      errors++;
    end
    if (restore_reset != 0 && case_length != 0) begin
      rst_n <= 1'b0;
      @(negedge clk);
      rst_n <= 1'b1;
    end

    // The bit feeder starts again at C with nothing delivered, and the
    // restore goes with the next drive, where the INIT may come with it
    delivered            = consumed;
    restore_pending      = 1'b1;
    restore_range_value  = (case_length == 0) ? 9'(given_range) : read_range;
    restore_offset_value = (case_length == 0) ? 9'(given_offset) : read_offset;
    restores_run++;
  endtask

  // ===========================================================================
  // One case: requests, results and the final bank
  // ===========================================================================
  task automatic run_case();
    int     issue_index;
    int     issue_total;
    int     result_index;
    int     gap;
    int     quiet;
    int     case_start;
    int     waits;
    int     terminates;
    logic   error_seen;
    logic   accepted;
    logic   restore_done;
    longint latency;

    // Fresh bank and substream
    @(negedge clk);
    bank_load <= 1'b1;
    @(negedge clk);
    bank_load <= 1'b0;
    consumed      = 0;
    delivered     = 0;
    deliver_limit = 8 * case_length + (((case_flags & FlagPastEndValid) != 0) ? 64 : 0);

    issue_index   = 0;
    issue_total   = request_count + extra_count;
    result_index  = 0;
    gap           = 0;
    quiet         = 0;
    waits         = 0;
    terminates    = 0;
    error_seen    = 1'b0;
    restore_done  = 1'b0;
    case_start    = int'(cycle);

    while (quiet < QuietCycles) begin
      // Suspend before the restore index once every result is in
      if (!restore_done && issue_index == restore_at && result_index == issue_index &&
          !s_bin_valid) begin
        restore_decoder();
        restore_done = 1'b1;
        case_start   = int'(cycle);
        gap          = int'(random_below(3));
      end

      // Drive; settle is raised at random once the case's INIT is out, where
      // it must change no result
      @(negedge clk);
      settle <= (issue_index > 0) && ((case_flags & FlagThroughput) == 0) && (random_below(4) == 0);
      drive_window();
      restore_valid <= restore_pending;
      if (restore_pending) begin
        restore_range  <= restore_range_value;
        restore_offset <= restore_offset_value;
      end
      restore_pending = 1'b0;
      if (!s_bin_valid) begin
        if (gap > 0) begin
          gap--;
        end else if (issue_index < issue_total && !error_seen &&
                     (issue_index != restore_at || restore_done)) begin
          s_bin_valid   <= 1'b1;
          s_bin_kind    <= request_kind[issue_index];
          s_bin_context <= request_context[issue_index];
          s_bin_count   <= request_count_field[issue_index];
        end
      end

      // Sample
      @(posedge clk);
      accepted = s_bin_valid && s_bin_ready;
      if (s_bin_valid && !s_bin_ready) begin
        waits++;
      end
      consumed = consumed + bits_consume;
      if (m_bin_valid) begin
        if (result_index >= request_count || error_seen) begin
          $error("tb_jk_ad: case %0d: unexpected result %0d", cases_run, result_index);
          errors++;
        end else begin
          if (m_bin_error !== expected_error[result_index] ||
              m_bin_status !== expected_status[result_index] ||
              m_bin_count !== expected_count[result_index] ||
              (!expected_error[result_index] &&
               m_bin_values !== expected_values[result_index])) begin
            $error(
                "tb_jk_ad: case %0d request %0d kind %0d: got values %h count %0d error %0d status %0d, expected %h %0d %0d %0d",
                cases_run, result_index, request_kind[result_index], m_bin_values, m_bin_count,
                m_bin_error, m_bin_status, expected_values[result_index],
                expected_count[result_index], expected_error[result_index],
                expected_status[result_index]);
            errors++;
          end
          // Timing contract with a full window
          latency = cycle - accept_cycle[result_index];
          if ((case_flags & FlagFullWindow) != 0 &&
              ((request_kind[result_index] != `JK_BIN_TERMINATE && latency != 2) ||
               latency > 3)) begin
            $error("tb_jk_ad: case %0d request %0d: result %0d cycles after it was taken",
                   cases_run, result_index, latency);
            errors++;
          end
          if (!m_bin_error) bins_checked += m_bin_count;
          if (m_bin_error) error_seen = 1'b1;
        end
        result_index++;
      end
      if (accepted) begin
        if (restore_valid) inits_with_restore++;
        accept_cycle[issue_index] = cycle;
        if (request_kind[issue_index] == `JK_BIN_TERMINATE) terminates++;
        issue_index++;
        s_bin_valid <= 1'b0;
        if ((case_flags & FlagThroughput) != 0) begin
          gap = 0;
        end else begin
          case (random_below(
              8
          ))
            0, 1, 2, 3: gap = 0;
            4, 5: gap = 1;
            default: gap = 2 + int'(random_below(4));
          endcase
        end
        // Back to back: present the next request in the same cycle
        if (gap == 0 && issue_index < issue_total && !error_seen && issue_index != restore_at) begin
          s_bin_valid   <= 1'b1;
          s_bin_kind    <= request_kind[issue_index];
          s_bin_context <= request_context[issue_index];
          s_bin_count   <= request_count_field[issue_index];
        end
      end

      if ((result_index >= request_count || error_seen) && !s_bin_valid) begin
        quiet++;
      end
      if (int'(cycle) - case_start > CaseCycles) begin
        $fatal(1, "tb_jk_ad: case %0d stalled with %0d of %0d results", cases_run, result_index,
               request_count);
      end
    end

    // A zero-length partition keeps R = 510 and V = 0 through its restore
    if (restore_at != NoRestore && case_length == 0 &&
        (state_range !== 9'd510 || state_offset !== 9'd0)) begin
      $error("tb_jk_ad: case %0d: zero-length decoder took a restore, R %0d V %0d", cases_run,
             state_range, state_offset);
      errors++;
    end
    if (restore_at != NoRestore && !restore_done) begin
      $error("tb_jk_ad: case %0d: restore point %0d never reached", cases_run, restore_at);
      errors++;
    end
    if (result_index != request_count) begin
      $error("tb_jk_ad: case %0d: %0d results, expected %0d", cases_run, result_index,
             request_count);
      errors++;
    end
    if ((case_flags & FlagThroughput) != 0 && waits > terminates) begin
      $error("tb_jk_ad: case %0d: %0d wait cycles in a back-to-back run", cases_run, waits);
      errors++;
    end
    waits_total += waits;

    // Context states after the last write-back
    if (check_final != 0) begin
      for (int i = 0; i < BankDepth; i++) begin
        if (bank[i] !== bank_final[i]) begin
          $error("tb_jk_ad: case %0d context %0d: state %h, expected %h", cases_run, i, bank[i],
                 bank_final[i]);
          errors++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  int case_total;

  initial begin
    file = $fopen("vectors.txt", "r");
    if (file == 0) $fatal(1, "tb_jk_ad: vectors.txt not found");
    case_total = int'(read_word());

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int i = 0; i < case_total; i++) begin
      read_case();
      run_case();
      cases_run++;
    end
    $fclose(file);

    $display(
        "tb_jk_ad: %0d cases, %0d restores (%0d INITs with the restore), %0d bins checked, %0d wait cycles, %0d cycles",
        cases_run, restores_run, inits_with_restore, bins_checked, waits_total, cycle);
    if (errors == 0 && cases_run == case_total && bins_checked > 0 && restores_run > 0 &&
        inits_with_restore > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_jk_ad: %0d errors", errors);
    end
    $finish;
  end

endmodule

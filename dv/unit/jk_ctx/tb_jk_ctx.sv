// =============================================================================
// tb_jk_ctx.sv
// Unit testbench of the context store and image loader
// =============================================================================

`include "jk_defs.vh"

module tb_jk_ctx;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int NumEngines = 4;
  localparam int Gang = 3;
  localparam int Partitions = 5;
  localparam int Reads = 16;
  localparam int BudgetCycles = 300;
  localparam int BudgetLatency = 200;
  localparam longint WatchdogCycles = 400000;
  localparam int LoadCycles = 20000;

  localparam int Bases[Partitions] = '{0, 16, 32, 96, 192};
  localparam int Counts[Partitions] = '{15, 7, 64, 94, 15};

  // ===========================================================================
  // Clock, reset and a gang of three, engine 0 issuing
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [      Gang-1:0] load_start = '0;
  logic [          39:0] load_address = '0;
  logic [           3:0] load_channel = '0;
  logic [NumEngines-1:0] load_mask = '0;
  logic [      Gang-1:0] load_done;
  logic [      Gang-1:0] load_error;
  logic [           3:0] load_status                 [Gang];
  logic [      Gang-1:0] m_read_valid;
  logic                  m_read_ready = 1'b0;
  logic [          39:0] m_read_address              [Gang];
  logic [      Gang-1:0] m_read_beats;
  logic [           3:0] m_read_channel              [Gang];
  logic [NumEngines-1:0] m_read_mask                 [Gang];
  logic                  return_valid = 1'b0;
  logic [           2:0] return_kind = '0;
  logic [      Gang-1:0] return_mine = '0;
  logic [         255:0] return_data = '0;
  logic                  return_poison = 1'b0;
  logic                  return_poison_window = 1'b0;
  logic [           4:0] bank_read_enable            [Gang];
  logic [          34:0] bank_read_address           [Gang];
  logic [         319:0] bank_read_data              [Gang];
  logic [           4:0] bank_write_enable           [Gang];
  logic [          34:0] bank_write_address          [Gang];
  logic [         319:0] bank_write_data             [Gang];

  for (genvar engine = 0; engine < Gang; engine++) begin : g_engine
    jk_ctx #(
        .NUM_ENGINES(NumEngines)
    ) dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .load_start          (load_start[engine]),
        .load_issue          (engine == 0),
        .load_address        (load_address),
        .load_channel        (load_channel),
        .load_mask           (load_mask),
        .load_done           (load_done[engine]),
        .load_error          (load_error[engine]),
        .load_status         (load_status[engine]),
        .m_read_valid        (m_read_valid[engine]),
        .m_read_ready        (engine == 0 ? m_read_ready : 1'b0),
        .m_read_address      (m_read_address[engine]),
        .m_read_beats        (m_read_beats[engine]),
        .m_read_channel      (m_read_channel[engine]),
        .m_read_mask         (m_read_mask[engine]),
        .return_valid        (return_valid),
        .return_kind         (return_kind),
        .return_mine         (return_mine[engine]),
        .return_data         (return_data),
        .return_poison       (return_poison),
        .return_poison_window(return_poison_window),
        .bank_read_enable    (bank_read_enable[engine]),
        .bank_read_address   (bank_read_address[engine]),
        .bank_read_data      (bank_read_data[engine]),
        .bank_write_enable   (bank_write_enable[engine]),
        .bank_write_address  (bank_write_address[engine]),
        .bank_write_data     (bank_write_data[engine])
    );
  end

  // ===========================================================================
  // Random numbers, the same in every simulator
  // ===========================================================================
  logic [31:0] random_state = 32'h4A4B_4354;

  function automatic logic [31:0] next_random();
    logic [31:0] x;
    x = random_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    random_state = x;
    return x;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % limit);
  endfunction

  function automatic logic [63:0] random_64();
    return {next_random(), next_random()};
  endfunction

  // ===========================================================================
  // Image and the bank word each image word must give
  // ===========================================================================
  logic [31:0] image[256];

  function automatic logic [63:0] expected_word(logic [31:0] word);
    int estimate;
    int m;
    int mps;
    int q;
    estimate = int'(word[14:0]);
    m = 2 * (estimate >> 9);
    mps = (m >= 64) ? 1 : 0;
    q = mps ? 127 - m : m;
    return 64'(estimate) | (64'(estimate) << 15) | (64'(word[19:16]) << 30) |
        (64'(word[23:20]) << 34) | (64'(mps) << 38) | (64'(q >> 1) << 39) |
        (64'(3 * (q >> 1)) << 44);
  endfunction

  // ===========================================================================
  // Memory: engine 0's reads return in issue order, with foreign beats between
  // ===========================================================================
  int            errors = 0;
  longint        cycle = 0;

  // Settings of the running load
  int            fixed_latency;
  int            ready_percent;
  int            gap_percent;
  int            noise_percent;
  logic   [15:0] poison_lines;
  logic   [15:0] poison_window_lines;

  // Reads taken: line and the cycle its first beat may return
  int            queue_line          [$];
  longint        queue_time          [$];
  int            beat_half = 0;
  logic   [15:0] lines_read;
  int            reads_taken;
  longint        first_request;
  int            first_poison_status;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_ctx: watchdog after %0d cycles", cycle);
  end

  // Take reads
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_read_valid[0] && first_request < 0) first_request = cycle;
      if (m_read_valid[1] || m_read_valid[2]) begin
        $error("tb_jk_ctx: an engine that does not issue sent a read");
        errors++;
      end
      if (m_read_valid[0] && m_read_ready) begin
        int line;
        line = int'((m_read_address[0] - load_address) >> 6);
        if (m_read_address[0] < load_address || line >= Reads || m_read_address[0][5:0] != 0) begin
          $error("tb_jk_ctx: read of %h outside the image at %h", m_read_address[0], load_address);
          errors++;
        end else if (lines_read[line]) begin
          $error("tb_jk_ctx: line %0d read twice", line);
          errors++;
        end else begin
          lines_read[line] = 1'b1;
        end
        if (m_read_channel[0] !== load_channel || m_read_mask[0] !== load_mask ||
            m_read_beats[0] !== 1'b1) begin
          $error("tb_jk_ctx: read carries channel %0d mask %b beats %0d", m_read_channel[0],
                 m_read_mask[0], m_read_beats[0]);
          errors++;
        end
        reads_taken++;
        queue_line.push_back(line);
        queue_time.push_back(cycle + (fixed_latency > 0 ? fixed_latency : 8 + random_below(300)));
      end
    end
  end

  // Drive the read ready and the return bus after the falling edge
  always @(negedge clk) begin
    m_read_ready <= random_below(100) < ready_percent;
    return_valid <= 1'b0;
    return_poison <= 1'b0;
    return_poison_window <= 1'b0;
    return_mine <= '0;
    if (queue_line.size() != 0 && queue_time[0] <= cycle && random_below(100) >= gap_percent) begin
      int line;
      line = queue_line[0];
      return_valid <= 1'b1;
      return_kind  <= `JK_READ_CONTEXT;
      return_mine  <= '1;
      for (int i = 0; i < 8; i++) begin
        return_data[32*i+:32] <= image[16*line+8*beat_half+i];
      end
      if (poison_lines[line]) begin
        return_poison <= 1'b1;
        return_poison_window <= poison_window_lines[line];
        if (first_poison_status == 0) begin
          first_poison_status = poison_window_lines[line] ? `JK_STATUS_WINDOW : `JK_STATUS_READ;
        end
      end
      if (beat_half == 1) begin
        void'(queue_line.pop_front());
        void'(queue_time.pop_front());
        beat_half = 0;
      end else begin
        beat_half = 1;
      end
    end else if (random_below(100) < noise_percent) begin
      // Beats of other requesters and gangs
      return_valid  <= 1'b1;
      return_data   <= {8{next_random()}};
      return_poison <= random_below(2) == 0;
      if (random_below(2) == 0) begin
        return_kind <= `JK_READ_STREAM_0;
        return_mine <= '1;
      end else begin
        return_kind <= `JK_READ_CONTEXT;
        return_mine <= '0;
      end
    end
  end

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  initial begin
    for (int engine = 0; engine < Gang; engine++) begin
      bank_read_enable[engine]   = '0;
      bank_read_address[engine]  = '0;
      bank_write_enable[engine]  = '0;
      bank_write_address[engine] = '0;
      bank_write_data[engine]    = '0;
    end
  end

  // Words past a bank's contexts hold a marker that a load must not touch
  logic unused_marked[Gang] = '{default: 1'b0};

  function automatic logic [63:0] marker(int partition, int index);
    return {32'hDEAD_0000 | 32'(partition), 32'(index)};
  endfunction

  task automatic mark_unused(int engine);
    for (int partition = 0; partition < Partitions; partition++) begin
      for (int index = Counts[partition]; index < 128; index++) begin
        @(negedge clk);
        bank_write_enable[engine] = 5'b1 << partition;
        bank_write_address[engine][7*partition+:7] = 7'(index);
        bank_write_data[engine][64*partition+:64] = marker(partition, index);
      end
    end
    @(negedge clk);
    bank_write_enable[engine] = '0;
    unused_marked[engine] = 1'b1;
  endtask

  // Every word of every bank against the image, through the read ports
  task automatic check_banks(int engine);
    for (int partition = 0; partition < Partitions; partition++) begin
      for (int index = 0; index < (unused_marked[engine] ? 128 : Counts[partition]); index++) begin
        logic [63:0] expected;
        @(negedge clk);
        bank_read_enable[engine] = 5'b1 << partition;
        bank_read_address[engine][7*partition+:7] = 7'(index);
        @(negedge clk);
        bank_read_enable[engine] = '0;
        expected = index < Counts[partition] ? expected_word(image[Bases[partition]+index]) :
            marker(partition, index);
        if (bank_read_data[engine][64*partition+:64] !== expected) begin
          $error("tb_jk_ctx: engine %0d partition %0d context %0d: %h, expected %h", engine,
                 partition, index, bank_read_data[engine][64*partition+:64], expected);
          errors++;
        end
      end
    end
  endtask

  // Decoder traffic on every bank at once: writes, reads, reads of the word
  // being written, and reads that hold their data
  task automatic exercise_banks(int engine, int cycles);
    logic [63:0] model       [Partitions] [128];
    logic        known       [Partitions] [128];
    logic [63:0] expected    [Partitions];
    logic        expect_valid[Partitions];
    int          checks;
    for (int partition = 0; partition < Partitions; partition++) begin
      for (int index = 0; index < 128; index++) begin
        known[partition][index] = index < Counts[partition];
        model[partition][index] = expected_word(image[Bases[partition]+index]);
      end
      expect_valid[partition] = 1'b0;
    end
    checks = 0;
    repeat (cycles) begin
      @(negedge clk);
      for (int partition = 0; partition < Partitions; partition++) begin
        logic [6:0] read_index;
        logic [6:0] write_index;
        write_index = 7'(random_below(128));
        read_index = random_below(3) == 0 ? write_index : 7'(random_below(128));
        bank_write_enable[engine][partition] = random_below(100) < 40;
        bank_write_address[engine][7*partition+:7] = write_index;
        bank_write_data[engine][64*partition+:64] = random_64();
        bank_read_enable[engine][partition] = random_below(100) < 60;
        bank_read_address[engine][7*partition+:7] = read_index;
      end
      @(posedge clk);
      for (int partition = 0; partition < Partitions; partition++) begin
        logic [6:0] read_index;
        logic [6:0] write_index;
        read_index  = bank_read_address[engine][7*partition+:7];
        write_index = bank_write_address[engine][7*partition+:7];
        // Data of the previous read, held until the next
        if (expect_valid[partition]) begin
          if (bank_read_data[engine][64*partition+:64] !== expected[partition]) begin
            $error("tb_jk_ctx: engine %0d partition %0d: read %h, expected %h", engine, partition,
                   bank_read_data[engine][64*partition+:64], expected[partition]);
            errors++;
          end
          checks++;
        end
        if (bank_read_enable[engine][partition]) begin
          if (bank_write_enable[engine][partition] && write_index == read_index) begin
            expected[partition] = bank_write_data[engine][64*partition+:64];
            expect_valid[partition] = 1'b1;
          end else begin
            expected[partition] = model[partition][read_index];
            expect_valid[partition] = known[partition][read_index];
          end
        end
        if (bank_write_enable[engine][partition]) begin
          model[partition][write_index] = bank_write_data[engine][64*partition+:64];
          known[partition][write_index] = 1'b1;
        end
      end
    end
    @(negedge clk);
    bank_read_enable[engine]  = '0;
    bank_write_enable[engine] = '0;
    unused_marked[engine]     = 1'b0;
    if (checks < cycles) begin
      $error("tb_jk_ctx: only %0d bank reads checked", checks);
      errors++;
    end
  endtask

  // ===========================================================================
  // One load of a fresh image
  // ===========================================================================
  task automatic run_load(int latency, int ready, int gaps, int noise, logic [15:0] poison,
                          logic [15:0] poison_window, int stagger, output int load_time);
    longint done_cycle    [Gang];
    logic   expect_error;
    int     expect_status;

    for (int i = 0; i < 256; i++) image[i] = next_random();
    fixed_latency       = latency;
    ready_percent       = ready;
    gap_percent         = gaps;
    noise_percent       = noise;
    poison_lines        = poison;
    poison_window_lines = poison_window;
    lines_read          = '0;
    reads_taken         = 0;
    first_request       = -1;
    first_poison_status = 0;
    for (int engine = 0; engine < Gang; engine++) done_cycle[engine] = -1;

    @(negedge clk);
    load_address = {24'(next_random()), 10'(next_random()), 6'd0};
    load_channel = 4'(next_random());
    load_mask    = 4'b0111;
    load_start   = 3'b001;
    if (stagger == 0) load_start = 3'b111;
    @(negedge clk);
    load_start = '0;
    if (stagger != 0) begin
      repeat (stagger - 1) @(negedge clk);
      load_start = 3'b110;
      @(negedge clk);
      load_start = '0;
    end

    // Wait for every engine
    while (done_cycle[0] < 0 || done_cycle[1] < 0 || done_cycle[2] < 0) begin
      @(posedge clk);
      for (int engine = 0; engine < Gang; engine++) begin
        if (load_done[engine] && done_cycle[engine] < 0) done_cycle[engine] = cycle;
      end
      if (first_request >= 0 && cycle - first_request > LoadCycles) begin
        $fatal(1, "tb_jk_ctx: load not done after %0d cycles (%0d reads taken)", LoadCycles,
               reads_taken);
      end
    end
    load_time = int'(done_cycle[0] - first_request);

    if (reads_taken != Reads || lines_read != 16'hFFFF) begin
      $error("tb_jk_ctx: %0d reads covering lines %b", reads_taken, lines_read);
      errors++;
    end
    expect_error  = first_poison_status != 0;
    expect_status = first_poison_status;
    for (int engine = 0; engine < Gang; engine++) begin
      if (load_error[engine] !== expect_error ||
          (expect_error && load_status[engine] !== 4'(expect_status))) begin
        $error("tb_jk_ctx: engine %0d: error %0d status %0d, expected %0d %0d", engine,
               load_error[engine], load_status[engine], expect_error, expect_status);
        errors++;
      end
      check_banks(engine);
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int load_time;
    int loads;

    fixed_latency = 1;
    ready_percent = 100;
    gap_percent = 0;
    noise_percent = 0;
    poison_lines = '0;
    poison_window_lines = '0;
    first_request = -1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Load time at a fixed 200-cycle latency, every read taken at once
    run_load(BudgetLatency, 100, 0, 0, '0, '0, 0, load_time);
    $display("tb_jk_ctx: load time %0d cycles from the first request at a %0d-cycle latency",
             load_time, BudgetLatency);
    if (load_time > BudgetCycles) begin
      $error("tb_jk_ctx: load time %0d cycles exceeds %0d", load_time, BudgetCycles);
      errors++;
    end

    // Beats back to back on the bus, the deepest staging
    run_load(3, 100, 0, 0, '0, '0, 1, load_time);
    $display("tb_jk_ctx: load time %0d cycles at a 3-cycle latency", load_time);
    exercise_banks(0, 3000);
    for (int engine = 0; engine < Gang; engine++) mark_unused(engine);

    // Random latency, read backpressure, gaps, foreign beats and poison
    loads = 2;
    for (int i = 0; i < 10; i++) begin
      logic [15:0] poison;
      logic [15:0] poison_window;
      poison = '0;
      poison_window = 16'(next_random());
      if (i % 3 == 1) poison[random_below(16)] = 1'b1;
      if (i % 3 == 2) begin
        poison[random_below(16)] = 1'b1;
        poison[random_below(16)] = 1'b1;
      end
      run_load(i % 4 == 0 ? 200 : 0, 30 + random_below(71), random_below(60), random_below(40),
               poison, poison_window, random_below(4), load_time);
      $display("tb_jk_ctx: load %0d time %0d cycles, status %0d", loads, load_time, load_status[0]);
      if (i % 3 == 0) begin
        int engine;
        engine = random_below(Gang);
        exercise_banks(engine, 500);
        mark_unused(engine);
      end
      loads++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_jk_ctx: %0d errors", errors);
    end
    $finish;
  end

endmodule

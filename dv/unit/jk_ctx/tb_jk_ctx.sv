// =============================================================================
// tb_jk_ctx.sv
// Unit testbench of the context store, its loader and the staging unit
// =============================================================================

`include "jk_defs.vh"

module tb_jk_ctx;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int NumEngines = 4;
  localparam int Gang = 3;
  localparam int Single = 3;
  localparam int Partitions = 5;
  localparam int Reads = 16;
  localparam int StateW = `JK_CONTEXT_STATE_W;
  localparam int IndexW = `JK_CONTEXT_INDEX_W;
  localparam int BudgetCycles = 300;
  localparam int BudgetLatency = 200;
  localparam int TurnCycles = 2;
  localparam int AheadCycles = 305;
  localparam longint WatchdogCycles = 600000;
  localparam int LoadCycles = 20000;

  localparam int Bases[Partitions] = '{0, 16, 32, 96, 192};
  localparam int Counts[Partitions] = '{15, 7, 64, 94, 15};

  // Engines 0 to 2 form one gang and engine 3 a gang of its own
  localparam logic [NumEngines-1:0] GangMask = 4'b0111;
  localparam logic [NumEngines-1:0] SingleMask = 4'b1000;

  // ===========================================================================
  // Clock, reset, four engines and the staging unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [        NumEngines-1:0] load_start = '0;
  logic [        NumEngines-1:0] load_issue = '0;
  logic [                  39:0] load_address                [NumEngines];
  logic [                   3:0] load_channel                [NumEngines];
  logic [        NumEngines-1:0] load_mask                   [NumEngines];
  logic [        NumEngines-1:0] load_done;
  logic [        NumEngines-1:0] load_error;
  logic [                   3:0] load_status                 [NumEngines];
  logic [        NumEngines-1:0] image_request;
  logic [        NumEngines-1:0] image_grant;
  logic [        NumEngines-1:0] m_read_valid;
  logic [        NumEngines-1:0] m_read_ready = '0;
  logic [                  39:0] m_read_address              [NumEngines];
  logic [        NumEngines-1:0] m_read_beats;
  logic [                   3:0] m_read_channel              [NumEngines];
  logic [        NumEngines-1:0] m_read_mask                 [NumEngines];
  logic                          return_valid = 1'b0;
  logic [                   2:0] return_kind = '0;
  logic [        NumEngines-1:0] return_engine_mask = '0;
  logic [                 255:0] return_data = '0;
  logic                          return_poison = 1'b0;
  logic                          return_poison_window = 1'b0;
  logic [        NumEngines-1:0] image_mask;
  logic [   `JK_IMAGE_LANES-1:0] image_write_enable;
  logic [ Partitions*IndexW-1:0] image_write_index;
  logic [`JK_IMAGE_FIELDS_W-1:0] image_write_fields;
  logic                          image_written;
  logic [        Partitions-1:0] bank_read_enable            [NumEngines];
  logic [ Partitions*IndexW-1:0] bank_read_address           [NumEngines];
  logic [ Partitions*StateW-1:0] bank_read_data              [NumEngines];
  logic [        Partitions-1:0] bank_write_enable           [NumEngines];
  logic [ Partitions*IndexW-1:0] bank_write_address          [NumEngines];
  logic [ Partitions*StateW-1:0] bank_write_data             [NumEngines];
  logic                          save_read_enable            [NumEngines];
  logic [                   7:0] save_read_index             [NumEngines];
  logic [                  29:0] save_read_data              [NumEngines];
  logic                          restore_write_enable        [NumEngines];
  logic [                   7:0] restore_write_index         [NumEngines];
  logic [                  29:0] restore_write_data          [NumEngines];

  jk_ctx_stage #(
      .NUM_ENGINES(NumEngines)
  ) stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_request      (image_request),
      .load_grant        (image_grant),
      .return_valid      (return_valid),
      .return_kind       (return_kind),
      .return_engine_mask(return_engine_mask),
      .return_data       (return_data),
      .image_mask        (image_mask),
      .image_write_enable(image_write_enable),
      .image_write_index (image_write_index),
      .image_write_fields(image_write_fields),
      .image_written     (image_written)
  );

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    jk_ctx #(
        .NUM_ENGINES(NumEngines)
    ) dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .load_start          (load_start[engine]),
        .load_issue          (load_issue[engine]),
        .load_address        (load_address[engine]),
        .load_channel        (load_channel[engine]),
        .load_mask           (load_mask[engine]),
        .load_done           (load_done[engine]),
        .load_error          (load_error[engine]),
        .load_status         (load_status[engine]),
        .image_request       (image_request[engine]),
        .image_grant         (image_grant[engine]),
        .m_read_valid        (m_read_valid[engine]),
        .m_read_ready        (m_read_ready[engine]),
        .m_read_address      (m_read_address[engine]),
        .m_read_beats        (m_read_beats[engine]),
        .m_read_channel      (m_read_channel[engine]),
        .m_read_mask         (m_read_mask[engine]),
        .return_valid        (return_valid),
        .return_kind         (return_kind),
        .return_mine         (return_engine_mask[engine]),
        .return_poison       (return_poison),
        .return_poison_window(return_poison_window),
        .image_mine          (image_mask[engine]),
        .image_write_enable  (image_write_enable),
        .image_write_index   (image_write_index),
        .image_write_fields  (image_write_fields),
        .image_written       (image_written),
        .bank_read_enable    (bank_read_enable[engine]),
        .bank_read_address   (bank_read_address[engine]),
        .bank_read_data      (bank_read_data[engine]),
        .bank_write_enable   (bank_write_enable[engine]),
        .bank_write_address  (bank_write_address[engine]),
        .bank_write_data     (bank_write_data[engine]),
        .save_read_enable    (save_read_enable[engine]),
        .save_read_index     (save_read_index[engine]),
        .save_read_data      (save_read_data[engine]),
        .restore_write_enable(restore_write_enable[engine]),
        .restore_write_index (restore_write_index[engine]),
        .restore_write_data  (restore_write_data[engine])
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

  function automatic logic [StateW-1:0] random_state_word();
    return StateW'({next_random(), next_random()});
  endfunction

  // ===========================================================================
  // Images: the one each issuer reads, and the one each engine's banks hold
  // ===========================================================================
  logic [31:0] load_image[NumEngines][256];
  logic [31:0] bank_image[NumEngines][256];

  // Estimate and both shifts, the MPS and q >> 1 of the estimate
  function automatic logic [StateW-1:0] expected_word(logic [31:0] word);
    int estimate;
    int m;
    int mps;
    int q;
    estimate = int'(word[14:0]);
    m = 2 * (estimate >> 9);
    mps = (m >= 64) ? 1 : 0;
    q = mps ? 127 - m : m;
    return StateW'(64'(estimate) | (64'(estimate) << 15) | (64'(word[19:16]) << 30) |
                   (64'(word[23:20]) << 34) | (64'(mps) << 38) | (64'(q >> 1) << 39));
  endfunction

  // A fresh image for the gang of an issuer
  task automatic new_image(int issuer, logic [NumEngines-1:0] members);
    for (int i = 0; i < 256; i++) load_image[issuer][i] = next_random();
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (members[engine]) bank_image[engine] = load_image[issuer];
    end
  endtask

  // ===========================================================================
  // Memory: reads return in issue order, with beats of other requesters between
  // ===========================================================================
  int            errors = 0;
  longint        cycle = 0;
  int            resume_beats = 0;
  longint        first_restore = -1;

  // Settings of the running load
  int            fixed_latency;
  int            ready_percent;
  int            gap_percent;
  int            noise_percent;
  // Context returns for engines that have finished their load, as the
  // reads of a resume bring them
  int            resume_percent = 0;
  logic [NumEngines-1:0] resume_mask = '0;
  logic   [15:0] poison_lines;
  logic   [15:0] poison_window_lines;

  // Reads taken: issuer, line and the cycle its first beat may return
  int            queue_issuer        [$];
  int            queue_line          [$];
  longint        queue_time          [$];
  int            beat_half = 0;
  logic   [15:0] lines_read          [NumEngines];
  int            reads_taken         [NumEngines];
  longint        first_request       [NumEngines];
  longint        first_take          [NumEngines];
  longint        request_cycle       [NumEngines];
  longint        done_cycle          [NumEngines];
  int            first_poison_status [NumEngines];
  logic   [NumEngines-1:0] poisoned_issuers = '0;
  logic   [NumEngines-1:0] done_last = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_ctx: watchdog after %0d cycles", cycle);
  end

  // Take reads
  always @(posedge clk) begin
    if (rst_n) begin
      if ($countones(m_read_valid) > 1) begin
        $error("tb_jk_ctx: reads of two loads at once, %b", m_read_valid);
        errors++;
      end
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (m_read_valid[engine] && !load_issue[engine]) begin
          $error("tb_jk_ctx: engine %0d, which does not issue, sent a read", engine);
          errors++;
        end
        if (m_read_valid[engine] && first_request[engine] < 0) first_request[engine] = cycle;
        if (image_request[engine] && request_cycle[engine] < 0) request_cycle[engine] = cycle;
        if (load_done[engine] && !done_last[engine] && done_cycle[engine] < 0) begin
          done_cycle[engine] = cycle;
        end
        if (m_read_valid[engine] && m_read_ready[engine]) begin
          int line;
          if (first_take[engine] < 0) first_take[engine] = cycle;
          line = int'((m_read_address[engine] - load_address[engine]) >> 6);
          if (m_read_address[engine] < load_address[engine] || line >= Reads ||
              m_read_address[engine][5:0] != 0) begin
            $error("tb_jk_ctx: read of %h outside the image at %h", m_read_address[engine],
                   load_address[engine]);
            errors++;
          end else if (lines_read[engine][line]) begin
            $error("tb_jk_ctx: engine %0d read line %0d twice", engine, line);
            errors++;
          end else begin
            lines_read[engine][line] = 1'b1;
          end
          if (m_read_channel[engine] !== load_channel[engine] ||
              m_read_mask[engine] !== load_mask[engine] || m_read_beats[engine] !== 1'b1) begin
            $error("tb_jk_ctx: read carries channel %0d mask %b beats %0d", m_read_channel[engine],
                   m_read_mask[engine], m_read_beats[engine]);
            errors++;
          end
          reads_taken[engine]++;
          queue_issuer.push_back(engine);
          queue_line.push_back(line);
          queue_time.push_back(cycle + (fixed_latency > 0 ? fixed_latency : 8 + random_below(300)));
        end
      end
    end
    done_last = load_done;
  end

  // Drive the read ready and the return bus after the falling edge
  always @(negedge clk) begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      m_read_ready[engine] <= random_below(100) < ready_percent;
    end
    return_valid <= 1'b0;
    return_poison <= 1'b0;
    return_poison_window <= 1'b0;
    return_engine_mask <= '0;
    if (queue_line.size() != 0 && queue_time[0] <= cycle && random_below(100) >= gap_percent) begin
      int issuer;
      int line;
      issuer = queue_issuer[0];
      line = queue_line[0];
      return_valid <= 1'b1;
      return_kind <= `JK_READ_CONTEXT;
      return_engine_mask <= load_mask[issuer];
      for (int i = 0; i < 8; i++) begin
        return_data[32*i+:32] <= load_image[issuer][16*line+8*beat_half+i];
      end
      if (poisoned_issuers[issuer] && poison_lines[line]) begin
        return_poison <= 1'b1;
        return_poison_window <= poison_window_lines[line];
        if (first_poison_status[issuer] == 0) begin
          first_poison_status[issuer] = poison_window_lines[line] ? `JK_STATUS_WINDOW :
              `JK_STATUS_READ;
        end
      end
      if (beat_half == 1) begin
        void'(queue_issuer.pop_front());
        void'(queue_line.pop_front());
        void'(queue_time.pop_front());
        beat_half = 0;
      end else begin
        beat_half = 1;
      end
    end else if (resume_mask != '0 && random_below(100) < resume_percent) begin
      int engine;
      do engine = random_below(NumEngines); while (!resume_mask[engine]);
      return_valid         <= 1'b1;
      return_kind          <= `JK_READ_CONTEXT;
      return_engine_mask   <= NumEngines'(1) << engine;
      return_data          <= {8{next_random()}};
      return_poison        <= random_below(4) == 0;
      return_poison_window <= random_below(2) == 0;
      resume_beats++;
    end else if (random_below(100) < noise_percent) begin
      // Beats of other requesters, for the gang's engines or others
      return_valid       <= 1'b1;
      return_data        <= {8{next_random()}};
      return_poison      <= random_below(2) == 0;
      return_kind        <= 3'(`JK_READ_HEADER + random_below(3) * 2);
      return_engine_mask <= NumEngines'(next_random());
    end
  end

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  initial begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      load_address[engine]       = '0;
      load_channel[engine]       = '0;
      load_mask[engine]          = '0;
      bank_read_enable[engine]   = '0;
      bank_read_address[engine]  = '0;
      bank_write_enable[engine]  = '0;
      bank_write_address[engine] = '0;
      bank_write_data[engine]    = '0;
      save_read_enable[engine]     = 1'b0;
      save_read_index[engine]      = '0;
      restore_write_enable[engine] = 1'b0;
      restore_write_index[engine]  = '0;
      restore_write_data[engine]   = '0;
    end
  end

  // Words past a bank's contexts hold a marker that a load must not touch
  logic unused_marked[NumEngines] = '{default: 1'b0};

  function automatic logic [StateW-1:0] marker(int partition, int index);
    return StateW'({16'hDEAD, 16'(partition), 16'(index)});
  endfunction

  task automatic mark_unused(int engine);
    for (int partition = 0; partition < Partitions; partition++) begin
      for (int index = Counts[partition]; index < 128; index++) begin
        @(negedge clk);
        bank_write_enable[engine] = 5'b1 << partition;
        bank_write_address[engine][IndexW*partition+:IndexW] = IndexW'(index);
        bank_write_data[engine][StateW*partition+:StateW] = marker(partition, index);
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
        logic [StateW-1:0] expected;
        @(negedge clk);
        bank_read_enable[engine] = 5'b1 << partition;
        bank_read_address[engine][IndexW*partition+:IndexW] = IndexW'(index);
        @(negedge clk);
        bank_read_enable[engine] = '0;
        expected = index < Counts[partition] ? expected_word(bank_image[engine][Bases[partition]+index]) :
            marker(partition, index);
        if (bank_read_data[engine][StateW*partition+:StateW] !== expected) begin
          $error("tb_jk_ctx: engine %0d partition %0d context %0d: %h, expected %h", engine,
                 partition, index, bank_read_data[engine][StateW*partition+:StateW], expected);
          errors++;
        end
      end
    end
  endtask

  // Decoder traffic on every bank at once: writes, reads, reads of the word
  // being written, and reads that hold their data
  task automatic exercise_banks(int engine, int cycles);
    logic [StateW-1:0] model       [Partitions] [128];
    logic              known       [Partitions] [128];
    logic [StateW-1:0] expected    [Partitions];
    logic              expect_valid[Partitions];
    int                checks;
    for (int partition = 0; partition < Partitions; partition++) begin
      for (int index = 0; index < 128; index++) begin
        known[partition][index] = index < Counts[partition];
        model[partition][index] = expected_word(bank_image[engine][Bases[partition]+index]);
      end
      expect_valid[partition] = 1'b0;
    end
    checks = 0;
    repeat (cycles) begin
      @(negedge clk);
      for (int partition = 0; partition < Partitions; partition++) begin
        logic [IndexW-1:0] read_index;
        logic [IndexW-1:0] write_index;
        write_index = IndexW'(random_below(128));
        read_index = random_below(3) == 0 ? write_index : IndexW'(random_below(128));
        bank_write_enable[engine][partition] = random_below(100) < 40;
        bank_write_address[engine][IndexW*partition+:IndexW] = write_index;
        bank_write_data[engine][StateW*partition+:StateW] = random_state_word();
        bank_read_enable[engine][partition] = random_below(100) < 60;
        bank_read_address[engine][IndexW*partition+:IndexW] = read_index;
      end
      @(posedge clk);
      for (int partition = 0; partition < Partitions; partition++) begin
        logic [IndexW-1:0] read_index;
        logic [IndexW-1:0] write_index;
        read_index  = bank_read_address[engine][IndexW*partition+:IndexW];
        write_index = bank_write_address[engine][IndexW*partition+:IndexW];
        // Data of the previous read, held until the next
        if (expect_valid[partition]) begin
          if (bank_read_data[engine][StateW*partition+:StateW] !== expected[partition]) begin
            $error("tb_jk_ctx: engine %0d partition %0d: read %h, expected %h", engine, partition,
                   bank_read_data[engine][StateW*partition+:StateW], expected[partition]);
            errors++;
          end
          checks++;
        end
        if (bank_read_enable[engine][partition]) begin
          if (bank_write_enable[engine][partition] && write_index == read_index) begin
            expected[partition] = bank_write_data[engine][StateW*partition+:StateW];
            expect_valid[partition] = 1'b1;
          end else begin
            expected[partition] = model[partition][read_index];
            expect_valid[partition] = known[partition][read_index];
          end
        end
        if (bank_write_enable[engine][partition]) begin
          model[partition][write_index] = bank_write_data[engine][StateW*partition+:StateW];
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
  // Frame start: every engine of a gang clears, the issuer loads later
  // ===========================================================================
  task automatic clear_gang(logic [NumEngines-1:0] members, logic [39:0] address,
                            logic [3:0] channel);
    @(negedge clk);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (members[engine]) begin
        load_address[engine] = address;
        load_channel[engine] = channel;
        load_mask[engine]    = members;
        load_issue[engine]   = 1'b0;
      end
    end
    load_start = members;
    @(negedge clk);
    load_start = '0;
  endtask

  task automatic start_issuer(int engine);
    @(negedge clk);
    load_issue[engine] = 1'b1;
    load_start = NumEngines'(1) << engine;
    @(negedge clk);
    load_start = '0;
  endtask

  // No engine may be left loading or requesting, nor a cleared one done
  task automatic check_idle(string what, logic [NumEngines-1:0] cleared);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if ((cleared[engine] && load_done[engine]) || image_request[engine] ||
          m_read_valid[engine]) begin
        $error("tb_jk_ctx: %s: engine %0d done %0d request %0d read %0d", what, engine,
               load_done[engine], image_request[engine], m_read_valid[engine]);
        errors++;
      end
    end
    if (g_engine[0].dut.loading_reg || g_engine[1].dut.loading_reg ||
        g_engine[2].dut.loading_reg || g_engine[3].dut.loading_reg) begin
      $error("tb_jk_ctx: %s: an engine is still loading", what);
      errors++;
    end
  endtask

  // ===========================================================================
  // Settings and timing of a run
  // ===========================================================================
  task automatic set_memory(int latency, int ready, int gaps, int noise, logic [15:0] poison,
                            logic [15:0] poison_window);
    fixed_latency       = latency;
    ready_percent       = ready;
    gap_percent         = gaps;
    noise_percent       = noise;
    poison_lines        = poison;
    poison_window_lines = poison_window;
  endtask

  task automatic clear_timing();
    for (int engine = 0; engine < NumEngines; engine++) begin
      lines_read[engine]          = '0;
      reads_taken[engine]         = 0;
      first_request[engine]       = -1;
      first_take[engine]          = -1;
      request_cycle[engine]       = -1;
      done_cycle[engine]          = -1;
      first_poison_status[engine] = 0;
    end
  endtask

  // Every read of each issuer's image, once
  task automatic check_reads(logic [NumEngines-1:0] issuers);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (issuers[engine] && (reads_taken[engine] != Reads || lines_read[engine] != 16'hFFFF)) begin
        $error("tb_jk_ctx: issuer %0d: %0d reads covering lines %b", engine, reads_taken[engine],
               lines_read[engine]);
        errors++;
      end
    end
  endtask

  // Wait for every member, with a limit from the first read of any issuer
  task automatic wait_done(logic [NumEngines-1:0] members);
    longint first;
    while ((load_done & members) != members) begin
      @(posedge clk);
      first = -1;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (first_request[engine] >= 0 && (first < 0 || first_request[engine] < first)) begin
          first = first_request[engine];
        end
      end
      if (first >= 0 && cycle - first > LoadCycles) begin
        $fatal(1, "tb_jk_ctx: loads of %b not done %0d cycles after the first read", members,
               LoadCycles);
      end
    end
    @(posedge clk);
  endtask

  // Longest load from its first memory read at the budget latency
  int worst_budget_load = 0;

  function automatic void note_budget_load(int load_cycles);
    if (load_cycles > worst_budget_load) worst_budget_load = load_cycles;
  endfunction

  // ===========================================================================
  // One load of a fresh image by the gang, and optionally by engine 3 at once
  // ===========================================================================
  task automatic run_load(int latency, int ready, int gaps, int noise, logic [15:0] poison,
                          logic [15:0] poison_window, int lead, int issuer, logic both,
                          output int load_time);
    logic [NumEngines-1:0] members;
    logic [NumEngines-1:0] issuers;
    logic                  expect_error;
    int                    expect_status;

    clear_timing();
    set_memory(latency, ready, gaps, noise, poison, poison_window);
    members = both ? (GangMask | SingleMask) : GangMask;
    issuers = (NumEngines'(1) << issuer) | (both ? SingleMask : '0);
    poisoned_issuers = NumEngines'(1) << issuer;
    new_image(issuer, GangMask);
    if (both) new_image(Single, SingleMask);

    // The other engines clear at the frame start, the issuer up to three
    // cycles later once its header is checked
    clear_gang(GangMask, {24'(next_random()), 10'(next_random()), 6'd0}, 4'(next_random()));
    if (both) clear_gang(SingleMask, {24'(next_random()), 10'(next_random()), 6'd0}, 4'd15);
    repeat (lead) @(negedge clk);
    @(negedge clk);
    load_issue[issuer] = 1'b1;
    if (both) load_issue[Single] = 1'b1;
    load_start = issuers;
    @(negedge clk);
    load_start = '0;

    wait_done(members);
    load_time = int'(done_cycle[issuer] - first_request[issuer]);
    check_reads(issuers);
    if (latency == BudgetLatency && ready == 100 && gaps == 0 && noise == 0) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (issuers[engine]) note_budget_load(int'(done_cycle[engine] - first_take[engine]));
      end
    end

    // The lower engine is served first
    if (both && done_cycle[Single] < done_cycle[issuer] && issuer < Single) begin
      $error("tb_jk_ctx: engine %0d was served before engine %0d", Single, issuer);
      errors++;
    end
    expect_error  = first_poison_status[issuer] != 0;
    expect_status = first_poison_status[issuer];
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (members[engine]) begin
        logic engine_error;
        engine_error = GangMask[engine] && expect_error;
        if (load_error[engine] !== engine_error ||
            (engine_error && load_status[engine] !== 4'(expect_status))) begin
          $error("tb_jk_ctx: engine %0d: error %0d status %0d, expected %0d %0d", engine,
                 load_error[engine], load_status[engine], engine_error, expect_status);
          errors++;
        end
        check_banks(engine);
      end
    end
    for (int engine = 0; engine < NumEngines; engine++) load_issue[engine] = 1'b0;
  endtask

  // ===========================================================================
  // Every engine a gang of its own, the loads started within a few cycles
  // ===========================================================================
  // Turns follow the requests, the lower engine first on a tie. With bounds
  // set, every load must end within BudgetCycles of its first read, and a
  // load's first read must come within TurnCycles of its request when no
  // load is ahead of it, no later than the end of the load ahead of it, and
  // within TurnCycles + AheadCycles per load ahead of its request.
  task automatic run_overlap(int latency, int ready, int gaps, int noise, int spread,
                             logic bounds, output int worst_load, output int worst_wait);
    int                    offset      [NumEngines];
    int                    order       [NumEngines];
    int                    served      [NumEngines];
    logic [NumEngines-1:0] all_engines;

    clear_timing();
    set_memory(latency, ready, gaps, noise, '0, '0);
    poisoned_issuers = '0;
    all_engines = '1;
    for (int engine = 0; engine < NumEngines; engine++) begin
      new_image(engine, NumEngines'(1) << engine);
      clear_gang(NumEngines'(1) << engine, {24'(next_random()), 10'(next_random()), 6'd0},
                 4'(engine));
      offset[engine] = random_below(spread + 1);
    end

    // Issuers start at their offsets
    for (int t = 0; t <= spread; t++) begin
      @(negedge clk);
      load_start = '0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (offset[engine] == t) begin
          load_issue[engine] = 1'b1;
          load_start[engine] = 1'b1;
        end
      end
    end
    @(negedge clk);
    load_start = '0;

    wait_done(all_engines);
    check_reads(all_engines);
    for (int engine = 0; engine < NumEngines; engine++) check_banks(engine);

    // Expected order: by request cycle, then engine; served order: by first read
    for (int k = 0; k < NumEngines; k++) begin
      order[k]  = k;
      served[k] = k;
    end
    for (int a = 0; a < NumEngines; a++) begin
      for (int b = a + 1; b < NumEngines; b++) begin
        if (request_cycle[order[b]] < request_cycle[order[a]] ||
            (request_cycle[order[b]] == request_cycle[order[a]] && order[b] < order[a])) begin
          int swap;
          swap = order[a];
          order[a] = order[b];
          order[b] = swap;
        end
        if (first_take[served[b]] < first_take[served[a]]) begin
          int swap;
          swap = served[a];
          served[a] = served[b];
          served[b] = swap;
        end
      end
    end

    worst_load = 0;
    worst_wait = 0;
    for (int k = 0; k < NumEngines; k++) begin
      int engine;
      int load_cycles;
      int wait_cycles;
      int ahead;
      engine = order[k];
      load_cycles = int'(done_cycle[engine] - first_take[engine]);
      wait_cycles = int'(first_take[engine] - request_cycle[engine]);
      if (load_cycles > worst_load) worst_load = load_cycles;
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;
      if (bounds) note_budget_load(load_cycles);

      // Loads requested before this one and not ended at its request
      ahead = 0;
      for (int m = 0; m < k; m++) begin
        if (done_cycle[order[m]] > request_cycle[engine]) ahead++;
      end
      $display("tb_jk_ctx: engine %0d requested at %0d, first read %0d cycles later with %0d ahead, loaded %0d cycles after it",
               engine, request_cycle[engine], wait_cycles, ahead, load_cycles);

      if (served[k] != engine) begin
        $error("tb_jk_ctx: turn %0d went to engine %0d, expected engine %0d", k, served[k], engine);
        errors++;
      end
      if (bounds) begin
        if (load_cycles > BudgetCycles) begin
          $error("tb_jk_ctx: engine %0d loaded in %0d cycles from its first read, limit %0d",
                 engine, load_cycles, BudgetCycles);
          errors++;
        end
        if (ahead == 0 && wait_cycles > TurnCycles) begin
          $error("tb_jk_ctx: engine %0d with no load ahead waited %0d cycles, limit %0d", engine,
                 wait_cycles, TurnCycles);
          errors++;
        end
        if (k > 0 && ahead > 0 && first_take[engine] > done_cycle[order[k-1]]) begin
          $error("tb_jk_ctx: engine %0d first read at %0d, after the load ahead ended at %0d",
                 engine, first_take[engine], done_cycle[order[k-1]]);
          errors++;
        end
        if (wait_cycles > TurnCycles + AheadCycles * ahead) begin
          $error("tb_jk_ctx: engine %0d waited %0d cycles behind %0d loads, limit %0d", engine,
                 wait_cycles, ahead, TurnCycles + AheadCycles * ahead);
          errors++;
        end
      end
    end
    for (int engine = 0; engine < NumEngines; engine++) load_issue[engine] = 1'b0;
  endtask

  // ===========================================================================
  // Save and restore of the estimates
  // ===========================================================================
  // Partition of an image index, or -1 for an index that no context uses
  function automatic int partition_of(int index);
    for (int partition = 0; partition < Partitions; partition++) begin
      if (index >= Bases[partition] && index < Bases[partition] + Counts[partition]) begin
        return partition;
      end
    end
    return -1;
  endfunction

  // Restored context: the saved estimates, the shifts of the image, and the
  // MPS and q >> 1 of the estimates as the reference model forms them
  function automatic logic [StateW-1:0] restored_word(logic [31:0] word, logic [29:0] estimates);
    int p0;
    int p1;
    int m;
    int mps;
    int q;
    p0 = int'(estimates[14:0]);
    p1 = int'(estimates[29:15]);
    m = (p0 >> 9) + (p1 >> 9);
    mps = (m >= 64) ? 1 : 0;
    q = mps ? 127 - m : m;
    return StateW'(64'(p0) | (64'(p1) << 15) | (64'(word[19:16]) << 30) |
                   (64'(word[23:20]) << 34) | (64'(mps) << 38) | (64'(q >> 1) << 39));
  endfunction

  // The 256 image indices in a random order
  task automatic shuffled_indices(output int order[256]);
    for (int i = 0; i < 256; i++) order[i] = i;
    for (int i = 255; i > 0; i--) begin
      int j;
      int swap;
      j = random_below(i + 1);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
  endtask

  // Load the gang's image as it stands, with resume returns for the
  // engines given during the load and after it
  task automatic load_gang(int issuer, logic [NumEngines-1:0] members,
                           logic [NumEngines-1:0] finished, logic [NumEngines-1:0] after);
    clear_timing();
    poisoned_issuers = '0;
    resume_mask = finished;
    resume_percent = 25;
    clear_gang(members, load_address[issuer], load_channel[issuer]);
    start_issuer(issuer);
    wait_done(members);
    resume_mask = after;
    check_reads(NumEngines'(1) << issuer);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (members[engine] && load_error[engine] !== 1'b0) begin
        $error("tb_jk_ctx: engine %0d: load error %0d status %0d without poison", engine,
               load_error[engine], load_status[engine]);
        errors++;
      end
      load_issue[engine] = 1'b0;
    end
  endtask

  // Decoder writes of random words to every bank word. The estimates of
  // each used index are kept, zero for the others.
  task automatic fill_banks(int engine, output logic [29:0] saved[256]);
    for (int i = 0; i < 256; i++) saved[i] = '0;
    for (int index = 0; index < 128; index++) begin
      @(negedge clk);
      for (int partition = 0; partition < Partitions; partition++) begin
        logic [StateW-1:0] word;
        word = random_state_word();
        bank_write_enable[engine][partition] = 1'b1;
        bank_write_address[engine][IndexW*partition+:IndexW] = IndexW'(index);
        bank_write_data[engine][StateW*partition+:StateW] = word;
        if (index < Counts[partition]) saved[Bases[partition]+index] = word[29:0];
      end
    end
    @(negedge clk);
    bank_write_enable[engine] = '0;
    unused_marked[engine] = 1'b0;
  endtask

  // Every index through the save port, in a random order with gaps
  task automatic save_all(int engine, logic [29:0] saved[256], int gaps);
    int     order   [256];
    int     pending [$];
    longint due     [$];
    int     next;
    int     checked;
    shuffled_indices(order);
    next = 0;
    checked = 0;
    while (checked < 256) begin
      @(negedge clk);
      if (due.size() != 0 && due[0] < cycle) begin
        $fatal(1, "tb_jk_ctx: save read of index %0d missed", pending[0]);
      end
      if (due.size() != 0 && due[0] == cycle) begin
        if (save_read_data[engine] !== saved[pending[0]]) begin
          $error("tb_jk_ctx: engine %0d saved index %0d as %h, expected %h", engine, pending[0],
                 save_read_data[engine], saved[pending[0]]);
          errors++;
        end
        void'(pending.pop_front());
        void'(due.pop_front());
        checked++;
      end
      save_read_enable[engine] = 1'b0;
      if (next < 256 && random_below(100) >= gaps) begin
        save_read_enable[engine] = 1'b1;
        save_read_index[engine]  = 8'(order[next]);
        pending.push_back(order[next]);
        due.push_back(cycle + 2);
        next++;
      end
    end
  endtask

  // Every index through the restore port, the unused ones with other data,
  // from the first cycle of load_done on. The last index restored is a used
  // one, read back at the third cycle.
  task automatic restore_all(int engine, logic [29:0] saved[256], int gaps, output longint last);
    int order[256];
    shuffled_indices(order);
    while (load_done[engine] !== 1'b0) @(negedge clk);
    while (load_done[engine] !== 1'b1) @(negedge clk);
    first_restore = -1;
    if (partition_of(order[255]) < 0) begin
      for (int i = 0; i < 255; i++) begin
        if (partition_of(order[i]) >= 0) begin
          int swap;
          swap = order[i];
          order[i] = order[255];
          order[255] = swap;
          break;
        end
      end
    end
    for (int next = 0; next < 256; next++) begin
      if (next != 0) begin
        @(negedge clk);
        restore_write_enable[engine] = 1'b0;
        while (random_below(100) < gaps) @(negedge clk);
      end
      restore_write_enable[engine] = 1'b1;
      if (next == 0) first_restore = cycle;
      restore_write_index[engine]  = 8'(order[next]);
      restore_write_data[engine]   = partition_of(order[next]) >= 0 ? saved[order[next]] :
          30'(next_random());
      last = cycle;
    end
    @(negedge clk);
    restore_write_enable[engine] = 1'b0;
    restore_write_data[engine]   = 30'(next_random());

    // The partitions start at the third cycle after the last restore
    while (cycle < last + 3) @(negedge clk);
    begin
      int index;
      int partition;
      logic [StateW-1:0] expected;
      index = int'(restore_write_index[engine]);
      partition = partition_of(index);
      bank_read_enable[engine] = 5'b1 << partition;
      bank_read_address[engine][IndexW*partition+:IndexW] = IndexW'(index - Bases[partition]);
      @(negedge clk);
      bank_read_enable[engine] = '0;
      expected = restored_word(bank_image[engine][index], saved[index]);
      if (bank_read_data[engine][StateW*partition+:StateW] !== expected) begin
        $error("tb_jk_ctx: engine %0d index %0d read at the third cycle: %h, expected %h",
               engine, index, bank_read_data[engine][StateW*partition+:StateW], expected);
        errors++;
      end
    end
  endtask

  // Every bank word: restored contexts, and unused words left as marked
  task automatic check_restored(int engine, logic [29:0] saved[256]);
    for (int partition = 0; partition < Partitions; partition++) begin
      for (int index = 0; index < 128; index++) begin
        logic [StateW-1:0] expected;
        @(negedge clk);
        bank_read_enable[engine] = 5'b1 << partition;
        bank_read_address[engine][IndexW*partition+:IndexW] = IndexW'(index);
        @(negedge clk);
        bank_read_enable[engine] = '0;
        expected = index < Counts[partition] ?
            restored_word(bank_image[engine][Bases[partition]+index],
                          saved[Bases[partition]+index]) : marker(partition, index);
        if (bank_read_data[engine][StateW*partition+:StateW] !== expected) begin
          $error("tb_jk_ctx: engine %0d partition %0d context %0d after restore: %h, expected %h",
                 engine, partition, index, bank_read_data[engine][StateW*partition+:StateW],
                 expected);
          errors++;
        end
      end
    end
  endtask

  // A fresh image staged and changed by decoder writes, every estimate
  // saved, the image staged again as at a resume, and the saved estimates
  // restored. Context returns of a resume reach the engines whose loads have
  // ended throughout.
  task automatic run_save_restore(int issuer, logic [NumEngines-1:0] members, int target,
                                  int gaps);
    logic   [          29:0] saved   [256];
    logic   [NumEngines-1:0] finished;
    longint                  last;
    int                      beats;
    set_memory(random_below(2) == 0 ? 3 : 0, 50 + random_below(51), random_below(40),
               random_below(30), '0, '0);
    beats = resume_beats;
    finished = load_done & ~members;
    new_image(issuer, members);
    load_gang(issuer, members, finished, finished | members);
    fill_banks(target, saved);
    save_all(target, saved, gaps);
    mark_unused(target);

    // The restore starts in the first cycle of the target's load_done
    fork
      load_gang(issuer, members, finished, finished | members);
      restore_all(target, saved, gaps, last);
    join
    resume_mask = '0;
    if (first_restore < 0 || done_cycle[target] < 0 || first_restore != done_cycle[target]) begin
      $error("tb_jk_ctx: first restore at cycle %0d, load_done rose at %0d", first_restore,
             done_cycle[target]);
      errors++;
    end
    check_restored(target, saved);
    check_idle("after a restore", '0);
    $display("tb_jk_ctx: engine %0d saved and restored, %0d resume returns ignored", target,
             resume_beats - beats);
    unused_marked[target] = 1'b1;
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
    clear_timing();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Load time at a fixed 200-cycle latency, every read taken at once
    run_load(BudgetLatency, 100, 0, 0, '0, '0, 0, 0, 1'b0, load_time);
    $display("tb_jk_ctx: load time %0d cycles from the first request at a %0d-cycle latency",
             load_time, BudgetLatency);
    if (load_time > BudgetCycles) begin
      $error("tb_jk_ctx: load time %0d cycles exceeds %0d", load_time, BudgetCycles);
      errors++;
    end

    // Beats back to back on the bus, the deepest staging
    run_load(3, 100, 0, 0, '0, '0, 1, 0, 1'b0, load_time);
    $display("tb_jk_ctx: load time %0d cycles at a 3-cycle latency", load_time);
    exercise_banks(0, 3000);
    for (int engine = 0; engine < NumEngines; engine++) mark_unused(engine);

    // A HEADER frame: the gang clears, its issuer never loads, and the next
    // frame of both gangs starts with every engine idle
    clear_gang(GangMask, 40'h40_0000_0000, 4'd3);
    repeat (400) @(negedge clk);
    check_idle("after a frame without a load", GangMask);
    run_load(BudgetLatency, 100, 0, 0, '0, '0, 2, 1, 1'b1, load_time);
    $display("tb_jk_ctx: load time %0d cycles after a frame without a load", load_time);
    check_idle("after two loads at once", '0);

    // Random latency, read backpressure, gaps, beats of other requesters,
    // poison, a rotating issuer and loads of both gangs at once
    loads = 3;
    for (int i = 0; i < 12; i++) begin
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
               poison, poison_window, random_below(4), random_below(Gang), i % 2 == 1, load_time);
      $display("tb_jk_ctx: load %0d time %0d cycles, status %0d", loads, load_time, load_status[0]);
      // An engine of the loads just made
      if (i % 3 == 0) begin
        int engine;
        engine = random_below(i % 2 == 1 ? NumEngines : Gang);
        exercise_banks(engine, 500);
        mark_unused(engine);
      end
      if (i % 5 == 4) begin
        clear_gang(GangMask, 40'h40_0000_0000, 4'd3);
        repeat (50) @(negedge clk);
        check_idle("after a frame without a load", GangMask);
      end
      loads++;
    end

    // Four gangs loading at once at the budget latency, then overlapped
    // loads with random latency, gaps, backpressure and other beats, and
    // back to back at a 3-cycle latency
    for (int i = 0; i < 4; i++) begin
      int worst_load;
      int worst_wait;
      run_overlap(BudgetLatency, 100, 0, 0, i * 2, 1'b1, worst_load, worst_wait);
      $display("tb_jk_ctx: four gangs within %0d cycles: longest load %0d, longest wait %0d",
               i * 2, worst_load, worst_wait);
    end
    for (int i = 0; i < 6; i++) begin
      int worst_load;
      int worst_wait;
      run_overlap(i % 3 == 0 ? 3 : 0, 30 + random_below(71), random_below(40), random_below(40),
                  random_below(30), 1'b0, worst_load, worst_wait);
      $display("tb_jk_ctx: four gangs, random memory: longest load %0d, longest wait %0d",
               worst_load, worst_wait);
      if (i % 2 == 1) begin
        exercise_banks(i % NumEngines, 300);
        mark_unused(i % NumEngines);
      end
    end

    // Save and restore through a gang member, the gang's issuer and the
    // single engine, back to back and with gaps
    run_save_restore(0, GangMask, 1, 0);
    run_save_restore(2, GangMask, 2, 40);
    run_save_restore(Single, SingleMask, Single, 15);
    run_save_restore(1, GangMask, 0, 0);
    if (resume_beats == 0) begin
      $error("tb_jk_ctx: no resume return was sent");
      errors++;
    end

    $display("tb_jk_ctx: worst load time %0d cycles from the first memory read at a %0d-cycle latency, limit %0d",
             worst_budget_load, BudgetLatency, BudgetCycles);
    if (worst_budget_load == 0) begin
      $error("tb_jk_ctx: no load was timed at the budget latency");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_jk_ctx: %0d errors", errors);
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_jk_rec.sv
// Unit testbench of the record writer
// =============================================================================

`include "jk_defs.vh"

module tb_jk_rec;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int NE = 8;
  localparam int LANES = NE + 1;
  localparam int MaxFrames = 256;
  localparam int MaxRecords = 4096;
  localparam longint WatchdogCycles = 2000000;
  localparam int DoneTimeout = 20000;
  localparam int Outstanding = `JK_COMPLETION_OUTSTANDING;
  // Write latency of completion lines in the back-to-back phase, as the
  // memory of the top-level testbench answers
  localparam int SlowLatencyLow = 50;
  localparam int SlowLatencyHigh = 400;

  // ===========================================================================
  // Clock, reset and the record writer
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic [      NE-1:0] region_valid = '0;
  logic [    NE*4-1:0] region_channel = '0;
  logic [   NE*32-1:0] region_offset = '0;
  logic [   NE*32-1:0] region_bytes = '0;
  logic [   16*40-1:0] ring_base = '0;
  logic [    16*5-1:0] ring_size_log2 = '0;
  logic [      NE-1:0] s_lane_valid = '0;
  logic [      NE-1:0] s_lane_ready;
  logic [   NE*64-1:0] s_lane_data = '0;
  logic [      NE-1:0] s_lane_end;
  logic [      NE-1:0] s_lane_save = '0;
  logic [   NE*37-1:0] s_lane_address = '0;
  logic [      NE-1:0] s_lane_seek = '0;
  logic [      NE-1:0] lane_done;
  logic [      NE-1:0] lane_failed;
  logic                completion_valid = 1'b0;
  logic                completion_ready;
  logic [         3:0] completion_channel = '0;
  logic [        31:0] completion_offset = '0;
  logic [       511:0] completion_data = '0;
  logic                completion_done;
  logic                completion_failed;
  logic [   LANES-1:0] m_write_valid;
  logic [   LANES-1:0] m_write_ready = '0;
  logic [LANES*40-1:0] m_write_address;
  logic [LANES*64-1:0] m_write_data;
  logic [ LANES*4-1:0] m_write_channel;
  logic [   LANES-1:0] m_write_flush;
  logic [   LANES-1:0] write_lane_idle;
  logic [   LANES-1:0] write_lane_failed = '0;
  logic [   LANES-1:0] write_lane_clear;
  logic                completion_answer_valid = 1'b0;
  logic                completion_answer_failed = 1'b0;

  // The write lanes go to this testbench's own model of the memory
  // interface, or in the save phase to the memory interface's write path
  bit                  memory_phase = 1'b0;
  logic [   LANES-1:0] rec_write_ready;
  logic [   LANES-1:0] rec_lane_idle;
  logic [   LANES-1:0] rec_lane_failed;
  logic [   LANES-1:0] memory_write_ready;
  logic [   LANES-1:0] memory_lane_idle;
  logic [   LANES-1:0] memory_lane_failed;

  assign rec_write_ready = memory_phase ? memory_write_ready : m_write_ready;
  assign rec_lane_idle   = memory_phase ? memory_lane_idle : write_lane_idle;
  assign rec_lane_failed = memory_phase ? memory_lane_failed : write_lane_failed;

  jk_rec #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(16)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .region_valid      (region_valid),
      .region_channel    (region_channel),
      .region_offset     (region_offset),
      .region_bytes      (region_bytes),
      .ring_base         (ring_base),
      .ring_size_log2    (ring_size_log2),
      .s_lane_valid      (s_lane_valid),
      .s_lane_ready      (s_lane_ready),
      .s_lane_data       (s_lane_data),
      .s_lane_end        (s_lane_end),
      .s_lane_save       (s_lane_save),
      .s_lane_address    (s_lane_address),
      .s_lane_seek       (s_lane_seek),
      .lane_done         (lane_done),
      .lane_failed       (lane_failed),
      .completion_valid  (completion_valid),
      .completion_ready  (completion_ready),
      .completion_channel(completion_channel),
      .completion_offset (completion_offset),
      .completion_data   (completion_data),
      .completion_done   (completion_done),
      .completion_failed (completion_failed),
      .m_write_valid     (m_write_valid),
      .m_write_ready     (rec_write_ready),
      .m_write_address   (m_write_address),
      .m_write_data      (m_write_data),
      .m_write_channel   (m_write_channel),
      .m_write_flush     (m_write_flush),
      .write_lane_idle   (rec_lane_idle),
      .write_lane_failed (rec_lane_failed),
      .write_lane_clear  (write_lane_clear),
      .line_answer_valid (completion_answer_valid),
      .line_answer_error (completion_answer_failed)
  );

  // Write path of the memory interface and its AXI4 write channels
  logic [16*28-1:0] window_base = '0;
  logic [16*28-1:0] window_limit = '0;
  logic             m_axi_awvalid;
  logic             m_axi_awready = 1'b0;
  logic [      3:0] m_axi_awid;
  logic [     39:0] m_axi_awaddr;
  logic [      7:0] m_axi_awlen;
  logic [      2:0] m_axi_awsize;
  logic [      1:0] m_axi_awburst;
  logic [      3:0] m_axi_awcache;
  logic [      2:0] m_axi_awprot;
  logic             m_axi_wvalid;
  logic             m_axi_wready = 1'b0;
  logic [    255:0] m_axi_wdata;
  logic [     31:0] m_axi_wstrb;
  logic             m_axi_wlast;
  logic             m_axi_bvalid = 1'b0;
  logic             m_axi_bready;
  logic [      3:0] m_axi_bid = '0;
  logic [      1:0] m_axi_bresp = '0;
  logic             memory_answer_valid;
  logic             memory_answer_error;

  jk_memif_write #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(16)
  ) memory (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .write_valid            (memory_phase ? m_write_valid : '0),
      .write_ready            (memory_write_ready),
      .write_address          (m_write_address),
      .write_data             (m_write_data),
      .write_channel          (m_write_channel),
      .write_flush            (m_write_flush),
      .lane_idle              (memory_lane_idle),
      .lane_failed            (memory_lane_failed),
      .lane_clear             (write_lane_clear),
      .completion_answer_valid(memory_answer_valid),
      .completion_answer_error(memory_answer_error),
      .window_base            (window_base),
      .window_limit           (window_limit),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  localparam int DrawLanes = 0;
  localparam int DrawMemory = 1;
  localparam int DrawControl = 2;
  longint unsigned draw_state[3] = '{
      64'h5EC0_4D11_2233_4455,
      64'h0BAD_F00D_1357_2468,
      64'h7777_1111_ABCD_0123
  };

  function automatic int unsigned draw(input int stream);
    longint unsigned state;
    state = draw_state[stream];
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    draw_state[stream] = state;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned draw_range(input int stream, input int unsigned low,
                                             input int unsigned high);
    return low + draw(stream) % (high - low + 1);
  endfunction

  // ===========================================================================
  // Vectors
  // ===========================================================================
  int          frames;
  logic [ 3:0] frame_channel    [MaxFrames];
  int          frame_first      [MaxFrames];
  int          frame_slices     [MaxFrames];
  bit          lane_active      [MaxFrames] [NE];
  logic [31:0] lane_offset      [MaxFrames] [NE];
  logic [31:0] lane_bytes       [MaxFrames] [NE];
  int          lane_records     [MaxFrames] [NE];
  bit          lane_fail        [MaxFrames] [NE];
  bit          lane_end_late    [MaxFrames] [NE];
  int          lane_first_record[MaxFrames] [NE];
  logic [63:0] record_data      [        $];
  logic [39:0] record_address   [        $];
  // Lane words: record, save word or seek
  localparam int WordRecord = 0;
  localparam int WordSave = 1;
  localparam int WordSeek = 2;
  int          word_kind    [        $];
  logic [31:0] entry_offset [MaxFrames];
  bit          entry_fail   [MaxFrames];
  logic [63:0] entry_data   [MaxFrames] [8];
  logic [39:0] entry_address[MaxFrames] [8];

  int          errors = 0;

  task automatic read_vectors();
    int file;
    int engines;
    int count;
    logic [63:0] base;
    int size_log2;
    file = $fopen("rec_vectors.txt", "r");
    if (file == 0) $fatal(1, "cannot open rec_vectors.txt");
    count = $fscanf(file, "%h %h", engines, frames);
    if (count != 2 || engines != NE || frames > MaxFrames) begin
      $fatal(1, "rec_vectors.txt: header gives %0d engines and %0d frames", engines, frames);
    end
    for (int c = 0; c < 16; c++) begin
      count = $fscanf(file, "%h %h", base, size_log2);
      if (count != 2) $fatal(1, "rec_vectors.txt: ring entry %0d unreadable", c);
      ring_base[c*40+:40] = base[39:0];
      ring_size_log2[c*5+:5] = 5'(size_log2);
    end
    for (int f = 0; f < frames; f++) begin
      int channel;
      count = $fscanf(file, "%h %h %h", channel, frame_first[f], frame_slices[f]);
      if (count != 3) $fatal(1, "rec_vectors.txt: frame %0d unreadable", f);
      frame_channel[f] = 4'(channel);
      for (int e = 0; e < NE; e++) begin
        int active;
        int fail;
        int late;
        count = $fscanf(
            file,
            "%h %h %h %h %h %h",
            active,
            lane_offset[f][e],
            lane_bytes[f][e],
            lane_records[f][e],
            fail,
            late
        );
        if (count != 6) $fatal(1, "rec_vectors.txt: frame %0d lane %0d unreadable", f, e);
        lane_active[f][e] = active != 0;
        lane_fail[f][e] = fail != 0;
        lane_end_late[f][e] = late != 0;
        lane_first_record[f][e] = record_data.size();
        for (int k = 0; k < lane_records[f][e]; k++) begin
          logic [63:0] data;
          logic [63:0] address;
          count = $fscanf(file, "%h %h", data, address);
          if (count != 2) $fatal(1, "rec_vectors.txt: frame %0d record unreadable", f);
          record_data.push_back(data);
          record_address.push_back(address[39:0]);
          word_kind.push_back(WordRecord);
        end
      end
      begin
        int fail;
        count = $fscanf(file, "%h %h", entry_offset[f], fail);
        if (count != 2) $fatal(1, "rec_vectors.txt: completion %0d unreadable", f);
        entry_fail[f] = fail != 0;
      end
      for (int w = 0; w < 8; w++) begin
        logic [63:0] data;
        logic [63:0] address;
        count = $fscanf(file, "%h %h", data, address);
        if (count != 2) $fatal(1, "rec_vectors.txt: completion %0d word unreadable", f);
        entry_data[f][w] = data;
        entry_address[f][w] = address[39:0];
      end
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Memory interface side of each lane
  // ===========================================================================
  typedef struct packed {
    logic [39:0] address;
    logic [63:0] data;
    logic [3:0]  channel;
    logic        flush;
  } write_t;

  write_t expected_writes[LANES][$];
  longint response_due[LANES][$];
  bit lane_fail_now[LANES];
  int writes_seen = 0;

  // Completion lines: the entries in the order they were taken, and the due
  // cycle of each written line's answer
  int entries_taken[$];
  int lines_written[$];
  longint line_due[$];
  bit slow_answers = 1'b0;
  bit entry_answered[MaxFrames];
  longint entry_answer_cycle[MaxFrames];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_write_ready     <= '0;
      write_lane_failed <= '0;
      write_lane_idle   <= '1;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        // Taken write against the expected one
        if (m_write_valid[l] && m_write_ready[l]) begin
          write_t actual;
          actual.address = m_write_address[l*40+:40];
          actual.data = m_write_data[l*64+:64];
          actual.channel = m_write_channel[l*4+:4];
          actual.flush = m_write_flush[l];
          writes_seen++;
          if (expected_writes[l].size() == 0) begin
            $error("lane %0d: unexpected write at %h", l, actual.address);
            errors++;
          end else begin
            write_t expected;
            expected = expected_writes[l].pop_front();
            if (actual !== expected) begin
              $error("lane %0d: write %h data %h channel %0d flush %b, expected %h %h %0d %b", l,
                     actual.address, actual.data, actual.channel, actual.flush, expected.address,
                     expected.data, expected.channel, expected.flush);
              errors++;
            end
          end
          if (l != NE) begin
            response_due[l].push_back(cycle + draw_range(DrawMemory, 4, 60));
          end else if (actual.flush) begin
            if (entries_taken.size() == 0) begin
              $error("completion line written with no entry taken");
              errors++;
            end else begin
              lines_written.push_back(entries_taken.pop_front());
              line_due.push_back(cycle + (slow_answers ? draw_range(
                                 DrawMemory, SlowLatencyLow, SlowLatencyHigh) : draw_range(
                                 DrawMemory, 4, 60)));
            end
          end
        end

        // Responses in order, failing as the vectors say
        if (response_due[l].size() != 0 && response_due[l][0] <= cycle) begin
          void'(response_due[l].pop_front());
          if (lane_fail_now[l]) write_lane_failed[l] <= 1'b1;
        end
        if (write_lane_clear[l]) write_lane_failed[l] <= 1'b0;

        m_write_ready[l]   <= (draw_range(DrawMemory, 1, 100) <= 60) && !memory_phase;
        write_lane_idle[l] <= response_due[l].size() == 0;
      end

      // One answer per completion line, in the order the lines were written
      completion_answer_valid <= 1'b0;
      if (line_due.size() != 0 && line_due[0] <= cycle && draw_range(
              DrawMemory, 1, 100
          ) <= 80) begin
        int f;
        f = lines_written.pop_front();
        void'(line_due.pop_front());
        completion_answer_valid  <= 1'b1;
        completion_answer_failed <= entry_fail[f];
        entry_answered[f] = 1'b1;
        entry_answer_cycle[f] = cycle;
      end
    end
  end

  // ===========================================================================
  // Record lanes
  // ===========================================================================
  int lane_next[NE];
  int lane_last[NE];
  bit lane_end_due[NE];
  int lane_end_wait[NE];
  bit end_with_last[NE];
  bit end_seen[NE];
  logic [NE-1:0] end_pulse = '0;
  logic [NE-1:0] last_presented = '0;

  // The end can come with the handshake of the last record
  logic [NE-1:0] end_with_last_bits;
  always_comb for (int e = 0; e < NE; e++) end_with_last_bits[e] = end_with_last[e];
  assign s_lane_end = end_pulse | (s_lane_valid & s_lane_ready & last_presented & end_with_last_bits);

  always @(posedge clk) begin
    if (!rst_n) begin
      s_lane_valid   <= '0;
      end_pulse      <= '0;
      last_presented <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        bit taken;
        taken = s_lane_valid[e] && s_lane_ready[e];
        end_pulse[e] <= 1'b0;
        if (s_lane_end[e]) end_seen[e] = 1'b1;
        if (taken) begin
          lane_next[e]++;
          s_lane_valid[e]   <= 1'b0;
          last_presented[e] <= 1'b0;
        end
        if ((!s_lane_valid[e] || taken) && lane_next[e] <= lane_last[e] && draw_range(
                DrawLanes, 1, 100
            ) <= 70) begin
          s_lane_valid[e] <= 1'b1;
          s_lane_data[e*64+:64] <= record_data[lane_next[e]];
          s_lane_save[e] <= word_kind[lane_next[e]] == WordSave;
          s_lane_seek[e] <= word_kind[lane_next[e]] == WordSeek;
          s_lane_address[e*37+:37] <= (word_kind[lane_next[e]] == WordSave) ?
              record_address[lane_next[e]][39:3] : 37'd0;
          last_presented[e] <= lane_next[e] == lane_last[e];
        end

        // A separate end pulse some cycles after the last record
        if (lane_end_due[e] && !end_with_last[e] && lane_next[e] > lane_last[e]) begin
          if (lane_end_wait[e] == 0) begin
            end_pulse[e] <= 1'b1;
            lane_end_due[e] = 1'b0;
          end else begin
            lane_end_wait[e]--;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Status checks
  // ===========================================================================
  // A lane is checked from the second cycle after its region starts, when the
  // done flag of the previous frame has been cleared
  logic [NE-1:0] region_recent = '0;
  always @(posedge clk) region_recent <= region_valid;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NE; e++) begin
        if (region_valid[e] || region_recent[e]) continue;
        if (lane_done[e] && (!end_seen[e] || response_due[e].size() != 0 ||
                             expected_writes[e].size() != 0)) begin
          $error(
              "lane_done[%0d] before the end and every response (end %b, %0d responses due, %0d writes due)",
              e, end_seen[e], response_due[e].size(), expected_writes[e].size());
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================
  // Expectations are set after the region's edge, so that the status checks
  // never pair them with the done flag of the previous frame
  task automatic start_frame(input int f);
    for (int e = 0; e < NE; e++) begin
      if (!lane_active[f][e]) continue;
      region_channel[e*4+:4]  <= frame_channel[f];
      region_offset[e*32+:32] <= lane_offset[f][e];
      region_bytes[e*32+:32]  <= lane_bytes[f][e];
    end
    for (int e = 0; e < NE; e++) region_valid[e] <= lane_active[f][e];
    @(posedge clk);
    region_valid <= '0;
    for (int e = 0; e < NE; e++) begin
      if (!lane_active[f][e]) continue;
      lane_fail_now[e] = lane_fail[f][e];
      for (int k = 0; k < lane_records[f][e]; k++) begin
        write_t write;
        int index;
        index = lane_first_record[f][e] + k;
        write.address = record_address[index];
        write.data = record_data[index];
        write.channel = frame_channel[f];
        write.flush = k == lane_records[f][e] - 1;
        expected_writes[e].push_back(write);
      end
      lane_next[e] = lane_first_record[f][e];
      lane_last[e] = lane_first_record[f][e] + lane_records[f][e] - 1;
      end_with_last[e] = !lane_end_late[f][e] && lane_records[f][e] != 0;
      end_seen[e] = 1'b0;
      lane_end_due[e] = !end_with_last[e];
      lane_end_wait[e] = draw_range(DrawControl, 0, 8);
    end
    @(posedge clk);
    for (int e = 0; e < NE; e++) begin
      if (lane_active[f][e] && lane_done[e]) begin
        $error("frame %0d: lane_done[%0d] still set after region_valid", f, e);
        errors++;
      end
    end
  endtask

  task automatic finish_frame(input int f);
    longint start;
    start = cycle;
    for (int e = 0; e < NE; e++) begin
      if (!lane_active[f][e]) continue;
      while (!lane_done[e]) begin
        @(posedge clk);
        if (cycle - start > DoneTimeout) begin
          $fatal(1, "frame %0d: lane %0d not done after %0d cycles", f, e, DoneTimeout);
        end
      end
      if (lane_failed[e] !== (lane_fail[f][e] && lane_records[f][e] != 0)) begin
        $error("frame %0d: lane_failed[%0d] is %b, expected %b", f, e, lane_failed[e],
               lane_fail[f][e] && lane_records[f][e] != 0);
        errors++;
      end
    end
  endtask

  // Completion entries, each after its frame's lanes are done, offered as
  // soon as the writer takes them and checked against their answers apart
  int entries_queued[$];
  int answers_owed[$];
  int entries_offered = 0;
  int entries_done = 0;
  int offer_gap_high = 5;

  initial begin
    forever begin
      int f;
      longint start;
      wait (entries_queued.size() != 0);
      @(posedge clk);
      f = entries_queued.pop_front();
      repeat (draw_range(DrawControl, 0, offer_gap_high)) @(posedge clk);
      for (int w = 0; w < 8; w++) begin
        completion_data[64*w+:64] <= entry_data[f][w];
      end
      completion_valid   <= 1'b1;
      completion_channel <= frame_channel[f];
      completion_offset  <= entry_offset[f];
      start = cycle;
      @(posedge clk);
      while (!completion_ready) begin
        @(posedge clk);
        if (cycle - start > DoneTimeout) $fatal(1, "completion %0d not taken", f);
      end
      // Taken at this edge: its words are expected in order on the lane
      for (int w = 0; w < 8; w++) begin
        write_t write;
        write.address = entry_address[f][w];
        write.data = entry_data[f][w];
        write.channel = frame_channel[f];
        write.flush = w == 7;
        expected_writes[NE].push_back(write);
      end
      entries_taken.push_back(f);
      answers_owed.push_back(f);
      entry_answered[f] = 1'b0;
      entries_offered++;
      completion_valid <= 1'b0;
    end
  end

  // Every answer in the order the entries were taken, after the answer of
  // the entry's own line and with its result
  int in_flight = 0;
  int in_flight_peak = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (completion_done) begin
        if (answers_owed.size() == 0) begin
          $error("completion_done without an entry in flight");
          errors++;
        end else begin
          int f;
          f = answers_owed.pop_front();
          if (!entry_answered[f] || entry_answer_cycle[f] >= cycle) begin
            $error("completion %0d answered before its own line", f);
            errors++;
          end
          if (completion_failed !== entry_fail[f]) begin
            $error("completion %0d: failed %b, expected %b", f, completion_failed, entry_fail[f]);
            errors++;
          end
          entries_done++;
        end
        in_flight--;
      end
      if (completion_valid && completion_ready) begin
        in_flight++;
        if (in_flight > in_flight_peak) in_flight_peak = in_flight;
      end
    end
  end

  // ===========================================================================
  // Save phase: memory
  // ===========================================================================
  // Memory bytes start as a pattern of their address. A write to the failing
  // line is answered SLVERR and leaves memory as it was. Every strobed word
  // must be one that the case issues, from the lane that owns it, and the
  // bytes of every line that the case touches are compared with the image
  // kept here.
  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 31);
    x = x * 64'h7FB5_D329_728E_A185;
    x = x ^ (x >> 27);
    x = x * 64'h81DA_DEF4_BC2D_D44D;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic logic [7:0] fill_byte(input logic [39:0] address);
    logic [63:0] word;
    word = mix({24'hF111ED, address & ~40'h7});
    return word[8*address[2:0]+:8];
  endfunction

  logic [7:0] memory_bytes[logic [39:0]];
  logic [7:0] image_bytes[logic [39:0]];
  int issued_owner[logic [39:0]];
  int strobe_count[logic [39:0]];
  logic [39:0] bad_line = '0;
  int save_writes = 0;
  int failed_writes = 0;

  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] address;
    logic        len;
  } axi_address_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } axi_beat_t;

  typedef struct {
    logic [1:0] resp;
    longint     ready_cycle;
  } axi_response_t;

  axi_address_t axi_addresses[$];
  axi_beat_t axi_beats[$];
  axi_response_t axi_responses[16][$];

  task automatic complete_axi_write();
    axi_address_t address;
    axi_beat_t beat[2];
    axi_response_t response;
    bit failing;
    address = axi_addresses.pop_front();
    for (int b = 0; b <= int'(address.len); b++) beat[b] = axi_beats.pop_front();
    save_writes++;
    failing = {address.address[39:6], 6'd0} == bad_line;
    if (beat[int'(address.len)].last !== 1'b1 || (address.len && beat[0].last !== 1'b0)) begin
      $error("W: wlast misplaced in the write at %h", address.address);
      errors++;
    end
    if (address.len && (beat[0].strobe !== '1 || beat[1].strobe !== '1)) begin
      $error("W: burst at %h without every strobe", address.address);
      errors++;
    end
    for (int b = 0; b <= int'(address.len); b++) begin
      for (int w = 0; w < 4; w++) begin
        logic [39:0] word;
        logic [ 7:0] strobes;
        word = address.address + 40'(32 * b + 8 * w);
        strobes = beat[b].strobe[8*w+:8];
        if (strobes == 8'h00) continue;
        if (strobes != 8'hFF) begin
          $error("W: strobes %h on part of word %h", strobes, word);
          errors++;
        end
        if (!issued_owner.exists(word)) begin
          $error("W: strobe on word %h, which no lane writes", word);
          errors++;
        end else if (issued_owner[word] != int'(address.id)) begin
          $error("W: word %h written with ID %0d, owned by lane %0d", word, address.id,
                 issued_owner[word]);
          errors++;
        end
        strobe_count[word] = strobe_count.exists(word) ? strobe_count[word] + 1 : 1;
        if (!failing) begin
          for (int i = 0; i < 8; i++) begin
            memory_bytes[word+40'(i)] = beat[b].data[64*w+8*i+:8];
          end
        end
      end
    end
    if (failing) failed_writes++;
    response.resp = failing ? 2'b10 : 2'b00;
    response.ready_cycle = cycle + draw_range(DrawMemory, 4, 60);
    axi_responses[address.id].push_back(response);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        axi_address_t address;
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awlen > 8'd1 ||
            m_axi_awaddr[4:0] != 5'd0 || (m_axi_awlen == 8'd1 && m_axi_awaddr[5])) begin
          $error("AW: bad write len %0d size %0d burst %0d at %h", m_axi_awlen, m_axi_awsize,
                 m_axi_awburst, m_axi_awaddr);
          errors++;
        end
        address.id = m_axi_awid;
        address.address = m_axi_awaddr;
        address.len = m_axi_awlen[0];
        axi_addresses.push_back(address);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        axi_beat_t beat;
        beat.data   = m_axi_wdata;
        beat.strobe = m_axi_wstrb;
        beat.last   = m_axi_wlast;
        axi_beats.push_back(beat);
      end
      while (axi_addresses.size() != 0 && axi_beats.size() > int'(axi_addresses[0].len)) begin
        complete_axi_write();
      end
      m_axi_awready <= draw_range(DrawMemory, 1, 100) <= 70;
      m_axi_wready  <= draw_range(DrawMemory, 1, 100) <= 70;

      // Responses in order per ID, IDs interleaved
      m_axi_bvalid  <= 1'b0;
      if (!m_axi_bvalid || m_axi_bready) begin
        int due[$];
        due.delete();
        for (int id = 0; id < 16; id++) begin
          if (axi_responses[id].size() != 0 && axi_responses[id][0].ready_cycle <= cycle) begin
            due.push_back(id);
          end
        end
        if (due.size() != 0 && draw_range(DrawMemory, 1, 100) <= 80) begin
          int id;
          id = due[draw_range(DrawMemory, 0, due.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= 4'(id);
          m_axi_bresp  <= axi_responses[id][0].resp;
          void'(axi_responses[id].pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Save phase: cases
  // ===========================================================================
  typedef struct {
    logic [31:0] offset;
    logic [31:0] bytes;
    int          records_before;
    int          saves;
    int          records_after;
    bit          fail_suspend;
    bit          fail_resume;
  } save_lane_t;

  int save_case_count;
  int save_file;
  int save_words_written = 0;
  int save_words_refused = 0;
  int lines_checked = 0;

  function automatic logic [7:0] memory_byte(input logic [39:0] address);
    return memory_bytes.exists(address) ? memory_bytes[address] : fill_byte(address);
  endfunction

  function automatic logic [7:0] image_byte(input logic [39:0] address);
    return image_bytes.exists(address) ? image_bytes[address] : fill_byte(address);
  endfunction

  // Lane words of one part of a case, after the region's edge
  task automatic queue_words(input int e, input int first_word, input int count);
    lane_next[e] = first_word;
    lane_last[e] = first_word + count - 1;
    end_with_last[e] = count != 0 && draw_range(DrawControl, 0, 1) == 1;
    end_seen[e] = 1'b0;
    lane_end_due[e] = !end_with_last[e];
    lane_end_wait[e] = draw_range(DrawControl, 0, 8);
  endtask

  task automatic start_regions(input int first, input int slices, input logic [3:0] channel,
                               input save_lane_t lanes[8]);
    logic [NE-1:0] valid;
    logic [NE*4-1:0] channels;
    logic [NE*32-1:0] offsets;
    logic [NE*32-1:0] sizes;
    valid = '0;
    channels = region_channel;
    offsets = region_offset;
    sizes = region_bytes;
    for (int s = 0; s < slices; s++) begin
      channels[(first+s)*4+:4] = channel;
      offsets[(first+s)*32+:32] = lanes[s].offset;
      sizes[(first+s)*32+:32] = lanes[s].bytes;
      valid[first+s] = 1'b1;
    end
    region_channel <= channels;
    region_offset  <= offsets;
    region_bytes   <= sizes;
    region_valid   <= valid;
    @(posedge clk);
    region_valid <= '0;
  endtask

  task automatic wait_lanes(input int c, input string part, input int first, input int slices,
                            input save_lane_t lanes[8], input bit resume);
    longint start;
    start = cycle;
    @(posedge clk);
    for (int s = 0; s < slices; s++) begin
      bit expected;
      while (!lane_done[first+s]) begin
        @(posedge clk);
        if (cycle - start > DoneTimeout) begin
          $fatal(1, "save case %0d %s: lane %0d not done after %0d cycles", c, part, first + s,
                 DoneTimeout);
        end
      end
      expected = resume ? lanes[s].fail_resume : lanes[s].fail_suspend;
      if (lane_failed[first+s] !== expected) begin
        $error("save case %0d %s: lane_failed[%0d] is %b, expected %b", c, part, first + s,
               lane_failed[first+s], expected);
        errors++;
      end
    end
  endtask

  // Expected memory of one lane word, and the lane whose write strobes it
  task automatic expect_word(input logic [39:0] address, input logic [63:0] data, input bit issued,
                             input bit written, input int lane, inout logic [39:0] lines[$]);
    if (issued) issued_owner[address] = lane;
    if (written) begin
      for (int i = 0; i < 8; i++) image_bytes[address+40'(i)] = data[8*i+:8];
    end
    lines.push_back({address[39:6], 6'd0});
  endtask

  task automatic run_saves();
    int count;
    logic [39:0] base;
    logic [39:0] limit;
    save_file = $fopen("save_vectors.txt", "r");
    if (save_file == 0) $fatal(1, "cannot open save_vectors.txt");
    count = $fscanf(save_file, "%h", save_case_count);
    if (count != 1) $fatal(1, "save_vectors.txt: header unreadable");
    for (int c = 0; c < 16; c++) begin
      count = $fscanf(save_file, "%h %h", base, limit);
      if (count != 2) $fatal(1, "save_vectors.txt: window %0d unreadable", c);
      window_base[c*28+:28]  = base[27:0];
      window_limit[c*28+:28] = limit[27:0];
    end
    memory_phase = 1'b1;
    repeat (4) @(posedge clk);

    for (int c = 0; c < save_case_count; c++) begin
      int channel;
      int first;
      int resume_first;
      int slices;
      logic [39:0] line_read;
      save_lane_t lanes[8];
      int suspend_word[8];
      int resume_word[8];
      logic [39:0] lines[$];
      count = $fscanf(save_file, "%h %h %h %h %h", channel, first, resume_first, slices, line_read);
      if (count != 5) $fatal(1, "save_vectors.txt: case %0d unreadable", c);
      bad_line = line_read;
      issued_owner.delete();
      strobe_count.delete();

      // Lane words: records and save words, then a seek and the rest
      for (int s = 0; s < slices; s++) begin
        int fail_suspend;
        int fail_resume;
        count = $fscanf(
            save_file,
            "%h %h %h %h %h %h %h",
            lanes[s].offset,
            lanes[s].bytes,
            lanes[s].records_before,
            lanes[s].saves,
            lanes[s].records_after,
            fail_suspend,
            fail_resume
        );
        if (count != 7) $fatal(1, "save_vectors.txt: case %0d lane %0d unreadable", c, s);
        lanes[s].fail_suspend = fail_suspend != 0;
        lanes[s].fail_resume = fail_resume != 0;
        suspend_word[s] = record_data.size();
        for (int k = 0; k < lanes[s].records_before + lanes[s].saves; k++) begin
          logic [63:0] data;
          logic [63:0] address;
          int written;
          bit save;
          save = k >= lanes[s].records_before;
          if (save) count = $fscanf(save_file, "%h %h %h", data, address, written);
          else count = $fscanf(save_file, "%h %h", data, address);
          if (count != (save ? 3 : 2)) $fatal(1, "save_vectors.txt: case %0d word unreadable", c);
          record_data.push_back(data);
          record_address.push_back(address[39:0]);
          word_kind.push_back(save ? WordSave : WordRecord);
          if (save) begin
            expect_word(address[39:0], data, written != 0 || {address[39:6], 6'd0} == bad_line,
                        written != 0, first + s, lines);
            if (written != 0) save_words_written++;
            else if ({address[39:6], 6'd0} != bad_line) save_words_refused++;
          end else begin
            expect_word(address[39:0], data, 1'b1, 1'b1, first + s, lines);
          end
        end
        resume_word[s] = record_data.size();
        record_data.push_back(64'(8 * lanes[s].records_before));
        record_address.push_back('0);
        word_kind.push_back(WordSeek);
        for (int k = 0; k < lanes[s].records_after; k++) begin
          logic [63:0] data;
          logic [63:0] address;
          count = $fscanf(save_file, "%h %h", data, address);
          if (count != 2) $fatal(1, "save_vectors.txt: case %0d record unreadable", c);
          record_data.push_back(data);
          record_address.push_back(address[39:0]);
          word_kind.push_back(WordRecord);
          expect_word(address[39:0], data, 1'b1, 1'b1, resume_first + s, lines);
        end
      end

      // Suspension, then the resume on its own gang
      start_regions(first, slices, 4'(channel), lanes);
      for (int s = 0; s < slices; s++) begin
        queue_words(first + s, suspend_word[s], lanes[s].records_before + lanes[s].saves);
      end
      wait_lanes(c, "suspend", first, slices, lanes, 1'b0);
      repeat (draw_range(DrawControl, 0, 20)) @(posedge clk);
      start_regions(resume_first, slices, 4'(channel), lanes);
      for (int s = 0; s < slices; s++) begin
        queue_words(resume_first + s, resume_word[s], lanes[s].records_after + 1);
      end
      wait_lanes(c, "resume", resume_first, slices, lanes, 1'b1);

      // Every issued word strobed once, and every byte of the touched lines
      foreach (issued_owner[word]) begin
        if (!strobe_count.exists(word) || strobe_count[word] != 1) begin
          $error("save case %0d: word %h strobed %0d times, expected once", c, word,
                 strobe_count.exists(word) ? strobe_count[word] : 0);
          errors++;
        end
      end
      foreach (lines[i]) begin
        for (int b = 0; b < 64; b++) begin
          logic [39:0] address;
          address = lines[i] + 40'(b);
          if (memory_byte(address) !== image_byte(address)) begin
            $error("save case %0d: byte %h is %h, expected %h", c, address, memory_byte(address),
                   image_byte(address));
            errors++;
            if (errors > 20) $fatal(1, "too many errors");
          end
        end
        lines_checked++;
      end
    end
    $fclose(save_file);
    $display(
        "saves: %0d cases, %0d save words written, %0d refused, %0d writes (%0d failed), %0d line checks",
        save_case_count, save_words_written, save_words_refused, save_writes, failed_writes,
        lines_checked);
  endtask

  initial begin
    for (int e = 0; e < NE; e++) begin
      lane_next[e] = 1;
      lane_last[e] = 0;
      lane_end_due[e] = 1'b0;
      end_with_last[e] = 1'b0;
      end_seen[e] = 1'b0;
      lane_end_wait[e] = 0;
    end
    for (int l = 0; l < LANES; l++) lane_fail_now[l] = 1'b0;
    read_vectors();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (lane_done !== '0 || completion_ready !== 1'b0) begin
      $error("after reset: lane_done %b, completion_ready %b with no entry", lane_done,
             completion_ready);
      errors++;
    end

    for (int f = 0; f < frames; f++) begin
      start_frame(f);
      finish_frame(f);
      entries_queued.push_back(f);
    end
    wait (entries_done == frames);
    repeat (10) @(posedge clk);
    $display("frames: %0d completion entries, peak %0d in flight", frames, in_flight_peak);

    // Every entry again, back to back, with lines answered 50 to 400 cycles
    // after they are written: the writer must keep the limit of entries in
    // flight rather than wait for each answer
    begin
      longint start;
      start = cycle;
      in_flight_peak = 0;
      slow_answers = 1'b1;
      offer_gap_high = 0;
      for (int f = 0; f < frames; f++) entries_queued.push_back(f);
      wait (entries_done == 2 * frames);
      $display("back to back: %0d completion entries in %0d cycles, peak %0d in flight (limit %0d)",
               frames, cycle - start, in_flight_peak, Outstanding);
      if (in_flight_peak != Outstanding) begin
        $error("back to back: at most %0d entries in flight, %0d allowed", in_flight_peak,
               Outstanding);
        errors++;
      end
    end
    repeat (10) @(posedge clk);

    // Suspensions and resumes through the memory interface's write path
    run_saves();

    repeat (10) @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      if (expected_writes[l].size() != 0) begin
        $error("lane %0d: %0d writes never seen", l, expected_writes[l].size());
        errors++;
      end
    end
    $display("%0d frames, %0d records, %0d writes checked", frames, record_data.size(),
             writes_seen);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule

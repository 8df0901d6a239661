// =============================================================================
// tb_jk_gang.sv
// Neighbor routes and gang-wide progress for gangs of every size
// =============================================================================

module tb_jk_gang;

  localparam NE = 8;
  localparam longint CYCLE_LIMIT = 200000;
  localparam int TRAFFIC_CYCLES = 400;
  localparam int DRAIN_CYCLES = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
  end

  reg  [   NE-1:0] engine_owned;
  reg  [ NE*3-1:0] engine_gang_base;
  reg  [ NE*2-1:0] engine_gang_size_log2;
  reg  [   NE-1:0] s_neighbor_valid;
  wire [   NE-1:0] s_neighbor_ready;
  reg  [NE*64-1:0] s_neighbor_data;
  reg  [ NE*7-1:0] s_neighbor_column;
  reg  [   NE-1:0] s_neighbor_row_end;
  wire [   NE-1:0] m_neighbor_valid;
  reg  [   NE-1:0] m_neighbor_ready;
  wire [NE*64-1:0] m_neighbor_data;
  wire [ NE*7-1:0] m_neighbor_column;
  wire [   NE-1:0] m_neighbor_row_end;
  wire [   NE-1:0] m_neighbor_to_line_buffer;
  reg  [   NE-1:0] engine_progress;
  wire [   NE-1:0] gang_progress;

  jk_gang #(
      .NUM_ENGINES(NE)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_owned             (engine_owned),
      .engine_gang_base         (engine_gang_base),
      .engine_gang_size_log2    (engine_gang_size_log2),
      .s_neighbor_valid         (s_neighbor_valid),
      .s_neighbor_ready         (s_neighbor_ready),
      .s_neighbor_data          (s_neighbor_data),
      .s_neighbor_column        (s_neighbor_column),
      .s_neighbor_row_end       (s_neighbor_row_end),
      .m_neighbor_valid         (m_neighbor_valid),
      .m_neighbor_ready         (m_neighbor_ready),
      .m_neighbor_data          (m_neighbor_data),
      .m_neighbor_column        (m_neighbor_column),
      .m_neighbor_row_end       (m_neighbor_row_end),
      .m_neighbor_to_line_buffer(m_neighbor_to_line_buffer),
      .engine_progress          (engine_progress),
      .gang_progress            (gang_progress)
  );

  // Gang of each engine as the test set it: base, size, owned
  int gang_base [NE];
  int gang_size [NE];
  bit gang_owned[NE];

  // Where engine e's properties must go: the next engine of its gang, or
  // back to the first one
  function automatic int expected_destination(int e);
    if (!gang_owned[e]) return e;
    return (e + 1 < gang_base[e] + gang_size[e]) ? e + 1 : gang_base[e];
  endfunction

  function automatic int expected_source(int d);
    for (int e = 0; e < NE; e++) begin
      if (expected_destination(e) == d) return e;
    end
    return -1;
  endfunction

  task automatic set_gangs(int sizes[$], bit owned[$]);
    int e;
    e = 0;
    engine_owned = 0;
    foreach (sizes[g]) begin
      for (int k = 0; k < sizes[g]; k++) begin
        gang_base[e+k] = e;
        gang_size[e+k] = sizes[g];
        gang_owned[e+k] = owned[g];
        engine_owned[e+k] = owned[g];
        engine_gang_base[(e+k)*3+:3] = e;
        engine_gang_size_log2[(e+k)*2+:2] = $clog2(sizes[g]);
      end
      e += sizes[g];
    end
    // Stale fields of free engines must not matter
    for (int k = 0; k < NE; k++) begin
      if (!gang_owned[k]) begin
        engine_gang_base[k*3+:3] = $urandom_range(0, 7);
        engine_gang_size_log2[k*2+:2] = $urandom_range(0, 3);
      end
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Every word a sender hands over and every lone row end it raises is
  // queued here, and each receiver must show them in order
  typedef struct {
    bit        word;
    bit        row_end;
    bit [6:0]  column;
    bit [63:0] data;
  } item_t;

  item_t  sent                   [NE][$];
  bit     scoring = 1'b0;
  longint words_delivered = 0;
  longint row_ends_delivered = 0;

  // Arrivals are sampled at the rising edge, before the registers move
  always @(posedge clk) begin
    item_t got;
    item_t want;
    int source;
    if (rst_n && scoring) begin
      for (int e = 0; e < NE; e++) begin
        if (s_neighbor_valid[e] && s_neighbor_ready[e]) begin
          got.word    = 1'b1;
          got.row_end = s_neighbor_row_end[e];
          got.column  = s_neighbor_column[e*7+:7];
          got.data    = s_neighbor_data[e*64+:64];
          sent[e].push_back(got);
        end else if (!s_neighbor_valid[e] && s_neighbor_row_end[e]) begin
          got.word    = 1'b0;
          got.row_end = 1'b1;
          got.column  = '0;
          got.data    = '0;
          sent[e].push_back(got);
        end
      end
      for (int d = 0; d < NE; d++) begin
        source = expected_source(d);
        if ((m_neighbor_valid[d] && m_neighbor_ready[d]) ||
            (!m_neighbor_valid[d] && m_neighbor_row_end[d])) begin
          checks++;
          if (sent[source].size() == 0) begin
            $error("engine %0d received from engine %0d with nothing sent", d, source);
            errors++;
          end else begin
            want = sent[source].pop_front();
            if (want.word != m_neighbor_valid[d] || want.row_end != m_neighbor_row_end[d] ||
                (want.word && (want.column != m_neighbor_column[d*7+:7] ||
                               want.data != m_neighbor_data[d*64+:64]))) begin
              $error(
                  "engine %0d from %0d: word %0d row end %0d column %0d data %h, sent %0d %0d %0d %h",
                  d, source, m_neighbor_valid[d], m_neighbor_row_end[d], m_neighbor_column[d*7+:7],
                  m_neighbor_data[d*64+:64], want.word, want.row_end, want.column, want.data);
              errors++;
            end
            if (want.word) words_delivered++;
            else row_ends_delivered++;
          end
        end
      end
    end
  end

  // A word offered to a stalled receiver stays until it is taken
  reg [NE-1:0] held_valid = '0;
  reg [NE*64-1:0] held_data;
  always @(posedge clk) begin
    if (rst_n && scoring) begin
      for (int d = 0; d < NE; d++) begin
        if (held_valid[d] && (!m_neighbor_valid[d] || m_neighbor_data[d*64+:64] != held_data[d*64+:64]))
        begin
          $error("engine %0d: offered word dropped or changed before ready", d);
          errors++;
        end
      end
    end
    held_valid <= m_neighbor_valid & ~m_neighbor_ready;
    held_data  <= m_neighbor_data;
  end

  // ===========================================================================
  // Senders and receivers
  // ===========================================================================
  // A sender holds a word until it is taken, and raises a lone row end only
  // while its ready is high, as the slice engine does once every released
  // word has been taken
  int send_percent;
  int ready_percent;
  bit driving = 1'b0;
  bit sending = 1'b0;

  always @(negedge clk) begin
    for (int e = 0; e < NE; e++) begin
      if (!driving || (s_neighbor_valid[e] && !s_neighbor_ready[e])) continue;
      if (sending && $urandom_range(0, 99) < send_percent) begin
        s_neighbor_valid[e] = 1'b1;
        s_neighbor_data[e*64+:64] = {$urandom, $urandom};
        s_neighbor_column[e*7+:7] = 7'($urandom);
        s_neighbor_row_end[e] = ($urandom_range(0, 7) == 0);
      end else begin
        s_neighbor_valid[e] = 1'b0;
        s_neighbor_data[e*64+:64] = {$urandom, $urandom};
        s_neighbor_row_end[e] = sending && s_neighbor_ready[e] && !s_neighbor_row_end[e] &&
            ($urandom_range(0, 15) == 0);
      end
    end
    for (int d = 0; d < NE; d++) begin
      m_neighbor_ready[d] = ($urandom_range(0, 99) < ready_percent);
    end
  end

  // ===========================================================================
  // Checks of one gang setting
  // ===========================================================================
  task automatic check_ready_registered(string name);
    logic [NE-1:0] ready_low;
    logic [NE-1:0] ready_high;
    @(negedge clk);
    #2;
    m_neighbor_ready = '0;
    #1;
    ready_low = s_neighbor_ready;
    m_neighbor_ready = '1;
    #1;
    ready_high = s_neighbor_ready;
    checks++;
    if (ready_low !== ready_high) begin
      $error("%s: a sender's ready follows the receiver's ready in the same cycle", name);
      errors++;
    end
  endtask

  // One word from an idle sender reaches its receiver in the next cycle
  task automatic check_latency(string name);
    bit [63:0] pattern;
    int destination;
    for (int source = 0; source < NE; source++) begin
      @(negedge clk);
      pattern = {$urandom, $urandom};
      destination = expected_destination(source);
      s_neighbor_valid = '0;
      s_neighbor_row_end = '0;
      s_neighbor_valid[source] = 1'b1;
      s_neighbor_data[source*64+:64] = pattern;
      s_neighbor_column[source*7+:7] = 7'(source * 9 + 1);
      #1;
      checks++;
      if (!s_neighbor_ready[source]) begin
        $error("%s: idle engine %0d is not ready", name, source);
        errors++;
      end
      @(negedge clk);
      s_neighbor_valid = '0;
      #1;
      for (int d = 0; d < NE; d++) begin
        checks++;
        if (m_neighbor_valid[d] != (d == destination)) begin
          $error("%s: engine %0d sent, engine %0d valid %0d a cycle later", name, source, d,
                 m_neighbor_valid[d]);
          errors++;
        end
        if (d == destination && (m_neighbor_data[d*64+:64] != pattern ||
                                 m_neighbor_column[d*7+:7] != 7'(source * 9 + 1))) begin
          $error("%s: engine %0d to %0d carries the wrong properties", name, source, d);
          errors++;
        end
      end
      for (int e = 0; e < NE; e++) begin
        checks++;
        if (m_neighbor_to_line_buffer[e] != (!gang_owned[e] || gang_base[e] == e)) begin
          $error("%s: line buffer flag of engine %0d is %0d", name, e,
                 m_neighbor_to_line_buffer[e]);
          errors++;
        end
      end
    end
    @(negedge clk);
  endtask

  // Random traffic at a given load and backpressure, then a full drain
  task automatic run_traffic(string name, int send, int ready);
    send_percent  = send;
    ready_percent = ready;
    sending       = 1'b1;
    repeat (TRAFFIC_CYCLES) @(negedge clk);
    sending       = 1'b0;
    ready_percent = 100;
    repeat (DRAIN_CYCLES) @(negedge clk);
    for (int e = 0; e < NE; e++) begin
      checks++;
      if (sent[e].size() != 0) begin
        $error("%s: %0d items of engine %0d never arrived", name, sent[e].size(), e);
        errors++;
        sent[e].delete();
      end
    end
  endtask

  // ===========================================================================
  // Gang-wide progress
  // ===========================================================================
  function automatic bit same_gang(int d, int k);
    if (!gang_owned[d]) return k == d;
    return k >= gang_base[d] && k < gang_base[d] + gang_size[d];
  endfunction

  // One cycle after the inputs, each engine sees the OR of its gang's
  // progress
  task automatic check_status_once(string name, bit [NE-1:0] progress);
    bit want_progress;
    engine_progress = progress;
    @(negedge clk);
    for (int d = 0; d < NE; d++) begin
      want_progress = 1'b0;
      for (int k = 0; k < NE; k++) begin
        if (same_gang(d, k)) want_progress |= progress[k];
      end
      checks++;
      if (gang_progress[d] !== want_progress) begin
        $error("%s: engine %0d sees gang progress %0d, expected %0d (progress %b)", name, d,
               gang_progress[d], want_progress, progress);
        errors++;
      end
    end
  endtask

  task automatic check_status(string name);
    for (int e = 0; e < NE; e++) begin
      check_status_once(name, NE'(1) << e);
    end
    check_status_once(name, '0);
    for (int round = 0; round < 64; round++) begin
      check_status_once(name, NE'($urandom) & NE'($urandom));
    end
    engine_progress = '0;
  endtask

  task automatic check_gangs(string name);
    ready_percent = 100;
    sending = 1'b0;
    repeat (3) @(negedge clk);
    check_latency(name);
    check_ready_registered(name);
    scoring = 1'b1;
    driving = 1'b1;
    run_traffic({name, ", full rate"}, 100, 100);
    run_traffic({name, ", random"}, 60, 60);
    run_traffic({name, ", backpressure"}, 90, 15);
    driving = 1'b0;
    scoring = 1'b0;
    s_neighbor_valid = '0;
    s_neighbor_row_end = '0;
    check_status(name);
    $display("%s routes and progress checked", name);
  endtask

  initial begin
    engine_owned = 0;
    engine_gang_base = 0;
    engine_gang_size_log2 = 0;
    s_neighbor_valid = 0;
    s_neighbor_data = 0;
    s_neighbor_column = 0;
    s_neighbor_row_end = 0;
    m_neighbor_ready = 0;
    engine_progress = 0;
    send_percent = 0;
    ready_percent = 100;
    repeat (3) @(negedge clk);
    rst_n = 1;

    set_gangs('{1, 1, 1, 1, 1, 1, 1, 1}, '{1, 1, 1, 1, 1, 1, 1, 1});
    check_gangs("gangs of one");
    set_gangs('{2, 2, 2, 2}, '{1, 1, 1, 1});
    check_gangs("gangs of two");
    set_gangs('{4, 4}, '{1, 1});
    check_gangs("gangs of four");
    set_gangs('{8}, '{1});
    check_gangs("gang of eight");
    set_gangs('{2, 1, 1, 4}, '{1, 1, 1, 1});
    check_gangs("mixed gangs");
    set_gangs('{1, 1, 2, 4}, '{1, 0, 1, 0});
    check_gangs("mixed gangs with free engines");
    set_gangs('{4, 2, 2}, '{0, 1, 1});
    check_gangs("free block ahead of gangs of two");
    // A resumed gang may take other engines than it left, and its routes
    // follow the owner table alone
    set_gangs('{2, 2, 4}, '{1, 0, 0});
    check_gangs("gang of two resumed at engines 0 and 1");
    set_gangs('{4, 4}, '{0, 1});
    check_gangs("gang of four resumed at engines 4 to 7");

    $display("%0d route checks, %0d words and %0d lone row ends delivered", checks,
             words_delivered, row_ends_delivered);
    if (errors == 0 && words_delivered > 0 && row_ends_delivered > 0) $display("TEST PASSED");
    $finish;
  end

endmodule

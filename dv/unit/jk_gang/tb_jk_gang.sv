// =============================================================================
// tb_jk_gang.sv
// Neighbor routes for gangs of one, two, four and eight engines
// =============================================================================

module tb_jk_gang;

  localparam NE = 8;
  localparam longint CYCLE_LIMIT = 20000;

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
      .m_neighbor_to_line_buffer(m_neighbor_to_line_buffer)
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

  // Sends from each engine alone and checks where it arrives
  task automatic check_routes(string name);
    bit [63:0] pattern;
    int destination;
    repeat (2) @(negedge clk);
    for (int source = 0; source < NE; source++) begin
      pattern = {$urandom, $urandom};
      s_neighbor_valid = 0;
      s_neighbor_row_end = 0;
      s_neighbor_valid[source] = 1;
      s_neighbor_data[source*64+:64] = pattern;
      s_neighbor_column[source*7+:7] = source * 9 + 1;
      s_neighbor_row_end[source] = source[0];
      // Every engine takes at once, so each send completes in its cycle
      m_neighbor_ready = {NE{1'b1}};
      #1;
      destination = expected_destination(source);
      for (int d = 0; d < NE; d++) begin
        checks++;
        if (m_neighbor_valid[d] != (d == destination)) begin
          $error("%s: engine %0d sent, engine %0d valid %0d", name, source, d, m_neighbor_valid[d]);
          errors++;
        end
        if (d == destination && (m_neighbor_data[d*64+:64] != pattern ||
            m_neighbor_column[d*7+:7] != source * 9 + 1 || m_neighbor_row_end[d] != source[0])) begin
          $error("%s: engine %0d to %0d carries the wrong properties", name, source, d);
          errors++;
        end
        if (d != destination && m_neighbor_row_end[d]) begin
          $error("%s: row end of engine %0d reached engine %0d", name, source, d);
          errors++;
        end
      end
      for (int e = 0; e < NE; e++) begin
        if (m_neighbor_to_line_buffer[e] != (!gang_owned[e] || gang_base[e] == e)) begin
          $error("%s: line buffer flag of engine %0d is %0d", name, e,
                 m_neighbor_to_line_buffer[e]);
          errors++;
        end
      end
      @(negedge clk);
    end
    s_neighbor_valid   = 0;
    s_neighbor_row_end = 0;
    // Ready goes back from each destination to its source
    for (int k = 0; k < 16; k++) begin
      m_neighbor_ready = $urandom;
      #1;
      for (int e = 0; e < NE; e++) begin
        checks++;
        if (s_neighbor_ready[e] != m_neighbor_ready[expected_destination(e)]) begin
          $error("%s: engine %0d sees the ready of the wrong engine", name, e);
          errors++;
        end
      end
      @(negedge clk);
    end
    $display("%s routes checked", name);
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
    repeat (3) @(negedge clk);
    rst_n = 1;

    set_gangs('{1, 1, 1, 1, 1, 1, 1, 1}, '{1, 1, 1, 1, 1, 1, 1, 1});
    check_routes("gangs of one");
    set_gangs('{2, 2, 2, 2}, '{1, 1, 1, 1});
    check_routes("gangs of two");
    set_gangs('{4, 4}, '{1, 1});
    check_routes("gangs of four");
    set_gangs('{8}, '{1});
    check_routes("gang of eight");
    set_gangs('{2, 1, 1, 4}, '{1, 1, 1, 1});
    check_routes("mixed gangs");
    set_gangs('{1, 1, 2, 4}, '{1, 0, 1, 0});
    check_routes("mixed gangs with free engines");
    set_gangs('{4, 2, 2}, '{0, 1, 1});
    check_routes("free block ahead of gangs of two");

    $display("%0d route checks", checks);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// jk_tb_reset_answer.svh
// One-edge resets just after a completion answer
// =============================================================================

  // ===========================================================================
  // Reset one to four edges after a completion answer
  // ===========================================================================
  // Each trial starts the traffic and finds edge B, the first at which a
  // completion entry's write response is taken with OKAY. rst_n is then low
  // at exactly edge E = B + 1 + (trial mod 4). From E + 1 until the traffic
  // starts again no memory request may be offered. The case is laid out in
  // memory again before the next trial.
  localparam int ANSWER_OFFSETS = 4;
  localparam [`JK_AXI_ID_W-1:0] ANSWER_ID = NUM_ENGINES;

  // Port samples of each rising edge, read at the next falling edge, where
  // cycle numbers that rising edge
  reg answer_taken_reg = 1'b0;
  reg answer_rst_n_reg = 1'b1;
  reg answer_request_reg = 1'b0;

  always @(posedge clk) begin
    answer_taken_reg <= m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 &&
        m_axi_bid === ANSWER_ID && m_axi_bresp === OKAY;
    answer_rst_n_reg <= rst_n;
    answer_request_reg <= m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0;
  end

  // Edges of a trial that sample rst_n low, and requests from the first
  // quiet edge on (0 while none is set)
  bit     answer_watch = 1'b0;
  longint answer_quiet_from = 0;
  longint answer_quiet_edges = 0;
  longint answer_low_edges       [$];

  always @(negedge clk) begin
    if (answer_watch) begin
      if (answer_rst_n_reg !== 1'b1) answer_low_edges.push_back(cycle);
      if (answer_quiet_from != 0 && cycle >= answer_quiet_from) begin
        answer_quiet_edges++;
        if (answer_request_reg) begin
          report($sformatf(
                 "reset after answer: memory request at edge %0d, before the traffic", cycle));
        end
      end
    end
  end

  task automatic reset_after_answer();
    int trials = int'(get("reset_after_answer"));
    longint bound = get("reset_answer_limit");
    int offset_hits[ANSWER_OFFSETS];
    cycle_limit += longint'(trials) * bound;
    foreach (offset_hits[k]) offset_hits[k] = 0;

    for (int trial = 0; trial < trials; trial++) begin
      int offset = 1 + trial % ANSWER_OFFSETS;
      longint limit;
      longint answer_edge;
      longint reset_edge;
      string landed = "";

      // Traffic up to the first answer
      answer_low_edges.delete();
      answer_quiet_from = 0;
      answer_quiet_edges = 0;
      answer_watch = 1'b1;
      start_traffic();
      limit = cycle + bound;
      forever begin
        @(negedge clk);
        if (answer_taken_reg) break;
        if (cycle >= limit) begin
          $fatal(1, "reset after answer: trial %0d met no OKAY completion answer in %0d cycles",
                 trial, bound);
        end
      end
      answer_edge = cycle;
      reset_edge  = answer_edge + longint'(offset);

      // rst_n falls at the falling edge before the reset edge
      repeat (offset - 1) @(negedge clk);
      answer_quiet_from = reset_edge + 1;
      $display("trial %0d: completion answer at edge B = %0d, rst_n low at edge E = %0d (B + %0d)",
               trial, answer_edge, reset_edge, offset);
      reset_block(RESET_SHORTEST_CYCLES, 1'b1);
      identity_checks();
      relay_case();
      answer_watch = 1'b0;

      // The pulse met exactly the intended edge
      foreach (answer_low_edges[k]) landed = {landed, $sformatf(" %0d", answer_low_edges[k])};
      if (answer_low_edges.size() != 1 || answer_low_edges[0] != reset_edge) begin
        if (answer_low_edges.size() == 0) landed = " (none)";
        report($sformatf(
               "reset after answer: trial %0d: rst_n low at edges%s, expected %0d",
               trial,
               landed,
               reset_edge
               ));
      end
      if (answer_quiet_edges <= longint'(RESET_OPEN_EDGES)) begin
        report($sformatf(
               "reset after answer: trial %0d: %0d edges checked after the reset",
               trial,
               answer_quiet_edges
               ));
      end
      offset_hits[offset-1]++;
    end

    $display("reset after answer: %0d trials, of which %0d, %0d, %0d and %0d at B + 1 to B + 4",
             trials, offset_hits[0], offset_hits[1], offset_hits[2], offset_hits[3]);
    foreach (offset_hits[k]) begin
      if (trials >= ANSWER_OFFSETS && offset_hits[k] == 0) begin
        report($sformatf("reset after answer: no reset at B + %0d", k + 1));
      end
    end
  endtask

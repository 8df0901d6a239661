// =============================================================================
// jk_tb_reset_traffic.svh
// One-edge resets at random points of failing traffic
// =============================================================================

`ifdef JK_TB_PORTS_ONLY
  task automatic reset_traffic();
    $fatal(
        1,
        "reset_traffic needs the slice engines' stop points, which the ports-only mode leaves out");
  endtask
`else
  // ===========================================================================
  // Stop points and errors held by the engines
  // ===========================================================================
  wire [NUM_ENGINES-1:0] engine_stop;
  wire [NUM_ENGINES-1:0] engine_error;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_stop
    assign engine_stop[e]  = u_dut.gen_engine[e].engine.stop_valid;
    assign engine_error[e] = u_dut.gen_engine[e].engine.error_valid;
  end

  // Counts at the units' reset edge, the first that samples the testbench's
  // copy of the units' reset low, while the engines still hold their values
  // from before the reset
  bit reset_watch = 1'b0;
  bit reset_counted = 1'b0;
  int reset_stops;
  int reset_errors;

  always @(posedge clk) begin
    if (reset_watch && !unit_rst_n) begin
      reset_stops   = $countones(engine_stop);
      reset_errors  = $countones(engine_error);
      reset_counted = 1'b1;
      reset_watch   = 1'b0;
    end
  end

  // ===========================================================================
  // No memory request from a reset to the next start of the traffic
  // ===========================================================================
  // Set with a nonblocking write at the falling edge before the reset edge,
  // so the first falling edge checked is the one after it, in the first cycle
  // with the ports closed
  bit traffic_quiet = 1'b0;
  bit quiet_reported = 1'b0;

  always @(negedge clk) begin
    if (traffic_quiet && !quiet_reported && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) begin
      report($sformatf(
             "reset traffic: memory request at cycle %0d before the traffic started again (arvalid %b awvalid %b wvalid %b)",
             cycle,
             m_axi_arvalid,
             m_axi_awvalid,
             m_axi_wvalid
             ));
      quiet_reported = 1'b1;
    end
  end

  // ===========================================================================
  // Resets at random points of the traffic
  // ===========================================================================
  // Each run of the traffic has write failures on and its frames unchecked.
  // The reset falls at the first falling edge from a drawn cycle on at which
  // an engine holds a stop point. The identity checks follow, then a quiet
  // spell without traffic, and the case is laid out again.
  task automatic reset_traffic();
    int resets = int'(get("reset_traffic"));
    int delay_min = int'(get("reset_traffic_delay_min"));
    int delay_max = int'(get("reset_traffic_delay_max"));
    longint failed_total = 0;
    int stops_total = 0;
    if (delay_max < delay_min || delay_min < 0) begin
      $fatal(1, "reset_traffic_delay_min %0d and reset_traffic_delay_max %0d", delay_min,
             delay_max);
    end
    for (int k = 1; k <= resets; k++) begin
      int drawn = int'($urandom_range(delay_max, delay_min));
      longint start;
      longint limit;
      int stops_before;
      int errors_before;
      int consumed;
      longint failed;
      longint decerrs;
      longint writes = 0;
      longint low_edge;

      // Disturbed run
      u_memory.write_error_period = int'(get("reset_traffic_write_error_period"));
      u_memory.write_error_last_id = NUM_ENGINES;
      scoreboard_off = 1'b1;
      traffic_quiet = 1'b0;
      start_traffic();
      start = cycle;
      repeat (drawn) @(posedge clk);
      limit = cycle + get("reset_traffic_limit");
      forever begin
        @(negedge clk);
        if (engine_stop != '0) break;
        if (cycle >= limit) begin
          $fatal(1, "reset %0d: no engine held a stop point within %0d cycles of cycle %0d", k,
                 get("reset_traffic_limit"), start + drawn);
        end
      end
      stops_before = $countones(engine_stop);
      errors_before = $countones(engine_error);
      consumed = frames_consumed;
      failed = u_memory.write_errors;
      decerrs = u_memory.write_decerrs;
      for (int id = 0; id <= NUM_ENGINES; id++) writes += longint'(u_memory.writes_of_id[id]);
      failed_total += failed;
      if (consumed >= visible_total) begin
        report($sformatf(
               "reset traffic: reset %0d came after all %0d frames were consumed", k, visible_total
               ));
      end

      // One edge low
      low_edge = cycle + 1;
      reset_counted = 1'b0;
      reset_watch = 1'b1;
      traffic_quiet <= 1'b1;
      reset_block(RESET_SHORTEST_CYCLES, 1'b1);
      if (!reset_counted) $fatal(1, "reset %0d: the units' reset edge was not seen", k);
      $display(
          "cycle %0d: reset %0d of %0d, rst_n low at edge %0d, %0d cycles into the traffic (drawn %0d), %0d of %0d frames consumed, %0d of %0d record and completion writes failed (%0d DECERR); at the units' reset edge %0d, %0d engines held a stop point and %0d an error (%0d and %0d at the falling edge before the reset)",
          cycle, k, resets, low_edge, low_edge - start, drawn, consumed, visible_total, failed,
          writes, decerrs, low_edge + 2, reset_stops, reset_errors, stops_before, errors_before);
      if (reset_stops == 0) begin
        report(
            $sformatf(
            "reset traffic: reset %0d met no engine with a stop point at the units' reset edge", k
            ));
      end
      stops_total += reset_stops;
      identity_checks();
      repeat (int'(get("reset_traffic_quiet_cycles"))) @(posedge clk);
      relay_case();
    end

    // Checked run
    u_memory.write_error_period = 0;
    scoreboard_off = 1'b0;
    traffic_quiet = 1'b0;
    if (get("reset_traffic_write_error_period") != 0 && failed_total == 0) begin
      report("reset traffic: no write failed while the resets were placed");
    end
    $display(
        "reset traffic: %0d resets, %0d failed writes, %0d engine stop points at the units' reset edges",
        resets, failed_total, stops_total);
  endtask
`endif

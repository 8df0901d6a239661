// =============================================================================
// jk_tb_port_checks.svh
// End-of-run checks from the block's ports alone
// =============================================================================

  // Options whose checks or stimulus need the internal monitors, with the
  // value that turns each off. A case that sets one cannot run here.
  localparam int MONITOR_OPTION_COUNT = 23;
  localparam string MONITOR_OPTIONS[MONITOR_OPTION_COUNT] = '{
      "reset_busy",
      "load_check",
      "error_when_full",
      "finish_out_of_order",
      "queue_loads",
      "fairness_window",
      "fairness_report_window",
      "fairness_capacity",
      "wait_bound",
      "throughput_report",
      "throughput_least_milli",
      "frame_bins",
      "reference_run",
      "disable_channel",
      "stop_admission",
      "stop_consumer_channel",
      "faulty_channel",
      "isolation_conditions",
      "busy_least_pct",
      "backlog_channel",
      "queue_spread",
      "stall_reserve_engines",
      "rewind_channel"
  };
  localparam longint MONITOR_OFF[MONITOR_OPTION_COUNT] = '{
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, -1, 0, -1, -1, 0, 0, -1, 0, 0, -1
  };

  localparam int STATUS_OK = 0;
  localparam int STATUS_DESC = 1;

  function automatic void monitor_expectations();
    for (int k = 0; k < MONITOR_OPTION_COUNT; k++) begin
      if (get(MONITOR_OPTIONS[k]) != MONITOR_OFF[k]) begin
        $fatal(1, "option %s = %0d needs the internal monitors, which the ports-only mode leaves out",
               MONITOR_OPTIONS[k], get(MONITOR_OPTIONS[k]));
      end
    end
  endfunction

  // Each end-of-run check of the full testbench that reads internal signals
  // says that it did not run
  task automatic system_checks();
    int bad_frames = 0;
    final_checks();
    for (int f = 0; f < frame_total; f++) begin
      int status = int'(frame_word(f, 6) & 32'hF);
      if (status != STATUS_OK && status != STATUS_DESC) bad_frames++;
    end
    if (bad_frames > 0) begin
      $display("ports only: retire bound of %0d failed frames not checked, it needs the scheduler's gang stops",
               bad_frames);
    end
    $display("ports only: CYCLES counters not checked against the scheduler's engine starts");
    $display("ports only: gang starts, completion hand-over and engine monitors left out");
    report_rates();
  endtask

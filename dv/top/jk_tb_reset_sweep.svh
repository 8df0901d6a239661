// =============================================================================
// jk_tb_reset_sweep.svh
// Resets swept over the cycles after a frame count
// =============================================================================

  // ===========================================================================
  // Memory transfers in flight
  // ===========================================================================
  // Bursts whose address was taken and whose last read beat or write response
  // has not been, counted at the ports and cleared by a reset with the memory.
  // The valid bits follow, and ARREADY beside ARVALID.
  longint sweep_reads_open = 0;
  longint sweep_writes_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reads_open  <= 0;
      sweep_writes_open <= 0;
    end else begin
      sweep_reads_open <= sweep_reads_open + longint'(m_axi_arvalid && m_axi_arready)
          - longint'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      sweep_writes_open <= sweep_writes_open + longint'(m_axi_awvalid && m_axi_awready)
          - longint'(m_axi_bvalid && m_axi_bready);
    end
  end

  function automatic string sweep_ports();
    return $sformatf(
        "%0d read and %0d write bursts open, AR %b%b R %b AW %b W %b B %b, register AR %b AW %b R %b B %b",
        sweep_reads_open, sweep_writes_open, m_axi_arvalid, m_axi_arready, m_axi_rvalid,
        m_axi_awvalid, m_axi_wvalid, m_axi_bvalid, s_axil_arvalid, s_axil_awvalid, s_axil_rvalid,
        s_axil_bvalid);
  endfunction

  // ===========================================================================
  // Sweep
  // ===========================================================================
  // Reset k is sampled reset_delay + k * reset_sweep_step + 1 edges after
  // the edge at which reset_after_frames frames were checked, and lasts
  // reset_cycles. Each must meet frames still to come. The ports are printed
  // as that first low edge samples them, and the case is laid out again
  // after each reset, so that the run after the last takes it to its end.
  task automatic reset_sweep();
    for (int k = 0; k < int'(get("reset_sweep")); k++) begin
      longint delay = get("reset_delay") + longint'(k) * get("reset_sweep_step");
      start_traffic();
      while (longint'(frames_consumed) < get("reset_after_frames")) @(posedge clk);
      repeat (delay) @(posedge clk);
      @(negedge clk);
      if (frames_consumed >= visible_total) begin
        report($sformatf("reset sweep: every frame was checked before reset %0d, %0d cycles on",
                         k, delay));
      end
      $display("cycle %0d: reset %0d of %0d cycles, %0d cycles after %0d frames, %0d checked; %s",
               cycle, k, get("reset_cycles"), delay, get("reset_after_frames"), frames_consumed,
               sweep_ports());
      `JK_TB_MONITORED($display("cycle %0d: engines busy %b, %s", cycle, u_dut.sched.engine_busy,
                                u_load_monitor.conditions_now());)
      reset_block(int'(get("reset_cycles")), 1'b1);
      identity_checks();
      relay_case();
    end
  endtask

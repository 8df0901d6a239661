// =============================================================================
// jk_tb_abort_checks.svh
// Retire of frames whose record write failed, at the ports
// =============================================================================

  // ===========================================================================
  // Write traffic at the memory port
  // ===========================================================================
  // Each write address is kept with its ID, and each write response is
  // matched to the oldest address of its ID still waiting, as AXI4 orders
  // the responses of one ID.
  typedef struct {
    longint cycle;
    int     id;
    longint address;
    bit     failed;
  } abort_write_t;

  abort_write_t abort_addresses[$];
  abort_write_t abort_responses[$];
  longint       abort_waiting  [int] [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_addresses.delete();
      abort_responses.delete();
      abort_waiting.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        abort_addresses.push_back(abort_write_t'{cycle, int'(m_axi_awid), longint'(m_axi_awaddr),
                                                 1'b0});
        abort_waiting[int'(m_axi_awid)].push_back(longint'(m_axi_awaddr));
      end
      if (m_axi_bvalid && m_axi_bready) begin
        automatic int id = int'(m_axi_bid);
        automatic longint address = -1;
        if (abort_waiting.exists(id) && abort_waiting[id].size() != 0) begin
          address = abort_waiting[id].pop_front();
        end
        abort_responses.push_back(abort_write_t'{cycle, id, address, m_axi_bresp[1]});
      end
    end
  end

  function automatic longint option_or_zero(string name);
    return option.exists(name) ? option[name] : 0;
  endfunction

  // Whether a byte address lies in the reservation of frame f
  function automatic bit in_reservation(int f, longint address);
    int channel = frame_channel(f);
    longint ring_bytes = longint'(1) << out_log2[channel];
    longint start = longint'(frame_word(f, 2)) & (ring_bytes - 1);
    longint offset;
    if (address < out_base[channel] || address >= out_base[channel] + ring_bytes) return 1'b0;
    offset = (address - out_base[channel] - start) & (ring_bytes - 1);
    return offset < longint'(frame_word(f, 3));
  endfunction

  // ===========================================================================
  // Retire of a frame whose record write failed
  // ===========================================================================
  // For every frame that the model ends WRITE in a slice, the gang must be
  // freed within abort_bound cycles of the first failed response of a record
  // write of the frame, and no record write of the frame may be issued after
  // the entry's write. The gang is freed in the fifth cycle after the last
  // response of its completion entry (interface specification, Channel Page).
  localparam int ABORT_FREE_CYCLES = 5;

  task automatic write_abort_checks();
    longint bound = option_or_zero("abort_bound");
    int measured = 0;
    if (bound == 0) return;
    for (int f = 0; f < frame_total; f++) begin
      int channel = frame_channel(f);
      longint entry = longint'({frame_word(f, 1), frame_word(f, 0)});
      longint failed_at = -1;
      longint entry_address_at = -1;
      longint entry_answer_at = -1;
      longint freed_at;
      int writes_after_failure = 0;
      int writes_after_entry = 0;
      string where;
      if (int'(frame_word(f, 6) & 32'hF) != 10 || int'((frame_word(f, 6) >> 4) & 32'h7) != 5)
        continue;
      where = $sformatf("channel %0d frame %0d (tag %08h)", channel, frame_word(f, 4),
                        frame_word(f, 5));
      foreach (abort_responses[k]) begin
        if (abort_responses[k].id < NUM_ENGINES && abort_responses[k].failed &&
            failed_at < 0 && in_reservation(f, abort_responses[k].address)) begin
          failed_at = abort_responses[k].cycle;
        end
        if (abort_responses[k].id == NUM_ENGINES && abort_responses[k].address == entry &&
            !abort_responses[k].failed) begin
          entry_answer_at = abort_responses[k].cycle;
        end
      end
      foreach (abort_addresses[k]) begin
        if (abort_addresses[k].id == NUM_ENGINES && abort_addresses[k].address == entry) begin
          entry_address_at = abort_addresses[k].cycle;
        end
      end
      if (failed_at < 0 || entry_answer_at < 0 || entry_address_at < 0) begin
        report($sformatf(
               "write abort: %s: not measurable (failed response %0d, entry address %0d, entry response %0d)",
               where, failed_at, entry_address_at, entry_answer_at));
        continue;
      end
      foreach (abort_addresses[k]) begin
        if (abort_addresses[k].id < NUM_ENGINES &&
            in_reservation(f, abort_addresses[k].address)) begin
          if (abort_addresses[k].cycle > failed_at) writes_after_failure++;
          if (abort_addresses[k].cycle >= entry_address_at) writes_after_entry++;
        end
      end
      measured++;
      freed_at = entry_answer_at + ABORT_FREE_CYCLES;
      $display("ABORT channel=%0d frame=%0d tag=%08h failed_response=%0d entry_response=%0d freed=%0d interval=%0d record_writes_after_failure=%0d bound=%0d",
               channel, frame_word(f, 4), frame_word(f, 5), failed_at, entry_answer_at,
               freed_at, freed_at - failed_at, writes_after_failure, bound);
      if (freed_at - failed_at > bound) begin
        report($sformatf(
               "write abort: %s: gang freed %0d cycles after the failed record write's response, bound %0d",
               where, freed_at - failed_at, bound));
      end
      if (writes_after_entry != 0) begin
        report($sformatf("write abort: %s: %0d record writes issued after its completion entry",
                         where, writes_after_entry));
      end
    end
    if (measured == 0) report("write abort: the case holds no frame that failed a record write");
  endtask

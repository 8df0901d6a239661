// =============================================================================
// jk_tb_load_monitor.sv
// Context load times and reset coverage at the top level
// =============================================================================

`include "jk_defs.vh"

module jk_tb_load_monitor #(
    parameter int NUM_ENGINES = 8,
    parameter int LOAD_LIMIT  = 300,
    parameter int LATENCY     = 200
) (
    input wire clk,
    input wire rst_n,
    input wire unit_rst_n
);

  // ===========================================================================
  // Engine and memory interface ports, by hierarchical reference
  // ===========================================================================
  logic [NUM_ENGINES-1:0] start_valid;
  logic [NUM_ENGINES-1:0] start_first;
  logic [NUM_ENGINES-1:0] start_gang_mask  [NUM_ENGINES];
  logic [NUM_ENGINES-1:0] load_done;
  logic [NUM_ENGINES-1:0] load_error;
  logic [NUM_ENGINES-1:0] slice_done;
  logic [NUM_ENGINES-1:0] turn_request;
  logic [NUM_ENGINES-1:0] request;
  logic [           39:0] request_address  [NUM_ENGINES];
  logic [NUM_ENGINES-1:0] error_valid;
  logic [NUM_ENGINES-1:0] neighbor_stalled;

  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e++) begin : gen_probe
      assign start_valid[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.start_valid;
      assign start_first[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.start_first;
      assign start_gang_mask[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.start_gang_mask;
      assign turn_request[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.image_request;
      assign load_done[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.ctx.load_done;
      assign load_error[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.ctx.load_error;
      assign slice_done[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.slice_done;
      assign request[e]         = tb_jk_cabac.u_dut.memif.context_read_valid[e]
          && tb_jk_cabac.u_dut.memif.context_read_ready[e];
      assign request_address[e] = tb_jk_cabac.u_dut.memif.context_read_address[40*e+:40];
      assign error_valid[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.error_valid;
      assign neighbor_stalled[e] = tb_jk_cabac.u_dut.gen_engine[e].engine.m_neighbor_valid
          && !tb_jk_cabac.u_dut.gen_engine[e].engine.m_neighbor_ready;
    end
  endgenerate

  wire read_issued = tb_jk_cabac.m_axi_arvalid && tb_jk_cabac.m_axi_arready;
  wire [39:0] read_address = tb_jk_cabac.m_axi_araddr;

  // The limit holds at a fixed read latency of LATENCY cycles or less
  function automatic bit limit_applies();
    return tb_jk_cabac.u_memory.fixed_latency > 0 && tb_jk_cabac.u_memory.fixed_latency <= LATENCY
        && tb_jk_cabac.u_memory.backpressure == 0;
  endfunction

  // Options of the case's tb.cfg, each overridden by a plusarg
  bit load_check = 1'b0;
  bit reset_busy = 1'b0;
  bit error_when_full = 1'b0;
  bit finish_out_of_order = 1'b0;
  int reserve_engines_least = 0;
  int queue_loads = 0;
  int queue_spread = 0;
  int wait_first = 0;
  int wait_per_load = 0;

  function automatic longint read_value(string name);
    int fd;
    string line;
    string key;
    longint value = 0;
    fd = $fopen("tb.cfg", "r");
    if (fd != 0) begin
      while ($fgets(
          line, fd
      ) != 0) begin
        if ($sscanf(line, "%s %d", key, value) == 2 && key == name) break;
        value = 0;
      end
      $fclose(fd);
    end
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  function automatic bit read_option(string name);
    return read_value(name) != 0;
  endfunction

  initial begin
    load_check = read_option("load_check");
    reset_busy = read_option("reset_busy");
    reserve_engines_least = int'(read_value("reset_busy_reserve_engines"));
    error_when_full = read_option("error_when_full");
    finish_out_of_order = read_option("finish_out_of_order");
    queue_loads = int'(read_value("queue_loads"));
    queue_spread = int'(read_value("queue_spread"));
    wait_first = int'(read_value("queue_wait_first"));
    wait_per_load = int'(read_value("queue_wait_per_load"));
    #1;
    if ((load_check || queue_loads > 0) && !limit_applies()) begin
      $error("load_check needs a fixed read latency of at most %0d cycles and no backpressure",
             LATENCY);
    end
  end

  // ===========================================================================
  // One load a gang, kept under its first engine
  // ===========================================================================
  bit     [NUM_ENGINES-1:0] open = '0;
  logic   [NUM_ENGINES-1:0] gang_mask        [NUM_ENGINES];
  logic   [NUM_ENGINES-1:0] engines_done     [NUM_ENGINES];
  longint                   image_lines      [NUM_ENGINES][$];
  longint                   start_cycle      [NUM_ENGINES];
  longint                   request_cycle    [NUM_ENGINES];
  longint                   read_cycle       [NUM_ENGINES];
  longint                   turn_cycle       [NUM_ENGINES];
  logic   [NUM_ENGINES-1:0] turn_request_last = '0;
  longint                   cycle = 0;
  int                       loads = 0;
  int                       loads_over = 0;
  int                       longest_load = 0;
  int                       longest_wait = 0;

  typedef struct {
    logic [NUM_ENGINES-1:0] mask;
    int                     first;
    longint                 start;
    longint                 turn;
    longint                 request;
    longint                 read;
    longint                 finish;
  } load_t;
  load_t timed[$];

  // A load is timed from the first memory read of its image. The wait from
  // the gang start to the engine's first request is reported beside it.
  function automatic void close_load(int first, string how);
    int load_cycles;
    int wait_cycles;
    open[first] = 1'b0;
    if (how != "") begin
      $display("context load: gang %b at cycle %0d %s", gang_mask[first], start_cycle[first], how);
      if (load_check) begin
        $error("load check: the load of gang %b at cycle %0d was not timed (%s)", gang_mask[first],
               start_cycle[first], how);
      end
      return;
    end
    load_cycles = int'(cycle - read_cycle[first]);
    wait_cycles = int'(request_cycle[first] - start_cycle[first]);
    timed.push_back('{mask: gang_mask[first], first: first, start: start_cycle[first],
                      turn: turn_cycle[first], request: request_cycle[first],
                      read: read_cycle[first], finish: cycle});
    loads++;
    if (load_cycles > longest_load) longest_load = load_cycles;
    if (wait_cycles > longest_wait) longest_wait = wait_cycles;
    $display(
        "context load: gang %b started at cycle %0d, first request after %0d cycles, first memory read %0d cycles later, loaded %0d cycles after that",
        gang_mask[first], start_cycle[first], wait_cycles,
        read_cycle[first] - request_cycle[first], load_cycles);
    if (load_cycles > LOAD_LIMIT && load_check) begin
      loads_over++;
      $error("context load of gang %b took %0d cycles from its first memory read, limit %0d",
             gang_mask[first], load_cycles, LOAD_LIMIT);
    end
  endfunction

  function automatic void follow_loads();
    for (int first = 0; first < NUM_ENGINES; first++) begin
      if (!open[first]) continue;

      // Banks written, from the first request on
      if (request_cycle[first] >= 0) engines_done[first] |= load_done & gang_mask[first];

      // Turn request of the first engine, as it rises
      if (turn_cycle[first] < 0 && turn_request[first] && !turn_request_last[first]) begin
        turn_cycle[first] = cycle;
      end

      // Requests of the gang's engines, and the first of them
      if (request_cycle[first] < 0 && (request & gang_mask[first]) != 0) begin
        request_cycle[first] = cycle;
      end
      if (read_cycle[first] < 0) begin
        for (int k = 0; k < NUM_ENGINES; k++) begin
          if (request[k] && gang_mask[first][k]) begin
            image_lines[first].push_back(longint'(request_address[k]));
          end
        end
      end

      // First memory read of one of the lines the gang has requested. The
      // image lines may be requested in any order, so the image base is not
      // known from the first request alone.
      if (read_cycle[first] < 0 && request_cycle[first] >= 0 && read_issued) begin
        foreach (image_lines[first][k]) begin
          if (image_lines[first][k] == longint'(read_address)) read_cycle[first] = cycle;
        end
      end

      if (read_cycle[first] >= 0 && engines_done[first] == gang_mask[first]) begin
        close_load(first, "");
      end else if ((load_error & gang_mask[first]) != 0) begin
        close_load(first, "ended with a load error");
      end else if ((slice_done & gang_mask[first]) != 0 && request_cycle[first] < 0) begin
        close_load(first, "ended before any context read");
      end
    end

    // A gang starts, and its first engine opens the load
    for (int first = 0; first < NUM_ENGINES; first++) begin
      if (start_valid[first] && start_first[first]) begin
        if (open[first]) close_load(first, "was cut by the next start");
        open[first] = 1'b1;
        gang_mask[first] = start_gang_mask[first];
        engines_done[first] = '0;
        start_cycle[first] = cycle;
        request_cycle[first] = -1;
        read_cycle[first] = -1;
        turn_cycle[first] = -1;
        image_lines[first].delete();
      end
    end
    turn_request_last = turn_request;
  endfunction

  // ===========================================================================
  // Queued loads
  // ===========================================================================
  // A load ahead of load L requested its turn before L, or in the same cycle
  // from a lower first engine, and had not ended by L's request. Turns are
  // taken in that order, so the last of them is the one L follows.
  function automatic void queue_checks();
    longint earliest = -1;
    longint latest = -1;
    int deepest = 0;
    int failures = 0;
    int worst_load = 0;
    longint worst_slack = -1;
    if (queue_loads == 0) return;
    foreach (timed[k]) begin
      if (timed[k].turn < 0) begin
        $error("context load of gang %b: no turn request was seen", timed[k].mask);
        failures++;
      end
      if (earliest < 0 || timed[k].start < earliest) earliest = timed[k].start;
      if (timed[k].start > latest) latest = timed[k].start;
    end
    foreach (timed[k]) begin
      int ahead = 0;
      int follows = -1;
      longint wait_cycles = timed[k].request - timed[k].turn;
      longint bound;
      longint load_cycles = timed[k].finish - timed[k].read;
      foreach (timed[j]) begin
        bit earlier = timed[j].turn < timed[k].turn
            || (timed[j].turn == timed[k].turn && timed[j].first < timed[k].first);
        if (j == k || !earlier || timed[j].finish <= timed[k].turn) continue;
        ahead++;
        if (follows < 0 || timed[j].turn > timed[follows].turn
            || (timed[j].turn == timed[follows].turn && timed[j].first > timed[follows].first)) begin
          follows = j;
        end
      end
      bound = longint'(wait_first) + longint'(wait_per_load) * longint'(ahead);
      if (ahead > deepest) deepest = ahead;
      if (load_cycles > worst_load) worst_load = int'(load_cycles);
      if (worst_slack < 0 || bound - wait_cycles < worst_slack) worst_slack = bound - wait_cycles;
      $display("CTX_LOAD gang=%b start=%0d to_turn_request=%0d ahead=%0d wait=%0d wait_bound=%0d to_first_memory_read=%0d load=%0d limit=%0d follows=%0d ended=%0d",
               timed[k].mask, timed[k].start, timed[k].turn - timed[k].start, ahead, wait_cycles,
               bound, timed[k].read - timed[k].start, load_cycles, LOAD_LIMIT,
               follows < 0 ? -1 : timed[follows].first,
               follows < 0 ? -1 : timed[follows].finish - timed[k].start);
      if (wait_cycles > bound) begin
        $error("context load of gang %b waited %0d cycles for its first read request behind %0d loads, bound %0d",
               timed[k].mask, wait_cycles, ahead, bound);
        failures++;
      end
      if (follows >= 0 && timed[k].request > timed[follows].finish) begin
        $error("context load of gang %b made its first read request at cycle %0d, after the load ahead of gang %b ended at cycle %0d",
               timed[k].mask, timed[k].request, timed[follows].mask, timed[follows].finish);
        failures++;
      end
      if (load_cycles > LOAD_LIMIT) begin
        $error("context load of gang %b took %0d cycles from its first memory read, limit %0d",
               timed[k].mask, load_cycles, LOAD_LIMIT);
        failures++;
      end
    end
    $display("CTX_LOAD_WORST loads=%0d deepest_queue=%0d start_spread=%0d worst_load=%0d limit=%0d worst_wait_slack=%0d failures=%0d",
             timed.size(), deepest, latest - earliest, worst_load, LOAD_LIMIT, worst_slack, failures);

    // Premises of the case: every load timed, started together, all queued
    if (timed.size() != queue_loads) begin
      $error("%0d context loads were timed, the case makes %0d", timed.size(), queue_loads);
    end
    if (latest - earliest > queue_spread) begin
      $error("the gangs started over %0d cycles, more than the %0d of the case", latest - earliest,
             queue_spread);
    end
    if (deepest < queue_loads - 1) begin
      $error("the deepest queue held %0d loads ahead, the case needs %0d", deepest,
             queue_loads - 1);
    end
  endfunction

  // ===========================================================================
  // What a reset in mid-traffic meets
  // ===========================================================================
  // Completion entries are followed at the scheduler's port to the record
  // writer, which writes their lines and answers them in the order it takes
  // them, several at a time. An entry handed over again after a failed
  // answer is a retry. It is in progress from the last of its eight words at
  // the memory interface, so that its line is on its way to memory, to its
  // own answer. The reservation is the one of the admission unit.
  wire                       completion_taken = tb_jk_cabac.u_dut.sched.completion_valid
      && tb_jk_cabac.u_dut.sched.completion_ready;
  wire                       completion_done = tb_jk_cabac.u_dut.sched.completion_done;
  wire                       completion_failed = tb_jk_cabac.u_dut.sched.completion_failed;
  wire [`JK_CHANNEL_W-1:0] completion_channel = tb_jk_cabac.u_dut.sched.completion_channel;
  wire [               31:0] completion_offset = tb_jk_cabac.u_dut.sched.completion_offset;
  wire                       line_flushed = tb_jk_cabac.u_dut.rec.m_write_valid[NUM_ENGINES]
      && tb_jk_cabac.u_dut.rec.m_write_ready[NUM_ENGINES]
      && tb_jk_cabac.u_dut.rec.m_write_flush[NUM_ENGINES];
  wire                       reserve_valid = tb_jk_cabac.u_dut.sched.admit.reserve_valid;
  wire [`JK_CHANNEL_W-1:0] reserve_channel = tb_jk_cabac.u_dut.sched.admit.reserve_channel;
  wire [`JK_MAX_ENGINES-1:0] reserve_mask = tb_jk_cabac.u_dut.sched.admit.reserve_mask;

  // Entry key: channel above the ring index
  longint handed_key[$];
  bit     handed_retry[$];
  longint failed_key[$];
  int     retries_handed = 0;
  int     lines_flushed = 0;
  int     retries_flushed = 0;
  int     retries_answered = 0;
  bit     reserved_last = 1'b0;
  logic   [`JK_MAX_ENGINES-1:0] reserved_mask_last = '0;
  bit     was_running = 1'b0;
  int     resets_checked = 0;

  // Each condition, and each pair of them, since the last reset
  localparam int LOAD = 0;
  localparam int RETRY = 1;
  localparam int RESERVATION = 2;
  bit     [2:0] seen_any = '0;
  longint       first_pair   [3];

  function automatic bit load_in_progress();
    for (int first = 0; first < NUM_ENGINES; first++) begin
      if (open[first] && request_cycle[first] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit retry_in_progress();
    return retries_flushed > 0;
  endfunction

  // A failed entry not yet answered again
  function automatic bit retry_waiting();
    return retries_handed > 0 || failed_key.size() > 0;
  endfunction

  // A reservation counts when it holds at least reset_busy_reserve_engines
  function automatic bit reservation_held();
    return reserve_valid === 1'b1 && $countones(reserve_mask) >= reserve_engines_least;
  endfunction

  // Called by the testbench at the falling edge: the state of the loads and
  // retries is the one left by the rising edge before, and the reservation
  // is the one of the current cycle, as the reset will sample them
  function automatic bit busy_point();
    return load_in_progress() && retry_in_progress() && reservation_held();
  endfunction

  function automatic string conditions_now();
    string load = "idle";
    string retry = "idle";
    string reservation = "not held";
    if (load_in_progress()) load = "in progress";
    if (retry_in_progress()) retry = "in progress";
    else if (retry_waiting()) retry = "waiting";
    if (reserve_valid === 1'b1) begin
      reservation = $sformatf("held for channel %0d on engines %b", reserve_channel, reserve_mask);
    end
    return $sformatf("context load %s, completion retry %s, head-of-line reservation %s", load,
                     retry, reservation);
  endfunction

  function automatic string overlaps_seen();
    string names[3] = '{"load and retry", "load and reservation", "retry and reservation"};
    string text = $sformatf("seen: load %0d retry %0d reservation %0d; together:", seen_any[LOAD],
                            seen_any[RETRY], seen_any[RESERVATION]);
    for (int k = 0; k < 3; k++) begin
      if (first_pair[k] < 0) text = {text, " ", names[k], " never"};
      else text = {text, $sformatf(" %s from cycle %0d", names[k], first_pair[k])};
    end
    return text;
  endfunction

  function automatic void clear_completions();
    handed_key.delete();
    handed_retry.delete();
    failed_key.delete();
    retries_handed = 0;
    lines_flushed = 0;
    retries_flushed = 0;
    retries_answered = 0;
    reserved_last = 1'b0;
    reserved_mask_last = '0;
    seen_any = '0;
    for (int k = 0; k < 3; k++) first_pair[k] = -1;
  endfunction

  function automatic void follow_completions();
    bit [2:0] now;
    if (completion_done && handed_key.size() != 0) begin
      longint key = handed_key.pop_front();
      if (lines_flushed > 0) lines_flushed--;
      if (handed_retry.pop_front()) begin
        retries_handed--;
        retries_answered++;
        if (retries_flushed > 0) retries_flushed--;
      end
      if (completion_failed) begin
        failed_key.push_back(key);
        $display("cycle %0d: the completion entry of channel %0d at ring index %08h failed", cycle,
                 key >> 32, key & 64'hFFFF_FFFF);
      end
    end
    if (completion_taken) begin
      longint key = longint'(completion_channel) << 32 | longint'(completion_offset);
      bit retry = 1'b0;
      foreach (failed_key[k]) begin
        if (failed_key[k] == key) begin
          failed_key.delete(k);
          retry = 1'b1;
          break;
        end
      end
      if (retry) begin
        retries_handed++;
        $display("cycle %0d: the completion entry of channel %0d at ring index %08h is retried",
                 cycle, completion_channel, completion_offset);
      end
      handed_key.push_back(key);
      handed_retry.push_back(retry);
    end
    // Lines go to memory in the order their entries were taken
    if (line_flushed && lines_flushed < handed_retry.size()) begin
      if (handed_retry[lines_flushed]) begin
        retries_flushed++;
        $display("cycle %0d: the retried completion line goes to memory", cycle);
      end
      lines_flushed++;
    end

    // Reservations as they are made and end
    if (reset_busy && (reserve_valid !== reserved_last || (reserve_valid === 1'b1
        && reserve_mask !== reserved_mask_last))) begin
      if (reserve_valid === 1'b1) begin
        $display("cycle %0d: head-of-line reservation for channel %0d on engines %b", cycle,
                 reserve_channel, reserve_mask);
      end else begin
        $display("cycle %0d: head-of-line reservation ended", cycle);
      end
    end
    reserved_last = reserve_valid === 1'b1;
    reserved_mask_last = reserve_mask;

    // Overlaps, for the report of a run that never meets all three
    now = {reservation_held(), retry_in_progress(), load_in_progress()};
    seen_any |= now;
    if (now[LOAD] && now[RETRY] && first_pair[0] < 0) first_pair[0] = cycle;
    if (now[LOAD] && now[RESERVATION] && first_pair[1] < 0) first_pair[1] = cycle;
    if (now[RETRY] && now[RESERVATION] && first_pair[2] < 0) first_pair[2] = cycle;
  endfunction

  initial clear_completions();

  function automatic void watch_reset();
    if (!rst_n && was_running) begin
      resets_checked++;
      $display("reset at cycle %0d: %s", cycle, conditions_now());
      if (reset_busy && !busy_point()) begin
        $error("the reset met no context load, completion retry and head-of-line reservation together");
      end
    end
    was_running = rst_n;
  endfunction

  // ===========================================================================
  // Neighbor FIFOs when an engine reports an error
  // ===========================================================================
  // An engine whose neighbor output is offered and not taken has a full FIFO
  // in front of it. A FIFO counts as full at an error when it was full within
  // the last FULL_WINDOW cycles, because the erring engine may have pushed
  // its last entry just before.
  localparam int FULL_WINDOW = 32;

  logic   [NUM_ENGINES-1:0] error_seen = '0;
  longint                   stalled_cycle        [NUM_ENGINES];
  int                       errors_when_full = 0;

  function automatic void watch_errors();
    logic [NUM_ENGINES-1:0] full;
    for (int k = 0; k < NUM_ENGINES; k++) begin
      if (neighbor_stalled[k]) stalled_cycle[k] = cycle;
      full[k] = stalled_cycle[k] > 0 && cycle - stalled_cycle[k] <= FULL_WINDOW;
    end
    for (int k = 0; k < NUM_ENGINES; k++) begin
      if (error_valid[k] && !error_seen[k]) begin
        $display(
            "cycle %0d: engine %0d reports an error, neighbor FIFOs full in front of engines %b",
            cycle, k, full);
        if (full != 0) errors_when_full++;
      end
    end
    error_seen = error_valid;
  endfunction

  // ===========================================================================
  // Gangs that finish ahead of gangs started before them
  // ===========================================================================
  bit     [NUM_ENGINES-1:0] running = '0;
  logic   [NUM_ENGINES-1:0] running_mask         [NUM_ENGINES];
  logic   [NUM_ENGINES-1:0] slices_ended         [NUM_ENGINES];
  longint                   start_serial         [NUM_ENGINES];
  logic   [NUM_ENGINES-1:0] slice_done_last = '0;
  longint                   next_serial = 0;
  int                       finished_early = 0;

  function automatic void watch_finishes();
    logic [NUM_ENGINES-1:0] ended = slice_done & ~slice_done_last;
    slice_done_last = slice_done;
    for (int first = 0; first < NUM_ENGINES; first++) begin
      if (!running[first]) continue;
      slices_ended[first] |= ended & running_mask[first];
      if (slices_ended[first] != running_mask[first]) continue;
      running[first] = 1'b0;
      for (int other = 0; other < NUM_ENGINES; other++) begin
        if (running[other] && start_serial[other] < start_serial[first]) begin
          finished_early++;
          $display("cycle %0d: gang %b finished ahead of gang %b, which started before it", cycle,
                   running_mask[first], running_mask[other]);
          break;
        end
      end
    end
    for (int first = 0; first < NUM_ENGINES; first++) begin
      if (start_valid[first] && start_first[first]) begin
        running[first] = 1'b1;
        running_mask[first] = start_gang_mask[first];
        slices_ended[first] = '0;
        start_serial[first] = next_serial++;
      end
    end
  endfunction

  // ===========================================================================
  // Every cycle
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    watch_reset();
    if (!unit_rst_n) clear_completions();
    if (unit_rst_n) follow_completions();
    if (unit_rst_n) watch_errors();
    if (!unit_rst_n) running = '0;
    else watch_finishes();
    if (!unit_rst_n) open = '0;
    else follow_loads();
  end

  final begin
    queue_checks();
    if (reset_busy && resets_checked == 0) $error("no reset in mid-traffic was seen");
    if (finish_out_of_order && finished_early == 0) begin
      $error("no gang finished ahead of a gang started before it");
    end
    if (error_when_full && errors_when_full == 0) begin
      $error("no engine reported an error while a neighbor FIFO was full");
    end
    if (load_check && loads == 0) $error("load check: no context load was timed");
    $display(
        "context loads: %0d timed, longest %0d cycles from the first memory read, longest wait %0d cycles from the gang start to the first request, %0d over %0d",
        loads, longest_load, longest_wait, loads_over, LOAD_LIMIT);
  end

endmodule

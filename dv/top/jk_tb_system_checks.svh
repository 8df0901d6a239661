// =============================================================================
// jk_tb_system_checks.svh
// Retire bound, service share and throughput checks
// =============================================================================

  localparam int STATUS_OK = 0;
  localparam int STATUS_DESC = 1;
  localparam int STATUS_WRITE = 10;
  localparam int STATUS_WATCHDOG = 11;
  localparam int CH_WEIGHT = int'(`JK_CH_WEIGHT);
  localparam int CH_CONTROL = 'h00;
  localparam int REG_CONTROL = int'(`JK_REG_CONTROL);

  bit admission_stopped = 1'b0;

  function automatic string status_name(int code);
    string names[12] = '{"OK", "DESC", "HEADER", "WINDOW", "READ", "SYNTAX", "OVERRUN",
                         "TERMINATE", "BINCAP", "BUDGET", "WRITE", "WATCHDOG"};
    return code < 12 ? names[code] : $sformatf("CODE%0d", code);
  endfunction

  function automatic int frame_status(int frame);
    return int'(frame_word(frame, 6) & 32'hF);
  endfunction

  function automatic int frame_slices(int frame);
    return 1 << int'((frame_word(frame, 6) >> 24) & 32'h3);
  endfunction

  function automatic longint latest(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Weight of each channel, from the set-up writes of the case
  function automatic int channel_weight(int channel);
    int weight = 1;
    foreach (register_writes[k]) begin
      if (int'(register_writes[k][47:32]) == page(channel, CH_WEIGHT)) begin
        weight = int'(register_writes[k][7:0]);
      end
    end
    return weight;
  endfunction

  // Frames of each channel that run on a gang
  function automatic void monitor_expectations();
    for (int c = 0; c < channel_count; c++) begin
      int count = 0;
      foreach (channel_frames[c][k]) begin
        if (frame_status(channel_frames[c][k]) != STATUS_DESC) count++;
      end
      u_sched_monitor.expect_frames(c, count, channel_weight(c));
    end
    u_sched_monitor.starts_limit = int'(get("stop_admission"));
    u_sched_monitor.head_slices = int'(get("wait_slices"));
  endfunction

  // ===========================================================================
  // Retire bound
  // ===========================================================================
  // Start of the next gang of the same channel on the same first region, or
  // -1. A channel rewound after a failed completion write places its next
  // frame on the failed frame's ring index.
  function automatic longint next_on_region(int g);
    for (int h = g + 1; h < u_sched_monitor.gangs.size(); h++) begin
      if (u_sched_monitor.gangs[h].channel == u_sched_monitor.gangs[g].channel &&
          u_sched_monitor.gangs[h].offset_known && u_sched_monitor.gangs[g].offset_known &&
          u_sched_monitor.gangs[h].offset == u_sched_monitor.gangs[g].offset) begin
        return u_sched_monitor.gangs[h].start;
      end
    end
    return -1;
  endfunction

  // Every frame with a stream, header or write error retires within the bound
  // of the cycle its gang has stopped. A memory that holds a read for longer
  // than the specified latency lies outside the bound for the gang's release,
  // so only the completion answer is held to it then.
  task automatic retire_checks();
    int bound = int'(get("retire_bound"));
    bit release_exempt = get("hold_cycles") > longint'(get("read_latency_max")) &&
        get("hold_cycles") > 400;
    longint worst_final = -1;
    longint worst_flag = -1;
    int bad_frames = 0;
    for (int f = 0; f < frame_total; f++) begin
      int channel = frame_channel(f);
      int status = frame_status(f);
      longint index = longint'(frame_word(f, 2));
      int g;
      bit failed;
      longint answer;
      longint flag;
      longint stop;
      longint release_cycle;
      longint retire;
      string where;
      if (status == STATUS_OK || status == STATUS_DESC) continue;
      bad_frames++;
      where = $sformatf("channel %0d frame %0d (tag %08h, %s)", channel, frame_word(f, 4),
                        frame_word(f, 5), status_name(status));
      g = u_sched_monitor.gang_of(channel, index);
      if (g < 0) begin
        report($sformatf("%s: no gang was seen to run it", where));
        continue;
      end
      answer = u_sched_monitor.answer_before(channel, index, next_on_region(g), failed);
      stop = u_sched_monitor.gangs[g].final_stop;
      flag = u_sched_monitor.gangs[g].first_flag;
      release_cycle = u_sched_monitor.gangs[g].free;
      if (status == STATUS_WRITE && failed) begin
        // A completion line that failed for good: its first failed answer is the flag
        foreach (u_sched_monitor.answers[k]) begin
          if (u_sched_monitor.answers[k].channel == channel && u_sched_monitor.answers[k].failed &&
              u_sched_monitor.answers[k].handed >= u_sched_monitor.gangs[g].start &&
              (u_sched_monitor.answers[k].offset & INDEX_MASK) == (index & INDEX_MASK)) begin
            if (flag < 0 || u_sched_monitor.answers[k].cycle < flag) begin
              flag = u_sched_monitor.answers[k].cycle;
            end
          end
        end
      end
      if (answer < 0 || stop < 0 || release_cycle < 0 || flag < 0) begin
        report($sformatf(
               "%s: retire not measurable (stopped %0d, first flag %0d, answered %0d, freed %0d)",
               where,
               stop,
               flag,
               answer,
               release_cycle
               ));
        continue;
      end
      retire = release_exempt ? answer : latest(answer, release_cycle);
      $display(
          "RETIRE channel=%0d frame=%0d tag=%08h status=%s from_final=%0d from_flag=%0d answer_from_final=%0d release_from_final=%0d bound=%0d",
          channel, frame_word(f, 4), frame_word(f, 5), status_name(status), retire - stop,
          retire - flag, answer - stop, release_cycle - stop, bound);
      if (retire - stop > longint'(bound)) begin
        report($sformatf("%s: retired %0d cycles after its error became final, bound %0d", where,
                         retire - stop, bound));
      end
      if (retire - stop > worst_final) worst_final = retire - stop;
      if (retire - flag > worst_flag) worst_flag = retire - flag;
    end
    if (bad_frames > 0) begin
      $display("RETIRE_WORST frames=%0d from_final=%0d from_flag=%0d bound=%0d%s", bad_frames,
               worst_final, worst_flag, bound, release_exempt ? " release_exempt=1" : "");
    end
  endtask

  // ===========================================================================
  // Engine-cycle counters against the count at the scheduler ports
  // ===========================================================================
  // The counters and the testbench may differ by one cycle at each end of a
  // gang's ownership, so each engine start allows one cycle either way.
  task automatic cycle_counter_checks();
    for (int c = 0; c < channel_count; c++) begin
      longint counted = u_sched_monitor.channel_cycles[c];
      longint slack = longint'(u_sched_monitor.channel_engine_starts[c]);
      longint register_value;
      longint difference;
      read_counter(c, CH_CYCLES_LO, register_value);
      difference = register_value - counted;
      $display("CYCLES channel=%0d counted=%0d register=%0d difference=%0d allowed=%0d reserved_idle=%0d",
               c, counted, register_value, difference, slack,
               u_sched_monitor.channel_reserved_idle[c]);
      if (difference > slack || difference < -slack) begin
        report($sformatf(
               "channel %0d: CYCLES reads %0d, the scheduler ports give %0d engine-cycles",
               c,
               register_value,
               counted
               ));
      end
    end
  endtask

  // ===========================================================================
  // Backlogged interval
  // ===========================================================================
  // A channel whose frames all fail their descriptor check runs no gang and
  // spends no engine-cycles, so it takes no part in the shares. It leaves the
  // backlog when its last descriptor returns, and every other channel when
  // its last frame starts. The interval opens once every channel that runs
  // gangs has started one.
  function automatic bit runs_gangs(int channel);
    return u_sched_monitor.channel_frames_expected[channel] > 0;
  endfunction

  function automatic bit backlog_interval(output longint from, output longint to);
    from = -1;
    to   = -1;
    for (int c = 0; c < channel_count; c++) begin
      longint last;
      if (channel_frames[c].size() == 0) continue;
      if (runs_gangs(c)) begin
        longint first = -1;
        foreach (u_sched_monitor.gangs[g]) begin
          if (u_sched_monitor.gangs[g].channel == c) begin
            first = u_sched_monitor.gangs[g].start;
            break;
          end
        end
        last = u_sched_monitor.channel_last_start[c];
        if (first < 0 || last < 0) begin
          report($sformatf("backlog: channel %0d never started a frame", c));
          return 1'b0;
        end
        if (first > from) from = first;
      end else begin
        int fetched_channel;
        logic [31:0] tag = frame_word(channel_frames[c][channel_frames[c].size()-1], 5);
        last = u_sched_monitor.fetch_of(tag, fetched_channel);
        if (last < 0 || fetched_channel != c) begin
          report($sformatf("backlog: the last descriptor of channel %0d (tag %08h) was not seen",
                           c, tag));
          return 1'b0;
        end
      end
      if (to < 0 || last < to) to = last;
    end
    if (from < 0 || to <= from) begin
      report($sformatf("backlog: no interval with every channel backlogged (from %0d to %0d)",
                       from, to));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Service share over windows of frames
  // ===========================================================================
  // The window of frames k to k + W - 1 of a channel spans from the start of
  // frame k to the release of frame k + W - 1. Windows count only while every
  // channel with frames is backlogged, that is up to the last start of the
  // first channel to run dry. With whole_interval a channel with fewer than W
  // frames takes the backlogged interval as its one window.
  function automatic real worst_window(int channel, int window, longint backlog_from,
                                       longint backlog_end, real target, bit capacity,
                                       bit lower_only, bit whole_interval, int gang_list[$],
                                       output int windows, output int worst_first,
                                       output real worst_share);
    real worst_deviation = 0.0;
    bit whole = whole_interval && channel_frames[channel].size() < window;
    windows = 0;
    worst_first = -1;
    worst_share = -1.0;
    for (int k = 0; whole ? k == 0 : k + window <= gang_list.size(); k++) begin
      longint from = whole ? backlog_from : u_sched_monitor.gangs[gang_list[k]].start;
      longint to = whole ? backlog_end : u_sched_monitor.gangs[gang_list[k+window-1]].free;
      longint own;
      longint all;
      real share;
      real deviation;
      if (to < 0 || to > backlog_end) break;
      own = u_sched_monitor.charged_between(channel, from, to);
      all = capacity ? longint'(NUM_ENGINES) * (to - from) :
          u_sched_monitor.charged_between(-1, from, to);
      if (all == 0) continue;
      share = real'(own) / real'(all);
      deviation = (share - target) / target;
      if (deviation < 0) deviation = -deviation;
      else if (lower_only) deviation = 0.0;
      windows++;
      if (worst_share < 0 || deviation > worst_deviation) begin
        worst_deviation = deviation;
        worst_share = share;
        worst_first = k;
      end
    end
    return worst_deviation;
  endfunction

  // Bound of the rule's error in a window: the channel's largest frame, with
  // the idle engines that its reservation held, plus one quantum, over the
  // window's engine-cycles. The other channels' lag moves the window's total,
  // so the bound with every channel's largest frame and quantum, weighted by
  // the channel's target, is printed too. Neither is checked.
  localparam longint QUANTUM = 512;

  // Largest fairness charge of one frame of a channel, and its number in
  // start order
  function automatic longint largest_charge(int channel, int gang_list[$], output int frame);
    longint largest = -1;
    longint previous = 0;
    frame = -1;
    foreach (gang_list[k]) begin
      int g = gang_list[k];
      longint start = u_sched_monitor.gangs[g].start;
      longint charge = u_sched_monitor.gangs[g].engine_cycles +
          u_sched_monitor.reserved_between(channel, previous, start + 1);
      if (charge > largest) begin
        largest = charge;
        frame = k;
      end
      previous = start + 1;
    end
    return largest;
  endfunction

  function automatic void fairness_bound(int channel, int window, int first, bit whole_interval,
                                         longint backlog_from, longint backlog_end,
                                         bit capacity, real target, real deviation,
                                         int gang_lists[int][$]);
    int largest_frame;
    longint largest = largest_charge(channel, gang_lists[channel], largest_frame);
    longint others = 0;
    longint from;
    longint to;
    longint all;
    real bound;
    real bound_all;
    bit whole = whole_interval && channel_frames[channel].size() < window;
    foreach (gang_lists[c]) begin
      int frame;
      if (channel_frames[c].size() == 0 || !runs_gangs(c)) continue;
      others += largest_charge(c, gang_lists[c], frame) + QUANTUM;
    end
    from = whole ? backlog_from : u_sched_monitor.gangs[gang_lists[channel][first]].start;
    to = whole ? backlog_end : u_sched_monitor.gangs[gang_lists[channel][first+window-1]].free;
    all = capacity ? longint'(NUM_ENGINES) * (to - from) :
        u_sched_monitor.charged_between(-1, from, to);
    bound = all > 0 ? real'(largest + QUANTUM) / real'(all) / target : 0.0;
    bound_all = all > 0 ? (real'(largest + QUANTUM) + target * real'(others)) / real'(all) / target :
        0.0;
    $display("FAIRNESS_BOUND channel=%0d largest_frame=%0d largest_charge=%0d quantum=%0d window_engine_cycles=%0d bound_pct=%0.2f bound_with_others_pct=%0.2f worst_deviation_pct=%0.2f within_bound=%0d",
             channel, largest_frame, largest, QUANTUM, all, 100.0 * bound, 100.0 * bound_all,
             100.0 * deviation, deviation <= bound);
  endfunction

  task automatic fairness_checks();
    int window = int'(get("fairness_window"));
    int report_window = int'(get("fairness_report_window"));
    real tolerance = real'(get("fairness_tolerance_pct")) / 100.0;
    longint checked = get("fairness_channels");
    bit lower_only = get("fairness_lower_only") != 0;
    bit capacity = get("fairness_capacity") != 0;
    bit whole_interval = get("fairness_whole_interval") != 0;
    string basis = capacity ? "capacity" : "spent";
    longint backlog_from;
    longint backlog_end;
    int total_weight = 0;
    int gang_list[int][$];
    if (window <= 0) return;
    if (!backlog_interval(backlog_from, backlog_end)) return;
    for (int c = 0; c < channel_count; c++) begin
      if (channel_frames[c].size() > 0 && runs_gangs(c)) total_weight += channel_weight(c);
    end
    foreach (u_sched_monitor.gangs[g]) gang_list[u_sched_monitor.gangs[g].channel].push_back(g);
    $display("FAIRNESS_SPAN backlog_end=%0d total_weight=%0d window=%0d reserved_idle=%0d backlog_from=%0d",
             backlog_end, total_weight, window, u_sched_monitor.reserved_idle_total, backlog_from);
    for (int c = 0; c < channel_count; c++) begin
      real target;
      real worst_share;
      real worst_deviation;
      int windows;
      int worst_first;
      if (channel_frames[c].size() == 0 || !runs_gangs(c)) continue;
      if (checked >= 0 && !checked[c]) continue;
      target = real'(channel_weight(c)) / real'(total_weight);
      worst_deviation = worst_window(c, window, backlog_from, backlog_end, target, capacity,
                                     lower_only, whole_interval, gang_list[c], windows,
                                     worst_first, worst_share);
      $display(
          "FAIRNESS channel=%0d weight=%0d windows=%0d worst_first_frame=%0d worst_share=%0.4f target=%0.4f worst_deviation_pct=%0.2f limit_pct=%0.1f basis=%s%s",
          c, channel_weight(c), windows, worst_first, worst_share, target, 100.0 * worst_deviation,
          100.0 * tolerance, basis,
          whole_interval && channel_frames[c].size() < window ? " window=backlog" : "");
      if (windows > 0) begin
        fairness_bound(c, window, worst_first, whole_interval, backlog_from, backlog_end,
                       capacity, target, worst_deviation, gang_list);
      end
      if (windows == 0) begin
        report($sformatf("fairness data: channel %0d has no whole window of %0d frames while backlogged",
                         c, window));
      end else if (worst_deviation > tolerance) begin
        report($sformatf(
               "fairness: channel %0d %s its share, %0.4f in frames %0d to %0d, target %0.4f (%0.1f %%)",
               c,
               worst_share > target ? "above" : "below",
               worst_share,
               worst_first,
               worst_first + window - 1,
               target,
               100.0 * worst_deviation
               ));
      end

      // Shorter windows, and the share of capacity, are printed for
      // comparison and not checked
      if (report_window > 0) begin
        worst_deviation = worst_window(c, report_window, backlog_from, backlog_end, target,
                                       capacity, lower_only, whole_interval, gang_list[c],
                                       windows, worst_first, worst_share);
        $display(
            "FAIRNESS_SHORT channel=%0d weight=%0d window=%0d windows=%0d worst_first_frame=%0d worst_share=%0.4f target=%0.4f worst_deviation_pct=%0.2f basis=%s",
            c, channel_weight(c), report_window, windows, worst_first, worst_share, target,
            100.0 * worst_deviation, basis);
        if (windows == 0) begin
          report($sformatf("fairness data: channel %0d has no whole window of %0d frames while backlogged",
                           c, report_window));
        end
      end
      if (whole_interval && !capacity) begin
        worst_deviation = worst_window(c, window, backlog_from, backlog_end, target, 1'b1,
                                       1'b1, whole_interval, gang_list[c], windows, worst_first,
                                       worst_share);
        $display(
            "FAIRNESS_CAPACITY channel=%0d weight=%0d windows=%0d worst_share=%0.4f target=%0.4f shortfall_pct=%0.2f basis=capacity",
            c, channel_weight(c), windows, worst_share, target, 100.0 * worst_deviation);
      end
    end
  endtask

  // ===========================================================================
  // Engines in use while every channel is backlogged
  // ===========================================================================
  // Engine-cycles of gangs and of reserved idle engines over NUM_ENGINES times
  // the backlogged interval
  task automatic backlog_busy_checks();
    real least = real'(get("backlog_busy_least_pct")) / 100.0;
    longint from;
    longint to;
    longint running;
    longint reserved;
    real share;
    if (get("backlog_busy_least_pct") == 0) return;
    if (!backlog_interval(from, to)) return;
    running = u_sched_monitor.cycles_between(-1, from, to);
    reserved = u_sched_monitor.reserved_between(-1, from, to);
    share = real'(running + reserved) / real'(longint'(NUM_ENGINES) * (to - from));
    $display("BACKLOG_BUSY from=%0d to=%0d running=%0d reserved_idle=%0d busy_share=%0.4f least=%0.2f",
             from, to, running, reserved, share, least);
    if (share < least) begin
      report($sformatf("backlog: the engines were in use %0.1f %% of the backlogged interval, %0.0f %% needed",
                       100.0 * share, 100.0 * least));
    end
  endtask

  // ===========================================================================
  // Retire of DESC frames
  // ===========================================================================
  // From the cycle in which the scheduler shows the take of the frame, when
  // it leaves its head slot with its entry reserved (desc_take_valid), to the
  // last answer for its completion entry. The takes of a channel come in ring
  // order, so its k-th take is its k-th DESC frame. The intervals from the
  // return of its descriptor, which the scheduler checks, and the parts up to
  // the take and from the take to the entry's first hand-over to the record
  // writer are printed beside it, with the largest distance between the
  // shown take and the frame slot's allocation for the entry.
  task automatic desc_retire_checks();
    int bound = int'(get("desc_retire_bound"));
    longint worst = -1;
    longint total = 0;
    longint worst_check = -1;
    longint total_check = 0;
    longint worst_taken = -1;
    longint total_taken = 0;
    longint worst_handed = -1;
    longint total_handed = 0;
    longint worst_slot = 0;
    int worst_frame = -1;
    int measured = 0;
    int desc_frames = 0;
    int taken[int];
    int takes_seen = 0;
    int listed = int'(get("desc_frames"));
    if (bound == 0) return;

    // The control run of a flood test sends no DESC frame and is not measured
    if (case_prefix != "") begin
      $display("DESC_RETIRE run=reference: not measured, the check applies to the run with DESC frames");
      return;
    end
    for (int f = 0; f < frame_total; f++) if (frame_status(f) == STATUS_DESC) desc_frames++;
    for (int c = 0; c < channel_count; c++) takes_seen += u_sched_monitor.desc_takes[c].size();
    $display("DESC_FRAMES listed=%0d case=%0d taken=%0d", listed, desc_frames, takes_seen);
    if (listed == 0) report("DESC retire: the generator lists no DESC frame, so the check has nothing to measure");
    if (desc_frames != listed) begin
      report($sformatf("DESC retire: the case holds %0d DESC frames, the generator lists %0d",
                       desc_frames, listed));
    end
    if (takes_seen != listed) begin
      report($sformatf("DESC retire: the scheduler showed %0d DESC takes, the generator lists %0d",
                       takes_seen, listed));
    end
    for (int f = 0; f < frame_total; f++) begin
      int channel = frame_channel(f);
      int fetched_channel;
      int k;
      logic [31:0] tag = frame_word(f, 5);
      longint index = longint'(frame_word(f, 2));
      longint take;
      longint slot_take;
      longint check;
      longint handed;
      longint answer;
      bit failed;
      if (frame_status(f) != STATUS_DESC) continue;
      k = taken.exists(channel) ? taken[channel] : 0;
      taken[channel] = k + 1;
      take = k < u_sched_monitor.desc_takes[channel].size() ?
          u_sched_monitor.desc_takes[channel][k] : -1;
      slot_take = u_sched_monitor.take_of(channel, index);
      check = u_sched_monitor.fetch_of(tag, fetched_channel);
      handed = u_sched_monitor.handed_of(channel, index);
      answer = u_sched_monitor.answer_of(channel, index, failed);
      if (take < 0 || check < 0 || fetched_channel != channel || take < check ||
          handed < take || answer < handed || failed) begin
        report($sformatf("channel %0d frame %0d (tag %08h, DESC): retire not measurable (returned %0d, taken %0d, handed over %0d, answered %0d%s)",
                         channel, frame_word(f, 4), tag, check, take, handed, answer,
                         failed ? ", failed" : ""));
        continue;
      end
      measured++;
      total += answer - take;
      total_check += answer - check;
      total_taken += take - check;
      total_handed += handed - take;
      if (answer - check > worst_check) worst_check = answer - check;
      if (take - check > worst_taken) worst_taken = take - check;
      if (handed - take > worst_handed) worst_handed = handed - take;
      if (slot_take >= 0 && (take - slot_take > worst_slot || slot_take - take > worst_slot)) begin
        worst_slot = take > slot_take ? take - slot_take : slot_take - take;
      end
      if (answer - take > worst) begin
        worst = answer - take;
        worst_frame = int'(frame_word(f, 4));
      end
      if (answer - take > longint'(bound)) begin
        report($sformatf("channel %0d frame %0d (tag %08h, DESC): retired %0d cycles after its take, bound %0d",
                         channel, frame_word(f, 4), tag, answer - take, bound));
      end
    end
    foreach (taken[c]) begin
      if (u_sched_monitor.desc_takes[c].size() != taken[c]) begin
        report($sformatf("DESC retire: channel %0d has %0d DESC frames, the scheduler showed %0d takes",
                         c, taken[c], u_sched_monitor.desc_takes[c].size()));
      end
    end
    $display("DESC_RETIRE frames=%0d worst=%0d worst_frame=%0d mean=%0d from_check_worst=%0d from_check_mean=%0d to_take_worst=%0d to_take_mean=%0d to_handover_worst=%0d to_handover_mean=%0d take_to_slot_worst=%0d bound=%0d",
             measured, worst, worst_frame, measured == 0 ? 0 : total / measured, worst_check,
             measured == 0 ? 0 : total_check / measured, worst_taken,
             measured == 0 ? 0 : total_taken / measured, worst_handed,
             measured == 0 ? 0 : total_handed / measured, worst_slot, bound);
    if (measured != listed) begin
      report($sformatf("DESC retire: %0d DESC frames were measured, the generator lists %0d",
                       measured, listed));
    end
  endtask

  // ===========================================================================
  // Wait of the widest frames
  // ===========================================================================
  // A frame's head is the first cycle the scheduler shows it as its head. It
  // must start no later than the release of the last gang that was running
  // at that cycle, plus the admission slack. The ratio is the wait over that
  // bound, so a ratio above 1 fails.
  task automatic wait_checks();
    int slack = int'(get("wait_slack"));
    int widest = u_sched_monitor.followed_slices();
    real worst_ratio = 0.0;
    longint worst_wait = 0;
    int frames_seen = 0;
    if (get("wait_bound") == 0) return;
    foreach (u_sched_monitor.gangs[g]) begin
      int channel = u_sched_monitor.gangs[g].channel;
      longint start = u_sched_monitor.gangs[g].start;
      longint head = u_sched_monitor.gangs[g].head;
      longint longest = 0;
      longint waited;
      int frame = -1;
      real ratio;
      if (u_sched_monitor.gangs[g].size != widest) continue;
      foreach (channel_frames[channel][k]) begin
        int f = channel_frames[channel][k];
        if (u_sched_monitor.gang_of(channel, longint'(frame_word(f, 2))) == g) frame = f;
      end
      if (frame < 0) begin
        report($sformatf("wait: the gang started at %0d matches no frame of channel %0d", start,
                         channel));
        continue;
      end
      if (head < 0) begin
        report($sformatf("wait: tag %08h started at %0d without being seen at the head",
                         frame_word(frame, 5), start));
        continue;
      end
      foreach (u_sched_monitor.gangs[h]) begin
        longint release_cycle = u_sched_monitor.gangs[h].free;
        if (h == g || u_sched_monitor.gangs[h].start > head) continue;
        if (release_cycle >= 0 && release_cycle <= head) continue;
        if (release_cycle < 0) release_cycle = u_sched_monitor.cycle;
        if (release_cycle - head > longest) longest = release_cycle - head;
      end
      waited = start - head;
      ratio = real'(waited) / real'(longest + longint'(slack));
      frames_seen++;
      $display("WAIT channel=%0d tag=%08h head=%0d start=%0d wait=%0d longest_running=%0d ratio=%0.3f",
               channel, frame_word(frame, 5), head, start, waited, longest, ratio);
      if (waited > longest + longint'(slack)) begin
        report($sformatf(
               "wait: %0d-slice frame tag %08h waited %0d cycles, the longest frame running at its head had %0d left",
               widest,
               frame_word(
                   frame, 5
               ),
               waited,
               longest
               ));
      end
      if (ratio > worst_ratio) begin
        worst_ratio = ratio;
        worst_wait  = waited;
      end
    end
    $display("WAIT_WORST slices=%0d frames=%0d worst_ratio=%0.3f worst_wait=%0d slack=%0d", widest,
             frames_seen, worst_ratio, worst_wait, slack);
    if (frames_seen == 0) report($sformatf("wait: no %0d-slice frame ran", widest));
  endtask

  // ===========================================================================
  // Steady-state throughput
  // ===========================================================================
  // From the first cycle every engine is owned to the start of the last frame
  // of the run, so that every gap between frames on a gang lies inside
  task automatic throughput_checks();
    longint span = u_sched_monitor.steady_cycles;
    longint bin_total = 0;
    int starts_inside = 0;
    real rate;
    real least = real'(get("throughput_least_milli")) / 1000.0;
    if (get("throughput_report") == 0) return;
    for (int e = 0; e < NUM_ENGINES; e++) bin_total += longint'(engine_bins[e]);
    foreach (u_sched_monitor.gangs[g]) begin
      if (u_sched_monitor.gangs[g].start > u_sched_monitor.all_busy_cycle &&
          u_sched_monitor.gangs[g].start <= u_sched_monitor.last_start_cycle) starts_inside++;
    end
    rate = span > 0 ? real'(bin_total) / real'(span) : 0.0;
    $display("THROUGHPUT bins_per_cycle=%0.3f bins=%0d cycles=%0d from=%0d to=%0d starts_inside=%0d first_dry=%0d dry_channel=%0d least=%0.3f",
             rate, bin_total, span, u_sched_monitor.all_busy_cycle,
             u_sched_monitor.last_start_cycle, starts_inside, u_sched_monitor.dry_cycle,
             u_sched_monitor.dry_channel, least);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      $display("ENGINE_BUSY engine=%0d share=%0.4f", e,
               span > 0 ? real'(u_sched_monitor.engine_busy_steady[e]) / real'(span) : 0.0);
    end
    for (int p = 0; p < `JK_PARTITIONS; p++) begin
      longint work = 0;
      longint window_stall = 0;
      longint output_stall = 0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        work += longint'(engine_work[e][64*p+:64]);
        window_stall += longint'(engine_window_stall[e][64*p+:64]);
        output_stall += longint'(engine_output_stall[e][64*p+:64]);
      end
      $display("PARTITION_STALL partition=%0d stall_share=%0.4f window_share=%0.4f output_share=%0.4f work_cycles=%0d",
               p, work > 0 ? real'(window_stall + output_stall) / real'(work) : 0.0,
               work > 0 ? real'(window_stall) / real'(work) : 0.0,
               work > 0 ? real'(output_stall) / real'(work) : 0.0, work);
    end
    if (u_sched_monitor.starts_limit > 0 &&
        u_sched_monitor.total_starts != u_sched_monitor.starts_limit) begin
      report($sformatf("throughput: %0d gangs started where admission was to stop after %0d",
                       u_sched_monitor.total_starts, u_sched_monitor.starts_limit));
    end
    if (u_sched_monitor.last_start_cycle < 0) begin
      report("throughput: the last frame of the run never started, so the steady-state interval has no end");
    end else if (span <= 0) begin
      report("throughput: no steady-state interval (the last frame started before every engine was owned)");
    end else if (rate < least) begin
      report($sformatf("throughput: %0.3f bins per cycle, target at least %0.3f", rate, least));
    end
  endtask

  // ===========================================================================
  // Bins of each frame
  // ===========================================================================
  // Each gang start takes its channel's next frame that is not DESC, and each
  // engine of the gang its own next slice. The bins that the engines decoded
  // for a frame that runs OK must be the model's.
  task automatic frame_bin_checks();
    int next_run[NUM_ENGINES];
    int next_frame[int];
    int checked = 0;
    int differ = 0;
    if (get("frame_bins") == 0) return;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      next_run[e] = 0;
      if (engine_stray_bins[e] != 0) begin
        report($sformatf("frame bins: engine %0d decoded %0d bins before its first start", e,
                         engine_stray_bins[e]));
      end
    end
    foreach (u_sched_monitor.gangs[g]) begin
      int channel = u_sched_monitor.gangs[g].channel;
      int frame = -1;
      longint seen = 0;
      bit started = 1'b1;
      if (!next_frame.exists(channel)) next_frame[channel] = 0;
      while (next_frame[channel] < channel_frames[channel].size() &&
             frame_status(channel_frames[channel][next_frame[channel]]) == STATUS_DESC) begin
        next_frame[channel]++;
      end
      if (next_frame[channel] < channel_frames[channel].size()) begin
        frame = channel_frames[channel][next_frame[channel]];
        next_frame[channel]++;
      end
      for (int e = u_sched_monitor.gangs[g].base;
           e < u_sched_monitor.gangs[g].base + u_sched_monitor.gangs[g].size; e++) begin
        if (next_run[e] < engine_run_bins[e].size()) begin
          seen += engine_run_bins[e][next_run[e]];
          next_run[e]++;
        end else begin
          started = 1'b0;
        end
      end
      if (frame < 0) begin
        report($sformatf("frame bins: gang %0d of channel %0d has no frame of the case left", g,
                         channel));
      end else if (!started) begin
        report($sformatf("frame bins: an engine of gang %0d (frame %0d) never started its slice", g,
                         frame));
      end else if (frame_status(frame) == STATUS_OK) begin
        checked++;
        if (seen != longint'(frame_bins[frame])) begin
          if (differ == 0) begin
            report($sformatf("frame bins: frame %0d of channel %0d decoded %0d bins, the model %0d",
                             frame, channel, seen, frame_bins[frame]));
          end
          differ++;
        end
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (next_run[e] != engine_run_bins[e].size()) begin
        report($sformatf("frame bins: engine %0d started %0d slices, its gangs account for %0d", e,
                         engine_run_bins[e].size(), next_run[e]));
      end
    end
    $display("FRAME_BINS frames=%0d differ=%0d gangs=%0d", checked, differ,
             u_sched_monitor.gangs.size());
    if (differ > 1) report($sformatf("frame bins: %0d frames differ from the model in all", differ));
    if (checked == 0) report("frame bins: no frame ran OK, so none was compared");
  endtask

  // ===========================================================================
  // End of a run
  // ===========================================================================
  task automatic system_checks();
    if (admission_stopped) begin
      $display("admission stopped: %0d frames checked one by one, ring images and final registers not compared",
               frames_checked);
    end else begin
      final_checks();
    end
    retire_checks();
    cycle_counter_checks();
    fairness_checks();
    backlog_busy_checks();
    desc_retire_checks();
    wait_checks();
    throughput_checks();
    frame_bin_checks();
    disable_checks();
    stall_checks();
    rewind_checks();
    report_rates();
  endtask

  // ===========================================================================
  // Isolation: a reference run of clean traffic, then the faulty run
  // ===========================================================================
  bit in_reference = 1'b0;
  bit consumer_held = 1'b0;
  real reference_rate[int];
  real reference_load[int];
  longint reference_span[int];

  // Cycles from the first doorbell to the channel's last frame seen visible
  function automatic longint channel_span(int channel);
    if (!channel_last_visible.exists(channel)) return 0;
    return channel_last_visible[channel] - first_doorbell_cycle;
  endfunction

  // Bins a cycle of one channel over its span
  task automatic channel_rate(int channel, output real rate, output longint bin_count);
    longint span = channel_span(channel);
    read_counter(channel, CH_BINS_LO, bin_count);
    rate = span > 0 ? real'(bin_count) / real'(span) : 0.0;
  endtask

  // Doorbell cycle of every descriptor, per channel, in ring order
  longint doorbell_cycles[int][$];

  function automatic void forget_doorbells();
    doorbell_cycles.delete();
  endfunction

  function automatic void note_doorbells(int channel, int count);
    for (int i = 0; i < count; i++) doorbell_cycles[channel].push_back(cycle);
  endfunction

  // Wait of each frame from its doorbell to its gang start, for the channels
  // whose frames all run on gangs
  function automatic void isolation_waits(string run);
    longint offset = cycle - u_sched_monitor.cycle;
    for (int c = 0; c < channel_count; c++) begin
      int k = 0;
      int frames_seen = 0;
      longint total = 0;
      longint most = 0;
      bit gangs_only = 1'b1;
      foreach (channel_frames[c][f]) begin
        if (frame_status(channel_frames[c][f]) == STATUS_DESC) gangs_only = 1'b0;
      end
      if (!gangs_only) continue;
      foreach (u_sched_monitor.gangs[g]) begin
        longint wait_cycles;
        if (u_sched_monitor.gangs[g].channel != c || k >= doorbell_cycles[c].size()) continue;
        wait_cycles = u_sched_monitor.gangs[g].start + offset - doorbell_cycles[c][k];
        total += wait_cycles;
        if (wait_cycles > most) most = wait_cycles;
        frames_seen++;
        k++;
      end
      $display("ISOLATION_WAIT run=%s channel=%0d frames=%0d mean_wait=%0d max_wait=%0d", run, c,
               frames_seen, frames_seen == 0 ? 0 : total / frames_seen, most);
    end
  endfunction

  task automatic reference_run();
    case_prefix  = "reference_";
    in_reference = 1'b1;
    load_case();
    monitor_expectations();
    configure_memory();
    $display("reference case: %0d channels, %0d frames (%0d visible)", channel_count, frame_total,
             visible_total);
    reset_block(int'(get("reset_cycles")));
    identity_checks();
    channel_last_visible.delete();
    start_traffic();
    while (consumers_done < channel_count) @(posedge clk);
    epoch++;
    system_checks();
    for (int c = 0; c < channel_count; c++) begin
      real rate;
      longint bin_count;
      longint engine_cycles;
      longint span = channel_span(c);
      channel_rate(c, rate, bin_count);
      read_counter(c, CH_CYCLES_LO, engine_cycles);
      reference_rate[c] = rate;
      reference_span[c] = span;
      reference_load[c] = span > 0 ? real'(engine_cycles) / real'(span) : 0.0;
    end
    isolation_waits("reference");
    isolation_shares("reference");
    busy_share_check("reference");
    $display("reference run: %0d frames checked, %0d errors, cycle %0d", frames_checked, errors,
             cycle);
    case_prefix  = "";
    in_reference = 1'b0;
    channel_last_visible.delete();
  endtask

  // Share of the engines owned by gangs from the first doorbell to the end of
  // the first interval of a checked channel. The reference run must keep the
  // engines loaded, or the faulty run has no spare capacity to take.
  task automatic busy_share_check(string run);
    longint offset = cycle - u_sched_monitor.cycle;
    longint from = first_doorbell_cycle;
    longint to = -1;
    longint owned;
    real share;
    real least = real'(get("busy_least_pct")) / 100.0;
    if (get("busy_least_pct") == 0) return;
    for (int c = 0; c < channel_count; c++) begin
      if (longint'(c) == get("faulty_channel") || longint'(c) == get("stop_consumer_channel")) continue;
      if (!channel_last_visible.exists(c)) begin
        report($sformatf("busy share data: channel %0d has no visible frame in the %s run", c, run));
        return;
      end
      if (to < 0 || channel_last_visible[c] < to) to = channel_last_visible[c];
    end
    if (to <= from) begin
      report($sformatf("busy share data: empty interval in the %s run", run));
      return;
    end
    owned = u_sched_monitor.cycles_between(-1, from - offset, to - offset);
    share = real'(owned) / real'(longint'(NUM_ENGINES) * (to - from));
    $display("ISOLATION_BUSY run=%s from=%0d to=%0d engine_cycles=%0d busy_share=%0.4f least=%0.2f",
             run, from, to, owned, share, least);
    if (run == "reference" && share < least) begin
      report($sformatf("busy share: the engines were owned %0.1f %% of the reference run, %0.0f %% needed",
                       100.0 * share, 100.0 * least));
    end
  endtask

  // ===========================================================================
  // Share of the healthy channels while they are backlogged
  // ===========================================================================
  // A channel has work from the doorbell of a descriptor until its frame
  // leaves the head, by a gang start or a DESC take. Frames leave in ring
  // order, so the k-th descriptor rung leaves at the k-th of those events.
  // The testbench cannot see the room of the output ring, so a channel held
  // back by a full ring still counts as having work. Spans are in the
  // scheduler monitor's cycles, [from, to).
  function automatic bit isolation_exempt(int channel);
    return longint'(channel) == get("faulty_channel") ||
        longint'(channel) == get("stop_consumer_channel");
  endfunction

  function automatic void work_spans(int channel, output longint span_from[$],
                                     output longint span_to[$]);
    longint offset = cycle - u_sched_monitor.cycle;
    longint starts[$];
    longint leaves[$];
    int s = 0;
    int t = 0;
    span_from = {};
    span_to = {};
    if (!doorbell_cycles.exists(channel)) return;
    foreach (u_sched_monitor.gangs[g]) begin
      if (u_sched_monitor.gangs[g].channel == channel) starts.push_back(u_sched_monitor.gangs[g].start);
    end
    while (s < starts.size() || t < u_sched_monitor.desc_takes[channel].size()) begin
      if (t >= u_sched_monitor.desc_takes[channel].size() ||
          (s < starts.size() && starts[s] <= u_sched_monitor.desc_takes[channel][t])) begin
        leaves.push_back(starts[s]);
        s++;
      end else begin
        leaves.push_back(u_sched_monitor.desc_takes[channel][t]);
        t++;
      end
    end
    foreach (doorbell_cycles[channel][k]) begin
      longint rung = doorbell_cycles[channel][k] - offset;
      longint left = k < leaves.size() ? leaves[k] : u_sched_monitor.cycle;
      if (left <= rung) continue;
      if (span_to.size() > 0 && rung <= span_to[span_to.size()-1]) begin
        if (left > span_to[span_to.size()-1]) span_to[span_to.size()-1] = left;
      end else begin
        span_from.push_back(rung);
        span_to.push_back(left);
      end
    end
  endfunction

  // Backlogged interval: from the first to the last cycle in which every
  // healthy channel has work, with the channels that have work in any cycle
  // of it
  function automatic bit healthy_backlog(output longint from, output longint to,
                                         output int total_weight, output int with_work);
    longint common_from[$];
    longint common_to[$];
    bit first = 1'b1;
    from = -1;
    to = -1;
    total_weight = 0;
    with_work = 0;
    for (int c = 0; c < channel_count; c++) begin
      longint own_from[$];
      longint own_to[$];
      longint next_from[$];
      longint next_to[$];
      int i = 0;
      int j = 0;
      if (isolation_exempt(c) || channel_frames[c].size() == 0) continue;
      work_spans(c, own_from, own_to);
      if (first) begin
        common_from = own_from;
        common_to = own_to;
        first = 1'b0;
        continue;
      end
      while (i < common_from.size() && j < own_from.size()) begin
        longint lower = latest(common_from[i], own_from[j]);
        longint upper = common_to[i] < own_to[j] ? common_to[i] : own_to[j];
        if (upper > lower) begin
          next_from.push_back(lower);
          next_to.push_back(upper);
        end
        if (common_to[i] < own_to[j]) i++;
        else j++;
      end
      common_from = next_from;
      common_to = next_to;
    end
    if (common_from.size() == 0) return 1'b0;
    from = common_from[0];
    to = common_to[common_to.size()-1];
    for (int c = 0; c < channel_count; c++) begin
      longint own_from[$];
      longint own_to[$];
      work_spans(c, own_from, own_to);
      foreach (own_from[k]) begin
        if (own_from[k] < to && own_to[k] > from) begin
          total_weight += channel_weight(c);
          with_work[c] = 1'b1;
          break;
        end
      end
    end
    return 1'b1;
  endfunction

  // Each healthy channel's part of the engine-cycles spent over the
  // backlogged interval, against its weight over the total weight of the
  // channels with work in it. Checked in the faulty run only.
  task automatic isolation_shares(string run);
    real least = real'(get("isolation_share_least_pct")) / 100.0;
    bit checked = run == "faulty";
    longint from;
    longint to;
    longint spent;
    int total_weight;
    int with_work;
    if (get("isolation_share_least_pct") == 0) return;
    if (!healthy_backlog(from, to, total_weight, with_work)) begin
      if (checked) report($sformatf("isolation data: the healthy channels never had work at the same time in the %s run", run));
      else $display("ISOLATION_SHARE run=%s: the healthy channels never had work at the same time", run);
      return;
    end
    spent = u_sched_monitor.charged_between(-1, from, to);
    for (int c = 0; c < channel_count; c++) begin
      longint own;
      longint own_from[$];
      longint own_to[$];
      longint work = 0;
      int starts = 0;
      real share;
      real target;
      if (isolation_exempt(c) || channel_frames[c].size() == 0) continue;
      own = u_sched_monitor.charged_between(c, from, to);
      work_spans(c, own_from, own_to);
      foreach (own_from[k]) begin
        longint lower = latest(own_from[k], from);
        longint upper = own_to[k] < to ? own_to[k] : to;
        if (upper > lower) work += upper - lower;
      end
      foreach (u_sched_monitor.gangs[g]) begin
        if (u_sched_monitor.gangs[g].channel == c && u_sched_monitor.gangs[g].start >= from &&
            u_sched_monitor.gangs[g].start < to) starts++;
      end
      share = spent > 0 ? real'(own) / real'(spent) : 0.0;
      target = real'(channel_weight(c)) / real'(total_weight);
      $display("ISOLATION_SHARE run=%s channel=%0d from=%0d to=%0d work_pct=%0.1f starts=%0d with_work=%04h weight=%0d total_weight=%0d engine_cycles=%0d spent=%0d share=%0.4f target=%0.4f floor=%0.4f least_pct=%0.1f checked=%0d",
               run, c, from, to, 100.0 * real'(work) / real'(to - from), starts, with_work,
               channel_weight(c), total_weight, own, spent, share, target, least * target,
               100.0 * least, checked);
      if (!checked) continue;
      if (starts == 0) begin
        report($sformatf("isolation data: channel %0d started no gang in the backlogged interval (%0d to %0d)",
                         c, from, to));
      end else if (share < least * target) begin
        report($sformatf("isolation share: channel %0d had %0.4f of the engine-cycles spent from %0d to %0d, at least %0.4f needed",
                         c, share, from, to, least * target));
      end
    end
  endtask

  // Every channel but the faulty and the stopped one keeps its rate
  task automatic isolation_checks();
    real limit = real'(get("isolation_tolerance_pct")) / 100.0;
    bit rate_checked = get("isolation_rate_checked") != 0;
    if (get("reference_run") == 0) return;
    isolation_waits("faulty");
    busy_share_check("faulty");
    isolation_shares("faulty");
    for (int c = 0; c < channel_count; c++) begin
      real rate;
      real change;
      longint bin_count;
      bit exempt = isolation_exempt(c);
      string note = "";
      if (exempt) note = " exempt=1";
      else if (!rate_checked) note = " checked=0";
      channel_rate(c, rate, bin_count);
      change = reference_rate[c] > 0.0 ? (rate - reference_rate[c]) / reference_rate[c] : 1.0;
      $display("ISOLATION channel=%0d reference_bins_per_cycle=%0.4f bins_per_cycle=%0.4f change_pct=%0.2f limit_pct=%0.1f%s",
               c, reference_rate[c], rate, 100.0 * change, 100.0 * limit, note);
      if (exempt) continue;
      if (channel_frames[c].size() > 0 && (reference_span[c] <= 0 || channel_span(c) <= 0)) begin
        report($sformatf("isolation data: channel %0d has an empty interval (reference %0d, faulty %0d cycles)",
                         c, reference_span[c], channel_span(c)));
      end
      if (rate_checked && (change > limit || change < -limit)) begin
        report($sformatf("isolation: channel %0d %s by %0.2f %% than in the clean run", c,
                         change > 0.0 ? "faster" : "slower",
                         100.0 * (change > 0.0 ? change : -change)));
      end
      if (get("isolation_conditions") != 0) begin
        below_share(c);
        faulty_to_end(c);
      end
    end
    if (get("isolation_conditions") != 0 && !consumer_held) begin
      report($sformatf("isolation: the stop never held channel %0d back",
                       get("stop_consumer_channel")));
    end
  endtask

  // A checked channel needs fewer engines in the reference run than its
  // weight's share of all of them, or its rate follows the others' traffic.
  // share_limit_pct can hold it further below its share.
  task automatic below_share(int channel);
    int total_weight = 0;
    real share;
    real limit;
    for (int c = 0; c < channel_count; c++) total_weight += channel_weight(c);
    share = real'(NUM_ENGINES * channel_weight(channel)) / real'(total_weight);
    limit = share * real'(get("share_limit_pct")) / 100.0;
    $display("ISOLATION_LOAD channel=%0d reference_engines=%0.3f share_engines=%0.3f limit_engines=%0.3f",
             channel, reference_load[channel], share, limit);
    if (reference_span[channel] <= 0) begin
      report($sformatf("isolation data: channel %0d has no interval in the reference run, so its engine need is unknown",
                       channel));
    end else if (reference_load[channel] >= limit) begin
      report($sformatf("isolation: channel %0d needs %0.3f engines, its share is %0.3f and the limit %0.3f",
                       channel, reference_load[channel], share, limit));
    end
  endtask

  // The faulty channel still starts gangs in the last tenth of the interval
  // of every checked channel, or the run did not measure isolation
  task automatic faulty_to_end(int channel);
    int faulty = int'(get("faulty_channel"));
    longint offset = cycle - u_sched_monitor.cycle;
    longint last_start = u_sched_monitor.channel_last_start[faulty];
    longint span = channel_span(channel);
    longint from = first_doorbell_cycle + span - span / 10;
    $display("ISOLATION_FAULTY channel=%0d faulty_last_start=%0d from=%0d to=%0d", channel,
             last_start < 0 ? -1 : last_start + offset, from, first_doorbell_cycle + span);
    if (last_start < 0 || last_start + offset < from) begin
      report($sformatf("isolation: channel %0d started no gang late in the interval of channel %0d",
                       faulty, channel));
    end
  endtask

  // The stopped consumer holds its ring once, in the faulty run only
  bit consumer_paused = 1'b0;

  task automatic consumer_pause(int channel, int my_epoch);
    logic [31:0] producer;
    logic [31:0] admitted;
    if (in_reference || consumer_paused || longint'(channel) != get("stop_consumer_channel") ||
        get("stall_reserve_engines") != 0) return;
    if (first_doorbell_cycle == 0 || cycle - first_doorbell_cycle < get("stop_consumer_at")) return;
    consumer_paused = 1'b1;
    $display("consumer of channel %0d stops at cycle %0d for %0d cycles", channel, cycle,
             get("stop_consumer_cycles"));
    repeat (int'(get("stop_consumer_cycles"))) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end

    // Descriptors rung but not admitted show that the full ring held the channel
    register_read(page(channel, CH_DESC_PRODUCER), producer);
    register_read(page(channel, CH_DESC_CONSUMER), admitted);
    if (epoch != my_epoch) return;
    consumer_held = producer[15:0] != admitted[15:0];
    $display("ISOLATION_STOP channel=%0d end=%0d desc_producer=%0d desc_consumer=%0d", channel,
             cycle, producer[15:0], admitted[15:0]);
  endtask

  // ===========================================================================
  // Disable while a wide frame waits
  // ===========================================================================
  // Twice: right after the channel's descriptor read is issued, and once its
  // descriptor has returned. Each time the consumer index must hold, the
  // other channels must keep the engines busy, and after the enable the same
  // descriptor must be fetched again. The waiting descriptor is the one after
  // the frames the monitor saw taken, gang starts and DESC frames alike.
  int disable_phases_done = 0;
  logic [31:0] disabled_tags[$];

  function automatic int frames_taken(int channel);
    return u_sched_monitor.channel_starts[channel] + u_sched_monitor.desc_takes[channel].size();
  endfunction

  task automatic disable_scenario(int my_epoch);
    int channel = int'(get("disable_channel"));
    int reads_before = u_sched_monitor.channel_reads[channel];
    for (int phase = 0; phase < 2; phase++) begin
      int fetches_before = u_sched_monitor.fetches.size();
      int starts_before;
      int taken_before;
      int taken_after;
      int busy_most = 0;
      int busy_cycles = 0;
      logic [31:0] consumer_before;
      logic [31:0] consumer_after;
      logic [31:0] consumer_held;
      logic [31:0] status;
      bit returned = 1'b0;

      // Wait for the channel's next read, and in the second phase its return
      while (u_sched_monitor.channel_reads[channel] == reads_before) begin
        @(posedge clk);
        if (epoch != my_epoch) return;
      end
      if (phase == 1) begin
        while (!returned) begin
          for (int k = fetches_before; k < u_sched_monitor.fetches.size(); k++) begin
            if (u_sched_monitor.fetches[k].channel == channel) returned = 1'b1;
          end
          if (!returned) @(posedge clk);
          if (epoch != my_epoch) return;
        end
        repeat (50) @(posedge clk);
      end
      taken_before = frames_taken(channel);
      register_read(page(channel, CH_DESC_CONSUMER), consumer_before);
      register_write(page(channel, CH_CONTROL), 32'd0);
      if (epoch != my_epoch) return;
      register_read(page(channel, CH_DESC_CONSUMER), consumer_after);
      starts_before = 0;
      for (int c = 0; c < channel_count; c++) begin
        if (c != channel) starts_before += u_sched_monitor.channel_starts[c];
      end
      $display("DISABLE phase=%0d channel=%0d cycle=%0d consumer_before=%0d consumer_after=%0d",
               phase, channel, cycle, consumer_before, consumer_after);
      if (consumer_after != consumer_before) begin
        $display("DISABLE phase=%0d: the admission reached its commit cycle first", phase);
      end

      // The others go on; the engines must not stay reserved. The busy count
      // is taken in every cycle of the second half in which more frames of
      // the other channels wait to start than there are engines.
      for (int t = 0; t < int'(get("disable_cycles")); t++) begin
        int waiting = 0;
        @(posedge clk);
        if (epoch != my_epoch) return;
        for (int c = 0; c < channel_count; c++) begin
          if (c == channel) continue;
          waiting += u_sched_monitor.channel_frames_expected[c] - u_sched_monitor.channel_starts[c];
        end
        if (t >= int'(get("disable_cycles")) / 2 && waiting > NUM_ENGINES) begin
          busy_cycles++;
          if ($countones(u_dut.sched.engine_busy) > busy_most) begin
            busy_most = $countones(u_dut.sched.engine_busy);
          end
        end
      end
      register_read(page(channel, CH_STATUS), status);
      register_read(page(channel, CH_DESC_CONSUMER), consumer_held);
      if (epoch != my_epoch) return;
      taken_after = frames_taken(channel);
      begin
        int starts_after = 0;
        int left = 0;
        for (int c = 0; c < channel_count; c++) begin
          if (c == channel) continue;
          starts_after += u_sched_monitor.channel_starts[c];
          left += u_sched_monitor.channel_frames_expected[c] - u_sched_monitor.channel_starts[c];
        end
        $display("DISABLE phase=%0d channel=%0d other_starts=%0d engines_busy_most=%0d busy_cycles=%0d status=%08h consumer=%0d taken=%0d",
                 phase, channel, starts_after - starts_before, busy_most, busy_cycles, status,
                 consumer_held, taken_after);
        if (busy_cycles == 0) begin
          report($sformatf("disable phase %0d: the other channels never had more than %0d frames waiting in the second half of the disabled interval",
                           phase, NUM_ENGINES));
        end else if (busy_most < NUM_ENGINES / 2) begin
          report($sformatf("disable phase %0d: at most %0d engines busy while channel %0d was disabled",
                           phase, busy_most, channel));
        end
        if (starts_after == starts_before && left > 0) begin
          report($sformatf("disable phase %0d: no other frame started while channel %0d was disabled",
                           phase, channel));
        end
      end
      if (consumer_held != consumer_after) begin
        report($sformatf("disable phase %0d: DESC_CONSUMER moved from %0d to %0d while disabled",
                         phase, consumer_after, consumer_held));
      end
      if (consumer_held[15:0] != 16'((desc_start[channel] + taken_after) & 'hFFFF)) begin
        report($sformatf("disable phase %0d: DESC_CONSUMER reads %0d with %0d frames of channel %0d taken from %0d",
                         phase, consumer_held[15:0], taken_after, channel, desc_start[channel]));
      end
      if (status[0] !== 1'b0) report($sformatf("disable phase %0d: STATUS %08h still enabled", phase, status));
      // A frame taken across the disable write leaves no descriptor waiting
      if (taken_after != taken_before) begin
        $display("DISABLE phase=%0d: %0d frames taken across the disable, no refetch to check", phase,
                 taken_after - taken_before);
      end else begin
        logic [31:0] tag = descriptor_tag(channel, desc_start[channel] + taken_after);
        if ($isunknown(tag)) begin
          report($sformatf("disable phase %0d: no descriptor after the %0d frames taken", phase,
                           taken_after));
        end else begin
          disabled_tags.push_back(tag);
        end
      end
      reads_before = u_sched_monitor.channel_reads[channel];
      register_write(page(channel, CH_CONTROL), 32'd1);
      if (epoch != my_epoch) return;
      disable_phases_done++;
    end
  endtask

  function automatic logic [31:0] descriptor_tag(int channel, int index);
    int i = (index - desc_start[channel]) & 32'hFFFF;
    return descriptors[channel].exists(4 * i + 2) ? descriptors[channel][4*i+2][63:32] : 32'hx;
  endfunction

  // Each disabled descriptor returns again after the enable
  task automatic disable_checks();
    if (get("disable_channel") < 0) return;
    if (disable_phases_done != 2) begin
      report($sformatf("disable: %0d of 2 phases ran", disable_phases_done));
    end
    if (disabled_tags.size() == 0) report("disable: no descriptor's refetch was checked");
    foreach (disabled_tags[k]) begin
      int seen = 0;
      foreach (u_sched_monitor.fetches[j]) begin
        if (!u_sched_monitor.fetches[j].poison && u_sched_monitor.fetches[j].tag == disabled_tags[k]) seen++;
      end
      $display("DISABLE_FETCH tag=%08h returns=%0d", disabled_tags[k], seen);
      if (seen < 2) report($sformatf("disable: descriptor tag %08h was not fetched again", disabled_tags[k]));
    end
  endtask

  // ===========================================================================
  // Admission stopped after a number of gang starts
  // ===========================================================================
  // RUN is cleared once stop_admission gangs have started and every engine has
  // been owned. The steady state then ends with the last of those starts, and
  // the run ends when the admitted frames are visible.

  task automatic stop_admission(int my_epoch);
    int starts = int'(get("stop_admission"));
    while (u_sched_monitor.all_busy_cycle < 0 || u_sched_monitor.total_starts < starts) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    register_write(REG_CONTROL, 32'd0);
    if (epoch != my_epoch) return;
    admission_stopped = 1'b1;
    $display("admission stopped at cycle %0d after %0d gang starts, every engine owned from cycle %0d",
             cycle, u_sched_monitor.total_starts, u_sched_monitor.all_busy_cycle);
  endtask

  // Every admitted frame has been checked and every gang released
  function automatic bit admitted_frames_done();
    if (!admission_stopped) return 1'b0;
    foreach (u_sched_monitor.gangs[g]) begin
      if (u_sched_monitor.gangs[g].free < 0) return 1'b0;
    end
    return frames_consumed >= u_sched_monitor.gangs.size();
  endfunction

  // ===========================================================================
  // Scenarios of one run
  // ===========================================================================
  task automatic start_scenarios(int my_epoch);
    if (get("stall_reserve_engines") != 0 && !in_reference) begin
      fork
        stall_watch(my_epoch);
        holder_room_watch(int'(get("stop_consumer_channel")), my_epoch);
      join_none
    end
    if (get("rewind_channel") >= 0) begin
      fork
        rewind_scenario(my_epoch);
      join_none
    end
  endtask

  // ===========================================================================
  // Consumer stalled under a reservation
  // ===========================================================================
  // The consumer of stop_consumer_channel stops advancing OUT_CONSUMER in the
  // first cycle, stop_consumer_at cycles or more after the first doorbell, in
  // which the channel holds a reservation of stall_reserve_engines engines,
  // and resumes stop_consumer_cycles later. Every other channel must keep its
  // rate of the reference run.
  bit     stall_active = 1'b0;
  bit     stall_seen = 1'b0;
  bit     stall_held = 1'b0;
  longint stall_start = -1;
  longint stall_end = -1;
  int     room_violations = 0;
  longint room_worst = 0;

  task automatic consumer_hold(int channel, int my_epoch);
    while (stall_active && longint'(channel) == get("stop_consumer_channel")) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
  endtask

  task automatic stall_watch(int my_epoch);
    int channel = int'(get("stop_consumer_channel"));
    int engines = int'(get("stall_reserve_engines"));
    longint limit;
    logic [31:0] producer;
    logic [31:0] admitted;
    stall_seen = 1'b0;
    stall_held = 1'b0;
    stall_start = -1;
    stall_end = -1;
    while (first_doorbell_cycle == 0 || cycle - first_doorbell_cycle < get("stop_consumer_at")) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    limit = cycle + get("stall_search_cycles");
    forever begin
      @(posedge clk);
      if (epoch != my_epoch) return;
      if (u_dut.sched.reserve_valid === 1'b1 && int'(u_dut.sched.reserve_channel) == channel &&
          $countones(u_dut.sched.reserve_engines) == engines) begin
        break;
      end
      if (cycle >= limit) begin
        report($sformatf("stall: channel %0d held no reservation of %0d engines within %0d cycles",
                         channel, engines, get("stall_search_cycles")));
        return;
      end
    end
    stall_active = 1'b1;
    stall_seen = 1'b1;
    stall_start = cycle;
    $display("STALL channel=%0d start=%0d reserve_channel=%0d reserve_engines=%b out_consumer=%08h",
             channel, cycle, u_dut.sched.reserve_channel, u_dut.sched.reserve_engines,
             consumer_written[channel]);
    repeat (int'(get("stop_consumer_cycles"))) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end

    // Descriptors rung but not admitted show that the full ring held the channel
    register_read(page(channel, CH_DESC_PRODUCER), producer);
    register_read(page(channel, CH_DESC_CONSUMER), admitted);
    if (epoch != my_epoch) return;
    stall_held = producer[15:0] != admitted[15:0];
    stall_active = 1'b0;
    stall_end = cycle;
    begin
      longint offset = cycle - u_sched_monitor.cycle;
      $display("STALL_END channel=%0d end=%0d desc_producer=%0d desc_consumer=%0d reserved_idle_in_stop=%0d",
               channel, cycle, producer[15:0], admitted[15:0],
               u_sched_monitor.reserved_between(channel, stall_start - offset, cycle - offset));
    end
  endtask

  // A holder whose output ring has no room for its head frame must drop the
  // reservation. The head is the channel's next frame to start, and the room
  // is taken from the latest OUT_CONSUMER the consumer has written, so it is
  // never less than the block sees. room_grace cycles are allowed for the
  // drop.
  task automatic holder_room_watch(int channel, int my_epoch);
    longint ring = longint'(1) << out_log2[channel];
    longint run = 0;
    room_violations = 0;
    room_worst = 0;
    forever begin
      bit blocked = 1'b0;
      @(posedge clk);
      if (epoch != my_epoch) return;
      if (u_dut.sched.reserve_valid === 1'b1 && int'(u_dut.sched.reserve_channel) == channel) begin
        int k = u_sched_monitor.channel_starts[channel];
        if (k < channel_frames[channel].size()) begin
          int f = channel_frames[channel][k];
          longint need = (longint'(frame_word(f, 2)) + longint'(frame_word(f, 3)) -
                          consumer_written[channel]) & INDEX_MASK;
          blocked = need > ring;
        end
      end
      run = blocked ? run + 1 : 0;
      if (run > room_worst) room_worst = run;
      if (run == get("room_grace") + 1) begin
        room_violations++;
        report($sformatf("stall: channel %0d holds the reservation at cycle %0d while its ring has no room for its head",
                         channel, cycle - run + 1));
      end
    end
  endtask

  task automatic stall_checks();
    int channel = int'(get("stop_consumer_channel"));
    if (get("stall_reserve_engines") == 0 || in_reference) return;
    $display("STALL_ROOM channel=%0d violations=%0d longest_blocked_hold=%0d grace=%0d", channel,
             room_violations, room_worst, get("room_grace"));
    if (!stall_seen) begin
      report($sformatf("stall: channel %0d never held a reservation of its width", channel));
      return;
    end
    if (!stall_held) begin
      report($sformatf("stall: the stopped consumer never held channel %0d back", channel));
    end
    if (stall_end < 0 || u_sched_monitor.channel_last_start[channel] + (cycle - u_sched_monitor.cycle) <= stall_end) begin
      report($sformatf("stall: channel %0d started no frame after its consumer resumed", channel));
    end
    for (int c = 0; c < channel_count; c++) begin
      if (c != channel) below_share(c);
    end
  endtask

  // ===========================================================================
  // Rewind after a failed completion write
  // ===========================================================================
  // The completion entry of the channel's one invisible frame fails for good.
  // In the cycle of its last failed answer the channel stops, and a
  // descriptor fetch must be in flight. The host disables the channel, waits
  // for IDLE, clears the failing line and WRITE_FAILED, rewinds DESC_CONSUMER
  // to the frame after the failed one and enables the channel. The frames
  // from there must run once each, in ring order, and the scoreboard holds
  // them to the model.
  int     rewind_failed_frame = -1;
  int     rewind_index = -1;
  longint rewind_stop = -1;
  longint rewind_enable = -1;
  int     rewind_in_flight = -1;
  int     rewind_starts_at_stop = -1;
  int     rewind_starts_at_enable = -1;
  int     rewind_fetches_at_enable = -1;

  task automatic rewind_scenario(int my_epoch);
    int channel = int'(get("rewind_channel"));
    int attempts = int'(get("rewind_attempts"));
    int seen = 0;
    int scanned = 0;
    int late = 0;
    int reads;
    int returns;
    longint entry;
    longint waited_from;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] consumer_at_idle;
    logic [31:0] producer_at_idle;
    rewind_stop = -1;
    rewind_enable = -1;
    foreach (channel_frames[channel][k]) begin
      if (rewind_failed_frame < 0 && !frame_visible(channel_frames[channel][k])) begin
        rewind_failed_frame = channel_frames[channel][k];
      end
    end
    if (rewind_failed_frame < 0) begin
      report($sformatf("rewind: channel %0d has no frame whose completion write fails", channel));
      return;
    end
    entry = longint'(frame_word(rewind_failed_frame, 2));
    rewind_index = (int'(frame_word(rewind_failed_frame, 4)) + 1) & 'hFFFF;

    // The stop, at the last failed answer for the entry
    while (seen < attempts) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
      while (scanned < u_sched_monitor.answers.size()) begin
        if (u_sched_monitor.answers[scanned].channel == channel &&
            u_sched_monitor.answers[scanned].failed &&
            (u_sched_monitor.answers[scanned].offset & INDEX_MASK) == (entry & INDEX_MASK)) begin
          seen++;
        end
        scanned++;
      end
    end
    rewind_stop = cycle;
    reads = u_sched_monitor.channel_reads[channel];
    returns = u_sched_monitor.channel_returns[channel];
    rewind_starts_at_stop = u_sched_monitor.channel_starts[channel];
    rewind_in_flight = reads - returns;
    $display("REWIND_STOP channel=%0d cycle=%0d entry=%08h fetches_issued=%0d fetches_returned=%0d in_flight=%0d fetched_not_started=%0d started=%0d last_start=%0d",
             channel, cycle, entry, reads, returns, rewind_in_flight,
             returns - rewind_starts_at_stop, rewind_starts_at_stop,
             u_sched_monitor.channel_last_start[channel] + (cycle - u_sched_monitor.cycle));
    register_write(page(channel, CH_CONTROL), 32'd0);
    if (epoch != my_epoch) return;

    // IDLE only once no fetch of the channel is outstanding
    waited_from = cycle;
    forever begin
      int outstanding_before = u_sched_monitor.channel_reads[channel] - u_sched_monitor.channel_returns[channel];
      int outstanding_after;
      register_read(page(channel, CH_STATUS), status);
      if (epoch != my_epoch) return;
      outstanding_after = u_sched_monitor.channel_reads[channel] - u_sched_monitor.channel_returns[channel];
      if (status[2] === 1'b1 && status[3] === 1'b0) begin
        $display("REWIND_IDLE channel=%0d cycle=%0d status=%08h outstanding_before_read=%0d outstanding_after_read=%0d",
                 channel, cycle, status, outstanding_before, outstanding_after);
        if (outstanding_after > 0) begin
          report($sformatf("rewind: channel %0d reported IDLE with %0d of its fetches outstanding",
                           channel, outstanding_after));
        end
        break;
      end
      if (cycle - waited_from > get("rewind_idle_limit")) begin
        report($sformatf("rewind: channel %0d did not report IDLE within %0d cycles of its stop (STATUS %08h)",
                         channel, get("rewind_idle_limit"), status));
        return;
      end
      repeat (50) @(posedge clk);
      if (epoch != my_epoch) return;
    end

    // Every admitted frame counts in DESC_CONSUMER, and OUT_PRODUCER stays at
    // the failed entry
    register_read(page(channel, CH_DESC_CONSUMER), consumer_at_idle);
    register_read(page(channel, CH_OUT_PRODUCER), producer_at_idle);
    if (epoch != my_epoch) return;
    if (consumer_at_idle[15:0] != 16'((desc_start[channel] + u_sched_monitor.channel_starts[channel]) & 'hFFFF)) begin
      report($sformatf("rewind: DESC_CONSUMER of channel %0d reads %0d at IDLE, %0d frames were admitted from %0d",
                       channel, consumer_at_idle[15:0], u_sched_monitor.channel_starts[channel],
                       desc_start[channel]));
    end
    if (longint'(producer_at_idle) != (entry & INDEX_MASK)) begin
      report($sformatf("rewind: OUT_PRODUCER of channel %0d reads %08h at IDLE, the failed entry is at %08h",
                       channel, producer_at_idle, entry));
    end
    foreach (u_sched_monitor.fetches[k]) begin
      if (u_sched_monitor.fetches[k].channel == channel && u_sched_monitor.fetches[k].cycle > rewind_stop) begin
        late++;
        $display("REWIND_LATE channel=%0d tag=%08h returned=%0d after_stop=%0d", channel,
                 u_sched_monitor.fetches[k].tag, u_sched_monitor.fetches[k].cycle,
                 u_sched_monitor.fetches[k].cycle - rewind_stop);
      end
    end

    // Rewind and enable
    u_memory.failing_lines.delete();
    register_write(page(channel, CH_STATUS), 32'h400);
    register_write(page(channel, CH_DESC_CONSUMER), 32'(rewind_index));
    register_read(page(channel, CH_DESC_CONSUMER), value);
    if (epoch != my_epoch) return;
    if (value[15:0] != 16'(rewind_index)) begin
      report($sformatf("rewind: DESC_CONSUMER of channel %0d reads %0d after the write of %0d",
                       channel, value[15:0], rewind_index));
    end
    rewind_starts_at_enable = u_sched_monitor.channel_starts[channel];
    rewind_fetches_at_enable = u_sched_monitor.fetches.size();
    register_write(page(channel, CH_CONTROL), 32'd1);
    rewind_enable = cycle;
    register_read(page(channel, CH_STATUS), status);
    if (epoch != my_epoch) return;
    if (status[0] !== 1'b1) report($sformatf("rewind: channel %0d not enabled again (STATUS %08h)", channel, status));
    $display("REWIND channel=%0d stop=%0d idle_wait=%0d enable=%0d desc_consumer_at_idle=%0d discarded=%0d rewound_to=%0d out_producer=%08h late_fetches=%0d",
             channel, rewind_stop, rewind_enable - rewind_stop, rewind_enable, consumer_at_idle[15:0],
             rewind_starts_at_enable - (int'(frame_word(rewind_failed_frame, 4)) + 1 - desc_start[channel]),
             rewind_index, producer_at_idle, late);
  endtask

  task automatic rewind_checks();
    int channel = int'(get("rewind_channel"));
    int after = 0;
    int first_fetch = -1;
    if (channel < 0) return;
    if (rewind_enable < 0) begin
      report($sformatf("rewind: the scenario of channel %0d did not reach the enable", channel));
      return;
    end
    if (rewind_in_flight < int'(get("rewind_in_flight_least"))) begin
      report($sformatf("rewind: %0d fetches of channel %0d were in flight at its stop, at least %0d needed",
                       rewind_in_flight, channel, get("rewind_in_flight_least")));
    end
    if (rewind_starts_at_enable != rewind_starts_at_stop) begin
      report($sformatf("rewind: channel %0d started %0d frames while stopped and disabled", channel,
                       rewind_starts_at_enable - rewind_starts_at_stop));
    end
    foreach (channel_frames[channel][k]) begin
      if (int'(frame_word(channel_frames[channel][k], 4)) >= rewind_index) after++;
    end
    $display("REWIND_RUN channel=%0d frames_after_rewind=%0d started_after_enable=%0d", channel,
             after, u_sched_monitor.channel_starts[channel] - rewind_starts_at_enable);
    if (u_sched_monitor.channel_starts[channel] - rewind_starts_at_enable != after) begin
      report($sformatf("rewind: channel %0d started %0d frames after the enable, the ring holds %0d from the rewound index",
                       channel, u_sched_monitor.channel_starts[channel] - rewind_starts_at_enable, after));
    end
    for (int k = rewind_fetches_at_enable; k < u_sched_monitor.fetches.size(); k++) begin
      if (u_sched_monitor.fetches[k].channel == channel) begin
        first_fetch = k;
        break;
      end
    end
    if (first_fetch < 0) begin
      report($sformatf("rewind: channel %0d fetched nothing after the enable", channel));
    end else if (u_sched_monitor.fetches[first_fetch].tag !== descriptor_tag(channel, rewind_index)) begin
      report($sformatf("rewind: the first fetch of channel %0d after the enable returned tag %08h, the rewound descriptor has %08h",
                       channel, u_sched_monitor.fetches[first_fetch].tag,
                       descriptor_tag(channel, rewind_index)));
    end
  endtask

// =============================================================================
// jk_sched_desc_cases.svh
// DESC frames behind a head that waits for a block
// =============================================================================

// Included in the body of tb_jk_sched after its declarations. Channel 0
// fills every engine with long frames. Channel 1 then posts a good head, a
// frame that fails its descriptor check and a full-width good frame, so that
// the DESC frame sits in the next descriptor slot while the head waits under
// its reservation. The head has the build's widest gang, and in the 8-engine
// build a second case gives it four slices.

// -----------------------------------------------------------------------------
// Bounds, in cycles
// -----------------------------------------------------------------------------
// From the head's commit to the DESC take shown on desc_take_valid: the
// moved-up head is offered four cycles after the take, its output-ring check
// ends within NC + 4 cycles, and the pick, head read and commit take six
// more, with one cycle to the registered take output
localparam int BEHIND_PROMOTE = 4;
localparam int BEHIND_RING_CHECK = NC + 4;
localparam int BEHIND_ADMIT = 6;
localparam int BEHIND_TAKE_LIMIT = BEHIND_PROMOTE + BEHIND_RING_CHECK + BEHIND_ADMIT + 1;
// Admission slack of the wait bound, as in the top-level wait check
localparam int BEHIND_WAIT_SLACK = 64;
// Cycles from a DESC take to its retirement
localparam int BEHIND_RETIRE_LIMIT = 2000;
// A DESC charge reaches the deficit two edges after desc_take_valid
localparam int BEHIND_CHARGE_AT = 2;
// The checker's own count from a freed block to the reserved head's commit
localparam int BEHIND_CHECKER_LIMIT = 16;
// A descriptor read returns within 40 cycles and is checked in nine stages
localparam int BEHIND_SLOT_FULL = 40 + 9 + 3;
// Frames. The good head runs longer than the retire bound, so the DESC frame
// behind it must retire first and still become visible after it.
localparam int BEHIND_FILL = 3000;
localparam int BEHIND_HEAD = 2500;
localparam int BEHIND_WEIGHT = 16;

// -----------------------------------------------------------------------------
// Monitor
// -----------------------------------------------------------------------------
bit behind_watch = 0;
int behind_width;
longint behind_head_cycle;
longint behind_admit_cycle;
longint behind_take_cycle;
longint behind_read_cycle;
longint behind_free_cycle;
int behind_takes;
int behind_checker_most;
int behind_reference_most;
int behind_checker_at_commit;
longint behind_grants;
longint behind_granted;
longint behind_history_start;
longint behind_deficit[$];
bit behind_grant[$];
longint behind_visible[int];
longint behind_release[int];
longint behind_running[int];
longint behind_bad_address;
bit [NE-1:0] behind_busy_last;
bit behind_blocked;

always @(posedge clk) begin
  if (rst_n && behind_watch) begin
    // An owner bit that falls releases its frame's engine
    for (int e = 0; e < NE; e++) begin
      if (behind_busy_last[e] && !engine_busy[e] && engine_frame[e] != null)
        behind_release[engine_frame[e].tag] = cycle;
    end

    // First commit after the post: no other channel admits a frame here
    if (behind_admit_cycle < 0 && (engine_busy & ~behind_busy_last) != 0) behind_admit_cycle = cycle;

    // Head of the watched frame, and the gangs running at that cycle
    if (behind_head_cycle < 0 && head_valid && head_channel == 1 &&
        head_slices_log2 == 2'(behind_width)) begin
      behind_head_cycle = cycle;
      for (int e = 0; e < NE; e++) begin
        if (engine_busy[e] && engine_frame[e] != null && !engine_frame[e].retired)
          behind_running[engine_frame[e].tag] = cycle;
      end
    end

    if (behind_read_cycle < 0 && reads_of.exists(behind_bad_address)) behind_read_cycle = cycle;

    if (dut.desc_take_valid && dut.desc_take_channel == 1) begin
      behind_takes++;
      if (behind_take_cycle < 0) behind_take_cycle = cycle;
    end

    if (visible_valid && visible_channel == 1) behind_visible[visible_tag] = cycle;

    // The checker's own count and the shared reference count while channel
    // 1 holds the reservation
    if (reserve_valid && reserve_channel == 1) begin
      if (dut.assertions.waiting_reg != 8'd0) behind_blocked = 1;
      else if (behind_blocked && behind_free_cycle < 0) behind_free_cycle = cycle;
      if (behind_admit_cycle < 0) behind_checker_at_commit = int'(dut.assertions.wait_count_reg);
      if (int'(dut.assertions.wait_count_reg) > behind_checker_most)
        behind_checker_most = int'(dut.assertions.wait_count_reg);
      if (int'(dut.assertions.reference_free_wait_reg) > behind_reference_most)
        behind_reference_most = int'(dut.assertions.reference_free_wait_reg);
    end

    behind_deficit.push_back(deficit_of(1));
    behind_grant.push_back(dut.share.replenish_reg && dut.share.backlogged_reg[1]);
    if (dut.share.replenish_reg && dut.share.backlogged_reg[1]) begin
      behind_grants++;
      behind_granted += 512 * longint'(weight[1*8+:8]);
    end
  end
  behind_busy_last = engine_busy;
end

// -----------------------------------------------------------------------------
// Case
// -----------------------------------------------------------------------------
// A good head of 2^width slices waits for every engine while a DESC frame of
// its channel waits in the next slot
task automatic desc_behind_head(int width);
  Frame fill[$];
  Frame head;
  Frame bad;
  Frame later;
  Frame f;
  longint deficit_before;
  longint charged_before;
  longint wait_bound;
  longint last_release;
  longint expected_charge;
  longint expected_change;
  int count;
  int take_index;
  bit formed;
  string label;

  count = 1 << width;
  label = $sformatf("DESC behind the %0d-slice head", count);
  weight[1*8+:8] <= 8'(BEHIND_WEIGHT);
  wait_cycles(2);

  fill.delete();
  for (int k = 0; k < NE; k++) begin
    f = plain_frame(0, 0, BEHIND_FILL);
    post(f);
    fill.push_back(f);
  end
  while (!fill[NE-1].started) @(posedge clk);
  wait_cycles(20);

  behind_width = width;
  behind_head_cycle = -1;
  behind_admit_cycle = -1;
  behind_take_cycle = -1;
  behind_read_cycle = -1;
  behind_free_cycle = -1;
  behind_blocked = 0;
  behind_takes = 0;
  behind_checker_most = 0;
  behind_reference_most = 0;
  behind_checker_at_commit = -1;
  behind_grants = 0;
  behind_granted = 0;
  behind_deficit.delete();
  behind_grant.delete();
  behind_visible.delete();
  behind_release.delete();
  behind_running.delete();
  deficit_before = deficit_of(1);
  charged_before = charged[1];
  behind_history_start = cycle + 1;
  behind_bad_address = ring_address(1, posted[1] + 1);
  behind_watch = 1;

  // Rows 0 fails the rows check, so the second frame is a DESC frame of
  // the head's width. A full-width frame behind it keeps the channel
  // backlogged while the DESC charge lands, so no cut of an idle channel's
  // deficit to one quantum hides the charge.
  head  = plain_frame(1, width, BEHIND_HEAD);
  bad   = new_frame(1, width, 0, 256);
  later = plain_frame(1, GANG_LOG2, 100);
  post(head);
  post(bad);
  post(later);

  for (int k = 0; k < 20000 && !head.started; k++) @(posedge clk);
  formed = head.started && bad.desc && behind_blocked && behind_head_cycle >= 0 &&
      behind_read_cycle >= 0 &&
      behind_read_cycle + BEHIND_SLOT_FULL < behind_admit_cycle &&
      head.start_cycle > fill[NE-1].start_cycle + BEHIND_FILL / 2;
  if (!formed) begin
    $error("%s: case did not form: started %0d, desc %0d, reserved %0d, head at %0d, DESC read at %0d, commit at %0d",
           label, head.started, bad.desc, behind_blocked, behind_head_cycle, behind_read_cycle,
           behind_admit_cycle);
    errors++;
  end

  // Weight 1 once the charge has landed, so that the grants the last frame
  // may need leave at most one quantum when the channel runs dry
  for (int k = 0; k < 2000 && behind_take_cycle < 0; k++) @(posedge clk);
  wait_cycles(BEHIND_CHARGE_AT + 2);
  weight[1*8+:8] <= 8'd1;

  for (int k = 0; k < 20000 && !later.visible; k++) @(posedge clk);
  wait_quiet(label);
  behind_watch = 0;

  // Frames of a channel leave their slots in order: the DESC frame is taken
  // after the head's commit and soon after it
  $display("%s: head commit at %0d, DESC take shown at %0d, %0d cycles later, limit %0d", label,
           behind_admit_cycle, behind_take_cycle, behind_take_cycle - behind_admit_cycle,
           BEHIND_TAKE_LIMIT);
  if (behind_takes != 1 || behind_take_cycle < 0) begin
    $error("%s: %0d DESC takes of channel 1 seen, expected 1", label, behind_takes);
    errors++;
  end else if (behind_take_cycle - 1 <= behind_admit_cycle) begin
    $error("%s: the DESC frame was taken at %0d, before the head's commit at %0d", label,
           behind_take_cycle - 1, behind_admit_cycle);
    errors++;
  end else if (behind_take_cycle - behind_admit_cycle > BEHIND_TAKE_LIMIT) begin
    $error("%s: the DESC frame was taken %0d cycles after the head, limit %0d", label,
           behind_take_cycle - behind_admit_cycle, BEHIND_TAKE_LIMIT);
    errors++;
  end
  if (bad.started) begin
    $error("%s: the DESC frame started engines", label);
    errors++;
  end
  if (!later.started || later.start_cycle <= behind_take_cycle) begin
    $error("%s: the frame behind the DESC frame started at %0d, before its take at %0d", label,
           later.start_cycle, behind_take_cycle);
    errors++;
  end

  // Charge at the take: exactly one quantum, or down to -(WEIGHT x 512),
  // from the deficit of the take's cycle. Over the four edges around its
  // arrival the head's gang charges its engines in every cycle, and no
  // grant arrives.
  take_index = int'(behind_take_cycle - behind_history_start);
  if (behind_take_cycle >= 0 && take_index >= 8 && take_index + 8 < behind_deficit.size() &&
      behind_take_cycle - behind_admit_cycle >= 8) begin
    longint floor_value;
    longint room;
    longint step;
    bit grant_near;
    floor_value = -512 * longint'(BEHIND_WEIGHT);
    room = behind_deficit[take_index-1] - floor_value;
    expected_charge = (room >= 512) ? 512 : (room <= 0) ? 0 : room;
    step = behind_deficit[take_index+BEHIND_CHARGE_AT+1] - behind_deficit[take_index+BEHIND_CHARGE_AT-3];
    grant_near = 0;
    for (int i = take_index - 6; i <= take_index + BEHIND_CHARGE_AT + 1; i++)
      if (behind_grant[i]) grant_near = 1;
    $display("%s: deficit %0d at the take, floor %0d, charge %0d expected, %0d over four edges with the gang's %0d",
             label, behind_deficit[take_index-1], floor_value, expected_charge, step, 4 * count);
    if (expected_charge != 512) begin
      $error("%s: deficit %0d at the take is within a quantum of the floor", label,
             behind_deficit[take_index-1]);
      errors++;
    end
    if (grant_near || step != -4 * count - expected_charge) begin
      $error("%s: deficit moved by %0d over the DESC charge's arrival, expected %0d (grant %0d)",
             label, step, -4 * count - expected_charge, grant_near);
      errors++;
    end
  end else begin
    $error("%s: no DESC take inside the deficit history (take at %0d, commit at %0d)", label,
           behind_take_cycle, behind_admit_cycle);
    errors++;
    expected_charge = 512;
  end

  // Over the whole case the deficit moves by the grants, the engine-cycles
  // charged by the rule and the one DESC charge, so the frame is charged
  // once, at its take
  expected_change = behind_granted - (charged[1] - charged_before) - expected_charge;
  $display("%s: deficit moved by %0d, expected %0d from %0d grants and %0d engine-cycles", label,
           deficit_of(1) - deficit_before, expected_change, behind_grants,
           charged[1] - charged_before);
  if (deficit_of(1) - deficit_before != expected_change) begin
    $error("%s: deficit moved by %0d, expected %0d", label, deficit_of(1) - deficit_before,
           expected_change);
    errors++;
  end

  // Completion in order, retirement within its bound from the take
  if (!behind_visible.exists(head.tag) || !behind_visible.exists(bad.tag)) begin
    $error("%s: frames %0d and %0d did not both become visible", label, head.tag, bad.tag);
    errors++;
  end else begin
    $display("%s: head visible at %0d, DESC visible at %0d, DESC retired %0d cycles after its take, limit %0d",
             label, behind_visible[head.tag], behind_visible[bad.tag],
             bad.retire_cycle - behind_take_cycle, BEHIND_RETIRE_LIMIT);
    if (behind_visible[bad.tag] <= behind_visible[head.tag]) begin
      $error("%s: the DESC frame became visible at %0d, not after the head at %0d", label,
             behind_visible[bad.tag], behind_visible[head.tag]);
      errors++;
    end
  end
  if (!bad.retired || behind_take_cycle < 0 ||
      bad.retire_cycle - behind_take_cycle > BEHIND_RETIRE_LIMIT) begin
    $error("%s: the DESC frame retired %0d cycles after its take, limit %0d", label,
           bad.retire_cycle - behind_take_cycle, BEHIND_RETIRE_LIMIT);
    errors++;
  end

  // Wait from the head to the start against the release of the last gang
  // running at the head, plus the admission slack
  last_release = -1;
  foreach (behind_running[tag]) begin
    if (!behind_release.exists(tag)) begin
      $error("%s: gang of frame %0d running at the head was never released", label, tag);
      errors++;
    end else if (behind_release[tag] > last_release) begin
      last_release = behind_release[tag];
    end
  end
  if (behind_head_cycle >= 0 && last_release >= 0 && head.started) begin
    wait_bound = last_release - behind_head_cycle + BEHIND_WAIT_SLACK;
    $display("WAIT channel=1 tag=%0d slices=%0d head=%0d start=%0d wait=%0d longest_running=%0d ratio=%0.3f",
             head.tag, count, behind_head_cycle, head.start_cycle,
             head.start_cycle - behind_head_cycle, last_release - behind_head_cycle,
             real'(head.start_cycle - behind_head_cycle) / real'(wait_bound));
    if (head.start_cycle - behind_head_cycle > wait_bound) begin
      $error("%s: the head waited %0d cycles, bound %0d", label,
             head.start_cycle - behind_head_cycle, wait_bound);
      errors++;
    end
  end else begin
    $error("%s: no wait measured (head at %0d, last release %0d)", label, behind_head_cycle,
           last_release);
    errors++;
  end

  // The checker counts from the block's release to the head's commit, and
  // no DESC take of the holder's channel restarts that count
  $display("%s: block free at %0d, commit at %0d, checker count %0d at the commit, most %0d, reference most %0d, limit %0d",
           label, behind_free_cycle, behind_admit_cycle, behind_checker_at_commit,
           behind_checker_most, behind_reference_most, BEHIND_CHECKER_LIMIT);
  if (behind_free_cycle < 0 || behind_checker_at_commit < 0 ||
      behind_checker_at_commit != behind_admit_cycle - behind_free_cycle) begin
    $error("%s: checker counted %0d, %0d cycles from the freed block to the commit", label,
           behind_checker_at_commit, behind_admit_cycle - behind_free_cycle);
    errors++;
  end

  weight[1*8+:8] <= 8'd1;
  wait_cycles(2);
endtask

task automatic desc_cases();
  release_settle();
  desc_behind_head(GANG_LOG2);
  if (GANG_LOG2 == 3) desc_behind_head(2);
  else $display("DESC behind the 4-slice head: not run with %0d engines, whose widest gang is the head above", NE);
  release_settle();
endtask

// =============================================================================
// jk_sched_release_cases.svh
// Reservation release, held credit and DESC charge cases
// =============================================================================

// Included in the body of tb_jk_sched after its declarations. The cases use
// channels 0 to 3 as set up there: channel 0 fills the engines, channel 1
// holds the reservation and channel 2 waits beside it. Channel 3 sends the
// DESC frames.

// -----------------------------------------------------------------------------
// Bounds, in cycles
// -----------------------------------------------------------------------------
// Counts of clock edges that the testbench waits, from the edge after which
// it applies an event (or first sees channel_stopped) to the first edge at
// which it sees reserve_valid low. The design drops the reservation at the
// first edge at which it sees the event, and the testbench reads the value
// one edge later.
localparam int RELEASE_DESIGN = 1;
localparam int RELEASE_SAMPLE = 1;
localparam int RELEASE_LIMIT = RELEASE_DESIGN + RELEASE_SAMPLE;
// A rewound consumer index reaches out_consumer one edge later, and the
// output-ring check of a channel comes round once in NC cycles and gives its
// verdict four stages later
localparam int RING_CHECK = 1 + NC + 4;
localparam int RING_RELEASE_LIMIT = RING_CHECK + RELEASE_LIMIT;
// From a channel's free engine (or release) to its ready head's start: one
// grant and its way to the positive flag, the pick, the head read, the
// commit, one region cycle a slice, the start and the sampling edge
localparam int GRANT_SPACING = 3;
localparam int GRANT_TO_POSITIVE = 3;
localparam int ADMIT_CYCLES = 6;
localparam int START_LIMIT_ONE = GRANT_SPACING + GRANT_TO_POSITIVE + ADMIT_CYCLES + 2;
// A DESC take shows on desc_take_valid and reaches the deficit two edges
// later: the charge is registered once as the addend and once in the deficit
localparam int DESC_CHARGE_DELAY = 2;
// Frames of the filler channel
localparam int FILL_LONG = 6000;
localparam int FILL_SHORT = 1200;

// -----------------------------------------------------------------------------
// Monitors
// -----------------------------------------------------------------------------
longint release_grants[NC];
bit release_grant_count = 0;
bit release_floor_watch = 0;
int release_floor_channel = 3;
longint release_floor_least;
longint release_take_cycles[$];
longint release_history_deficit[$];
bit release_history_take[$];
bit release_history = 0;

always @(posedge clk) begin
  if (rst_n && release_grant_count) begin
    for (int c = 0; c < NC; c++) begin
      if (dut.share.replenish_reg && dut.share.backlogged_reg[c]) release_grants[c]++;
    end
  end
  if (rst_n && release_floor_watch) begin
    longint floor_value;
    floor_value = -512 * longint'(weight[release_floor_channel*8+:8]);
    if (deficit_of(release_floor_channel) < release_floor_least)
      release_floor_least = deficit_of(release_floor_channel);
    if (dut.desc_take_valid && dut.desc_take_channel == release_floor_channel)
      release_take_cycles.push_back(cycle);
    if (deficit_of(release_floor_channel) < floor_value) begin
      $error("channel %0d: deficit %0d below the DESC floor %0d", release_floor_channel,
             deficit_of(release_floor_channel), floor_value);
      errors++;
    end
  end
  if (rst_n && release_history) begin
    release_history_deficit.push_back(deficit_of(3));
    release_history_take.push_back(dut.desc_take_valid && dut.desc_take_channel == 3);
  end
end

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Fills every engine with a one-slice frame of channel 0. The frame on
// engine 0 runs for first_cycles, the others for FILL_LONG.
task automatic release_fill(int first_cycles, ref Frame fill[$]);
  Frame f;
  fill.delete();
  for (int k = 0; k < NE; k++) begin
    f = plain_frame(0, 0, (k == 0) ? first_cycles : FILL_LONG);
    post(f);
    fill.push_back(f);
  end
  while (!fill[NE-1].started) @(posedge clk);
  if (fill[0].start_base != 0) begin
    $error("filler frame %0d started on engine %0d, expected 0", fill[0].tag, fill[0].start_base);
    errors++;
  end
endtask

// Posts a full-width head of channel 1 and waits for its reservation
task automatic release_reserve(int slices_log2, ref Frame holder, output bit formed);
  holder = plain_frame(1, slices_log2, 200);
  post(holder);
  formed = 0;
  for (int k = 0; k < 2000 && !formed; k++) begin
    @(posedge clk);
    formed = reserve_valid && reserve_channel == 1;
  end
  if (!formed) begin
    $error("channel 1's head made no reservation");
    errors++;
  end
endtask

// Edges until the reservation of channel 1 is gone
task automatic release_wait(string reason, int limit, output longint seen);
  int edges;
  edges = 0;
  while (reserve_valid && reserve_channel == 1 && edges < 10000) begin
    @(posedge clk);
    edges++;
  end
  seen = cycle;
  $display("release on %s: %0d edges, limit %0d", reason, edges, limit);
  if (edges > limit) begin
    $error("reservation kept %0d edges after %s, limit %0d", edges, reason, limit);
    errors++;
  end
endtask

// The waiting frame of another channel starts on the freed engines of the
// reservation, no later than START_LIMIT_ONE after both the release and a
// free engine, and ahead of the former holder
task automatic release_other_starts(string reason, Frame other, Frame holder, longint released,
                                    longint engine_free);
  longint due;
  for (int k = 0; k < 20000 && !other.started; k++) @(posedge clk);
  due = ((released > engine_free) ? released : engine_free) + START_LIMIT_ONE;
  if (!other.started) begin
    $display("deficits %0d %0d %0d %0d, ready %b, reserve %0d %0d %b, owned %b", deficit_of(0),
             deficit_of(1), deficit_of(2), deficit_of(3), dut.head_ready, reserve_valid,
             reserve_channel, reserve_engines, engine_busy);
    $error("%s: channel %0d's frame never started on the released engines", reason,
           other.channel);
    errors++;
  end else begin
    $display("%s: channel %0d started %0d cycles after the release, at engine %0d", reason,
             other.channel, other.start_cycle - released, other.start_base);
    if (other.start_cycle > due) begin
      $error("%s: channel %0d started at %0d, due by %0d", reason, other.channel,
             other.start_cycle, due);
      errors++;
    end
    if (holder.started && holder.start_cycle <= other.start_cycle) begin
      $error("%s: the former holder started ahead of the waiting frame", reason);
      errors++;
    end
  end
endtask

// A weight-1 channel leaves a frame of its own with a negative deficit,
// because nothing else asks for credit while it runs
task automatic release_spend(int c, int cycles);
  Frame f;
  f = plain_frame(c, 0, cycles);
  post(f);
  while (!f.visible) @(posedge clk);
endtask

// The waiting channel needs credit of its own to start beside a former
// holder that still holds credit, as one that refetches its head does. Short
// frames are run until a grant has left it at least least engine-cycles.
task automatic release_credit(int c, longint least);
  for (int k = 0; k < 20 && deficit_of(c) < least; k++) release_spend(c, 60);
  if (deficit_of(c) < least) begin
    $error("channel %0d kept a deficit of %0d, below %0d", c, deficit_of(c), least);
    errors++;
  end
endtask

// Earlier cases can leave a deficit millions of engine-cycles below zero.
// One short frame a channel at the largest weight brings every deficit back
// to at most one quantum, a frame's charge below that at the least.
task automatic release_settle();
  Frame settle[NC];
  for (int c = 0; c < NC; c++) weight[c*8+:8] <= 8'd255;
  wait_cycles(2);
  for (int c = 0; c < NC; c++) begin
    settle[c] = plain_frame(c, 0, 60);
    post(settle[c]);
  end
  wait_quiet("deficits settled");
  for (int c = 0; c < NC; c++) weight[c*8+:8] <= 8'd1;
  wait_cycles(2);
endtask

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
task automatic release_cases();
  Frame fill[$];
  Frame holder;
  Frame other;
  Frame elder;
  Frame f;
  bit formed;
  longint released;
  longint event_cycle;
  longint free_cycle;
  static bit [NC-1:0] saved_enable;

  release_settle();

  // The waiting channel gets one grant's worth of credit at once
  weight[2*8+:8] <= 8'd255;
  wait_cycles(2);

  // ---------------------------------------------------------------------------
  // Holder disabled
  // ---------------------------------------------------------------------------
  release_credit(2, 200);
  release_fill(FILL_SHORT, fill);
  release_reserve(GANG_LOG2, holder, formed);
  other = plain_frame(2, 0, 100);
  post(other);
  if (NE > 1) while (engine_busy[0]) @(posedge clk);
  else wait_cycles(300);
  if (other.started) begin
    $error("disable: channel 2 started on a reserved engine");
    errors++;
  end
  @(posedge clk);
  channel_enable[1] <= 1'b0;
  release_wait("disable", RELEASE_LIMIT, released);
  while (engine_busy[0]) @(posedge clk);
  free_cycle = cycle;
  release_other_starts("disable", other, holder, released, free_cycle);
  wait_cycles(20);
  channel_enable[1] <= 1'b1;
  wait_quiet("release on disable");

  // ---------------------------------------------------------------------------
  // Head gone while the channel stays enabled
  // ---------------------------------------------------------------------------
  // The head slot is only emptied by a disable or a start, so its ready
  // flag is forced low inside jk_sched instead. The holder then holds credit
  // as a channel fetching its head, and grants wait for it.
  release_credit(2, 200);
  release_fill(FILL_SHORT, fill);
  release_reserve(GANG_LOG2, holder, formed);
  other = plain_frame(2, 0, 100);
  post(other);
  if (NE > 1) while (engine_busy[0]) @(posedge clk);
  else wait_cycles(300);
  @(posedge clk);
  force dut.head_ready[1] = 1'b0;
  release_wait("head gone", RELEASE_LIMIT, released);
  while (engine_busy[0]) @(posedge clk);
  free_cycle = cycle;
  release_other_starts("head gone", other, holder, released, free_cycle);
  release dut.head_ready[1];
  wait_quiet("release on a head gone");

  // ---------------------------------------------------------------------------
  // Output ring without room for the head
  // ---------------------------------------------------------------------------
  // A host that only moves its consumer index forward never takes room
  // from a head that fitted, so the index is rewound to the point where the
  // head's reservation is 64 bytes over the ring
  release_credit(2, 200);
  release_fill(FILL_SHORT, fill);
  release_reserve(GANG_LOG2, holder, formed);
  other = plain_frame(2, 0, 100);
  post(other);
  if (NE > 1) while (engine_busy[0]) @(posedge clk);
  else wait_cycles(300);
  @(posedge clk);
  consumer_stalled[1] = 1;
  consumer_value[1] = 32'(holder.start + holder.size + 64 - (longint'(1) << ring_size_log2[1*5+:5]) - 128);
  release_wait("ring full", RING_RELEASE_LIMIT, released);
  while (engine_busy[0]) @(posedge clk);
  free_cycle = cycle;
  release_other_starts("ring full", other, holder, released, free_cycle);
  consumer_value[1] = out_producer[1*32+:32];
  consumer_stalled[1] = 0;
  wait_quiet("release on a full ring");

  // ---------------------------------------------------------------------------
  // RUN cleared
  // ---------------------------------------------------------------------------
  // The holder pays for the idle engine 0 until its deficit is below minus
  // one grant, so that when RUN returns the waiting channel is picked first
  release_fill(FILL_SHORT, fill);
  release_reserve(GANG_LOG2, holder, formed);
  if (NE > 1) begin
    while (engine_busy[0]) @(posedge clk);
    for (int k = 0; k < 4000 && deficit_of(1) >= -600; k++) @(posedge clk);
    if (deficit_of(1) >= -600) begin
      $error("run: the holder's deficit stayed at %0d", deficit_of(1));
      errors++;
    end
  end else begin
    wait_cycles(300);
  end
  other = plain_frame(2, 0, 100);
  post(other);
  wait_cycles(100);
  @(posedge clk);
  run <= 1'b0;
  release_wait("RUN cleared", RELEASE_LIMIT, released);
  wait_cycles(20);
  @(posedge clk);
  run <= 1'b1;
  event_cycle = cycle;
  if (NE > 1) begin
    release_other_starts("RUN cleared", other, holder, event_cycle, event_cycle);
  end
  wait_quiet("release on RUN cleared");

  // ---------------------------------------------------------------------------
  // Holder stopped on a failed completion write
  // ---------------------------------------------------------------------------
  // Channel 1 has a frame running whose completion fails three times. ENABLE
  // is held at 1 across the stop, so that only STOPPED drops the
  // reservation, and cleared afterwards as the registers would.
  if (NE > 1) begin
    release_credit(2, 200);
    elder = plain_frame(1, 0, 1500);
    elder.completion_failures = 3;
    elder.expect_visible = 0;
    elder.expect_stop = 1;
    post(elder);
    while (!elder.started) @(posedge clk);
    fill.delete();
    for (int k = 1; k < NE; k++) begin
      f = plain_frame(0, 0, FILL_LONG);
      post(f);
      fill.push_back(f);
    end
    while (!fill[NE-2].started) @(posedge clk);
    release_reserve(GANG_LOG2, holder, formed);
    other = plain_frame(2, 0, 100);
    post(other);
    saved_enable = channel_enable;
    force channel_enable = saved_enable;
    while (!channel_stopped[1]) @(posedge clk);
    release_wait("stop", RELEASE_LIMIT, released);
    wait_cycles(2);
    release channel_enable;
    channel_enable[1] <= 1'b0;
    while (engine_busy[0]) @(posedge clk);
    free_cycle = cycle;
    release_other_starts("stop", other, holder, released, free_cycle);
    wait (!channel_busy[1]);
    order[1].delete();
    allocation[1] = elder.start;
    if (!holder.started) begin
      holder.start = allocation[1];
      allocation[1] = (allocation[1] + holder.size) & 64'hFFFF_FFFF;
      order[1].push_back(holder);
    end
    wait_cycles(20);
    channel_enable[1] <= 1'b1;
    wait_quiet("release on a stop");
  end else begin
    $display("stop: not run with one engine, whose holder can't have a frame in flight");
  end

  // ---------------------------------------------------------------------------
  // Holder waiting on its own frame in flight keeps the reservation
  // ---------------------------------------------------------------------------
  if (NE > 1) begin
    bit lost;
    longint lost_cycle;
    elder = plain_frame(1, 0, 3000);
    post(elder);
    while (!elder.started) @(posedge clk);
    fill.delete();
    for (int k = 1; k < NE; k++) begin
      f = plain_frame(0, 0, 800);
      post(f);
      fill.push_back(f);
    end
    while (!fill[NE-2].started) @(posedge clk);
    release_reserve(GANG_LOG2, holder, formed);
    other = plain_frame(2, 0, 100);
    post(other);
    // The reservation falls at the head's commit, which its start follows
    // after one region cycle a slice
    lost_cycle = -1;
    while (!holder.started) begin
      @(posedge clk);
      if (lost_cycle < 0 && !(reserve_valid && reserve_channel == 1)) lost_cycle = cycle;
    end
    lost = lost_cycle < 0 || holder.start_cycle - lost_cycle > ADMIT_CYCLES + (1 << GANG_LOG2);
    if (lost) begin
      $error("own frames: the holder lost its reservation while its own frame ran");
      errors++;
    end
    if (!elder.retired || holder.start_cycle > elder.retire_cycle + 60) begin
      $error("own frames: the holder started at %0d, its frame retired at %0d", holder.start_cycle,
             elder.retire_cycle);
      errors++;
    end
    if (other.started && other.start_cycle < holder.start_cycle) begin
      $error("own frames: channel 2 started on a reserved engine");
      errors++;
    end
    $display("own frames: reservation kept, head started %0d cycles after its frame retired",
             holder.start_cycle - elder.retire_cycle);
    wait_quiet("reservation kept over own frames");
  end else begin
    $display("own frames: not run with one engine, whose holder can't have a frame in flight");
  end

  // ---------------------------------------------------------------------------
  // A holder whose ring is full holds no credit
  // ---------------------------------------------------------------------------
  // A two-slice holder reserves engines 0 and 1 while engine 3 frees. The
  // waiting channel has spent its credit and asks for more, which no grant
  // gives while the holder holds credit. Once the holder's ring is full, it
  // drops the reservation and its credit, and grants follow.
  if (NE >= 4) begin
    longint grants_before;
    longint deficit_waiting;
    int grants_needed;
    bit held_ok;
    weight[2*8+:8] <= 8'd1;
    wait_cycles(2);
    release_spend(2, 2500);
    fill.delete();
    for (int k = 0; k < NE; k++) begin
      f = plain_frame(0, 0, (k == 3) ? FILL_SHORT : FILL_LONG);
      post(f);
      fill.push_back(f);
    end
    while (!fill[NE-1].started) @(posedge clk);
    release_reserve(1, holder, formed);
    if (formed && reserve_engines != NE'(3)) begin
      $error("ring credit: the two-slice head reserved %b, expected engines 0 and 1",
             reserve_engines);
      errors++;
    end
    while (!fill[3].retired) @(posedge clk);
    other = plain_frame(2, 0, 100);
    post(other);
    for (int c = 0; c < NC; c++) release_grants[c] = 0;
    release_grant_count = 1;
    wait_cycles(300);
    held_ok = deficit_of(1) > 0 && deficit_of(2) <= 0 && reserve_valid && reserve_channel == 1;
    if (!held_ok) begin
      $error("ring credit: case did not form, deficits %0d and %0d", deficit_of(1), deficit_of(2));
      errors++;
    end
    if (release_grants[2] != 0 || other.started) begin
      $error("ring credit: %0d grants while the holder held credit", release_grants[2]);
      errors++;
    end
    deficit_waiting = deficit_of(2);
    grants_needed = (deficit_waiting > 0) ? 0 : int'((-deficit_waiting) / 512) + 1;
    @(posedge clk);
    consumer_stalled[1] = 1;
    consumer_value[1] = 32'(holder.start + holder.size + 64 - (longint'(1) << ring_size_log2[1*5+:5]) - 128);
    release_wait("ring full, credit", RING_RELEASE_LIMIT, released);
    grants_before = release_grants[2];
    for (int k = 0; k < 2000 && !other.started; k++) @(posedge clk);
    release_grant_count = 0;
    $display("ring credit: %0d grants to the waiting channel after the release, %0d needed",
             release_grants[2] - grants_before, grants_needed);
    if (!other.started || release_grants[2] - grants_before != grants_needed) begin
      $error("ring credit: %0d grants after the release, expected %0d",
             release_grants[2] - grants_before, grants_needed);
      errors++;
    end else if (other.start_cycle > released + START_LIMIT_ONE + GRANT_SPACING * grants_needed) begin
      $error("ring credit: channel 2 started %0d cycles after the release",
             other.start_cycle - released);
      errors++;
    end
    consumer_value[1] = out_producer[1*32+:32];
    consumer_stalled[1] = 0;
    wait_quiet("no credit held with a full ring");
  end else begin
    $display("ring credit: not run with fewer than four engines");
  end
  weight[2*8+:8] <= 8'd1;

  // ---------------------------------------------------------------------------
  // DESC charge at the take
  // ---------------------------------------------------------------------------
  // A short good frame first leaves channel 3 with a deficit above -512
  begin
    longint deficit_start;
    int take_index;
    int retire_index;
    longint start_history;
    weight[3*8+:8] <= 8'd2;
    wait_cycles(2);
    release_spend(3, 60);
    wait_cycles(50);
    deficit_start = deficit_of(3);
    if (deficit_start < -512 + 1 || deficit_start > 512) begin
      $error("DESC take: channel 3 starts at a deficit of %0d", deficit_start);
      errors++;
    end
    release_history_deficit.delete();
    release_history_take.delete();
    start_history = cycle;
    release_history = 1;
    f = new_frame(3, 0, 0, 256);
    post(f);
    while (!f.retired) @(posedge clk);
    wait_cycles(10);
    release_history = 0;
    take_index = -1;
    foreach (release_history_take[i]) if (release_history_take[i] && take_index < 0) take_index = i;
    retire_index = int'(f.retire_cycle - start_history);
    if (take_index < 0 || take_index + DESC_CHARGE_DELAY >= release_history_deficit.size()) begin
      $error("DESC take: no take of channel 3 seen");
      errors++;
    end else begin
      for (int i = 0; i < release_history_deficit.size(); i++) begin
        longint expected;
        expected = (i < take_index + DESC_CHARGE_DELAY) ? deficit_start : deficit_start - 512;
        if (release_history_deficit[i] != expected) begin
          $error("DESC take: deficit %0d at %0d cycles from the take, expected %0d",
                 release_history_deficit[i], i - take_index, expected);
          errors++;
          break;
        end
      end
      $display("DESC take: charged 512 %0d cycles after desc_take_valid, retired %0d cycles after it",
               DESC_CHARGE_DELAY, retire_index - take_index);
      if (retire_index <= take_index + DESC_CHARGE_DELAY) begin
        $error("DESC take: the frame retired %0d cycles after its take, too soon to tell apart",
               retire_index - take_index);
        errors++;
      end
    end
    wait_quiet("DESC charge at the take");
  end

  // ---------------------------------------------------------------------------
  // A long run of DESC frames, then good frames
  // ---------------------------------------------------------------------------
  // No other channel asks for credit, so no grant comes during the run and
  // the deficit falls by one quantum a frame until it meets -(WEIGHT x 512).
  // Once the stream is fixed, the first good head needs the grants that
  // take that floor above zero.
  begin
    int run_frames;
    longint model;
    longint floor_value;
    int entries;
    int grants_needed;
    longint ready_cycle;
    longint bound;
    Frame good[$];
    Frame bad[$];
    longint worst;
    run_frames = 40;
    release_spend(3, 60);
    wait_cycles(50);
    model = deficit_of(3);
    floor_value = -512 * longint'(weight[3*8+:8]);
    release_floor_channel = 3;
    release_floor_least = model;
    release_take_cycles.delete();
    bad.delete();
    release_floor_watch = 1;
    for (int c = 0; c < NC; c++) release_grants[c] = 0;
    release_grant_count = 1;
    entries = 1 << desc_size_log2[3*4+:4];
    for (int k = 0; k < run_frames; k++) begin
      while (((posted[3] - desc_consumer[3*16+:16]) & 16'hFFFF) >= entries) @(posedge clk);
      f = new_frame(3, 0, 0, 256);
      post(f);
      bad.push_back(f);
      @(posedge clk);
      if (model - 512 >= floor_value) model = model - 512;
      else if (model > floor_value) model = floor_value;
    end
    while (!f.retired) @(posedge clk);
    wait_cycles(10);
    $display("DESC run: %0d frames, deficit %0d, least %0d, floor %0d, model %0d", run_frames,
             deficit_of(3), release_floor_least, floor_value, model);
    if (deficit_of(3) != model || release_grants[3] != 0) begin
      $error("DESC run: deficit %0d after %0d grants, expected %0d after none", deficit_of(3),
             release_grants[3], model);
      errors++;
    end
    // Retire bound of each DESC frame, from its take
    worst = 0;
    if (release_take_cycles.size() != run_frames) begin
      $error("DESC run: %0d takes seen for %0d frames", release_take_cycles.size(), run_frames);
      errors++;
    end else begin
      foreach (bad[k]) begin
        if (bad[k].retire_cycle - release_take_cycles[k] > worst)
          worst = bad[k].retire_cycle - release_take_cycles[k];
      end
    end
    $display("DESC run: worst retire %0d cycles after the take, bound 2000", worst);
    if (worst > 2000) begin
      $error("DESC run: a DESC frame retired %0d cycles after its take", worst);
      errors++;
    end
    grants_needed = (model > 0) ? 0 : int'((-model) / (512 * longint'(weight[3*8+:8]))) + 1;
    good.delete();
    for (int k = 0; k < 4; k++) begin
      good.push_back(plain_frame(3, 0, 100));
      post(good[k]);
    end
    while (!dut.fetch.head_ready[3]) @(posedge clk);
    ready_cycle = cycle;
    while (!good[0].started) @(posedge clk);
    bound = RING_CHECK + GRANT_SPACING * grants_needed + GRANT_TO_POSITIVE + ADMIT_CYCLES + 2;
    $display("DESC run fixed: first start %0d cycles after its head was ready, bound %0d, %0d grants of %0d needed",
             good[0].start_cycle - ready_cycle, bound, release_grants[3], grants_needed);
    if (good[0].start_cycle - ready_cycle > bound || release_grants[3] != grants_needed) begin
      $error("DESC run fixed: first start after %0d cycles and %0d grants, bound %0d and %0d",
             good[0].start_cycle - ready_cycle, release_grants[3], bound, grants_needed);
      errors++;
    end
    release_grant_count = 0;
    wait_quiet("DESC run then good frames");
    release_floor_watch = 0;
    weight[3*8+:8] <= 8'd1;
    wait_cycles(2);
  end
endtask

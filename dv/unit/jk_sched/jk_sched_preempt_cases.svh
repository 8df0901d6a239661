// =============================================================================
// jk_sched_preempt_cases.svh
// Suspension policy, suspended heads, resume, errors and mode changes
// =============================================================================

// Included in the body of tb_jk_sched. Channel 0 runs the frame that can be
// suspended, channel 1 posts the head that reserves engines, and channel 2
// runs frames that never qualify. Every expected request, block and outcome
// follows from the rules of the specification's sections 10.9 to 10.12.

// Completed suspensions of each channel, from the scheduler's pulses
int suspends_seen[NC];
always @(posedge clk) begin
  if (!rst_n) begin
    for (int c = 0; c < NC; c++) suspends_seen[c] = 0;
  end else begin
    for (int c = 0; c < NC; c++) if (suspend_count_increment[c]) suspends_seen[c]++;
  end
end

// Requests seen at engines that are not the first of the victim's gang
Frame preempt_watch;
int stray_requests;
always @(posedge clk) begin
  if (!rst_n) stray_requests = 0;
  else if (suspend_request != 0 && preempt_watch != null) begin
    for (int e = 0; e < NE; e++) begin
      if (suspend_request[e] && (engine_frame[e] == null || engine_frame[e] != preempt_watch ||
                                 engine_slice[e] != 0))
        stray_requests++;
    end
  end
end

// Threshold T of the cases: a frame qualifies soon after its channel's
// grant is used up
localparam int CASE_THRESHOLD = 200;

// Remaining declared bits per engine that pass the rule (sum over the gang
// above 60,000 per engine), and the largest that fails it
localparam longint BITS_PASS = 60001;
localparam longint BITS_FAIL = 60000;

// Aligned block of 2^size_log2 engines at base
function automatic bit [NE-1:0] block_of(int base, int size_log2);
  bit [NE-1:0] mask;
  mask = 0;
  for (int e = 0; e < NE; e++) mask[e] = (e >= base && e < base + (1 << size_log2));
  return mask;
endfunction

// The frame that the policy may suspend: long, ready early, with enough
// declared bits left
function automatic Frame victim_frame(int c, int slices_log2);
  Frame f;
  f = new_frame(c, slices_log2, 6, 256);
  for (int s = 0; s < 8; s++) f.duration[s] = 5000;
  f.ready_after = 50;
  f.remaining = BITS_PASS;
  return f;
endfunction

task automatic wait_started(Frame f);
  longint limit;
  limit = cycle + 60000;
  while (!f.started) begin
    @(posedge clk);
    if (cycle > limit) $fatal(1, "frame %0d of channel %0d never started", f.tag, f.channel);
  end
endtask

// Waits until channel c's deficit is below -T, so that its running frame
// qualifies once its first engine is ready
task automatic wait_below_threshold(int c);
  longint limit;
  limit = cycle + 60000;
  while (deficit_of(c) >= -longint'(CASE_THRESHOLD) - 64) begin
    @(posedge clk);
    if (cycle > limit) $fatal(1, "deficit of channel %0d stays at %0d", c, deficit_of(c));
  end
endtask

task automatic expect_equal(longint value, longint expected, string what);
  if (value != expected) begin
    $error("%s: %0d, expected %0d", what, value, expected);
    errors++;
  end
endtask

// One case of the qualifying conditions: channel 0's frame runs on the
// lowest engines, channel 1's full-width head reserves every engine, and
// the change made by the case decides whether the frame is requested.
// Without a request the head waits for the frame's end.
task automatic condition_case(string name, int violation, int expected_requests,
                              int expected_suspensions);
  Frame victim;
  Frame head;
  int size;
  int suspends_before;
  int requests_seen;
  longint saved_limit;
  size = GANG_LOG2 > 0 ? GANG_LOG2 - 1 : 0;
  suspends_before = suspends_seen[0];
  victim = victim_frame(0, size);
  preempt_threshold <= CASE_THRESHOLD;
  channel_preempt[0] <= 1'b1;
  saved_limit = window_limit[0+:28];
  case (violation)
    1: channel_preempt[0] <= 1'b0;
    2: preempt_threshold <= 32'hFFFF_FFFF;
    3: victim.ready_after = 0;
    4: begin
      victim.error_valid[0] = 1;
      victim.error_row[0] = 0;
      victim.error_column[0] = 1;
      victim.error_rank[0] = 2;
      victim.error_status[0] = SYNTAX;
      victim.error_time[0] = 20;
    end
    5: begin
      // A frame of 2^29 bytes, inside a widened window
      window_limit[0+:28] <= window_base[0+:28] + 28'h3FFFF;
      victim.length = 64'h2000_0000;
    end
    6: victim.remaining = BITS_FAIL;
    7: victim.answer_take = 0;
    default: ;
  endcase
  wait_cycles(2);
  post(victim);
  wait_started(victim);
  preempt_watch = victim;
  if (violation == 8) channel_enable[0] <= 1'b0;
  if (violation != 2) wait_below_threshold(0);
  head = plain_frame(1, GANG_LOG2, 300);
  post(head);
  wait_started(head);
  requests_seen = victim.requests;
  expect_equal(requests_seen, expected_requests, {name, ": requests"});
  expect_equal(suspends_seen[0] - suspends_before, expected_suspensions,
               {name, ": completed suspensions"});
  if (expected_suspensions == 0 && !victim.retired && !victim.desc) begin
    $error("%s: the head started before the frame on its block ended", name);
    errors++;
  end
  wait_quiet(name);
  expect_equal(victim.requests, expected_requests, {name, ": requests at the end"});
  expect_equal(stray_requests, 0, {name, ": requests to other engines"});
  preempt_watch = null;
  channel_preempt[0] <= 1'b0;
  preempt_threshold <= 32'h0010_0000;
  window_limit[0+:28] <= saved_limit[27:0];
  channel_enable[0] <= 1'b1;
  wait_cycles(20);
endtask

// The reserved block holds the frame that qualifies rather than the one
// with fewer busy engines; the frame is suspended, the head starts there,
// and the suspended frame resumes on the other block
task automatic block_choice_case();
  Frame victim;
  Frame other;
  Frame head;
  int size;
  int half_base;
  bit [NE-1:0] expected_block;
  int consumer_at_suspend;
  int suspends_before;
  size = GANG_LOG2 - 1;
  suspends_before = suspends_seen[0];
  half_base = NE / 2;
  preempt_threshold <= CASE_THRESHOLD;
  channel_preempt[0] <= 1'b1;
  save_base[0+:28] <= window_base[0+:28] + 28'h20;
  victim = victim_frame(0, size);
  post(victim);
  wait_started(victim);
  expect_equal(victim.start_base, 0, "block choice: frame base");
  preempt_watch = victim;
  // A frame that never qualifies on the upper block, one engine busy
  other = plain_frame(2, 0, 2500);
  post(other);
  wait_started(other);
  expect_equal(other.start_base, half_base, "block choice: other frame's engine");
  wait_below_threshold(0);
  wait_cycles(60);
  head = plain_frame(1, size, 4000);
  post(head);
  while (!reserve_valid) @(posedge clk);
  // Fewest busy engines whose frames do not qualify: the lower block has
  // none, the upper block one
  expected_block = block_of(0, size);
  if (reserve_engines != expected_block) begin
    $error("block choice: reserved %b, expected %b", reserve_engines, expected_block);
    errors++;
  end
  while (victim.suspensions == 0) begin
    @(posedge clk);
    if (victim.retired) break;
  end
  expect_equal(victim.requests, 1, "block choice: requests");
  expect_equal(victim.suspensions, 1, "block choice: suspensions");
  wait_cycles(4);
  expect_equal(suspends_seen[0] - suspends_before, 1, "block choice: SUSPENDS pulses");
  consumer_at_suspend = desc_consumer[0+:16];
  expect_equal(consumer_at_suspend, posted[0] & 16'hFFFF, "block choice: DESC_CONSUMER");
  if (!channel_busy[0]) begin
    $error("channel 0 not busy with a suspended frame");
    errors++;
  end
  wait_started(head);
  expect_equal(head.start_base, 0, "block choice: head placed on the freed block");
  while (victim.resumes == 0) @(posedge clk);
  expect_equal(victim.resume_base, half_base, "block choice: resume on the other block");
  if (!other.retired) begin
    $error("block choice: resumed before the other block was free");
    errors++;
  end
  expect_equal(desc_consumer[0+:16], consumer_at_suspend, "block choice: DESC_CONSUMER at resume");
  wait_quiet("suspension on the chosen block and resume on another");
  expect_equal(suspends_seen[0] - suspends_before, 1, "block choice: SUSPENDS at the end");
  expect_equal(stray_requests, 0, "block choice: requests to other engines");
  preempt_watch = null;
  channel_preempt[0] <= 1'b0;
  wait_cycles(20);
endtask

// Two qualifying frames of one channel on the reserved block: only the one
// whose gang has the lower first engine is requested
task automatic one_per_channel_case();
  Frame low;
  Frame high;
  Frame head;
  preempt_threshold <= CASE_THRESHOLD;
  channel_preempt[0] <= 1'b1;
  low = victim_frame(0, 0);
  high = victim_frame(0, 0);
  high.duration[0] = 3000;
  post(low);
  post(high);
  wait_started(low);
  wait_started(high);
  preempt_watch = low;
  wait_below_threshold(0);
  wait_cycles(60);
  head = plain_frame(1, GANG_LOG2, 300);
  post(head);
  while (low.suspensions == 0 && !low.retired) @(posedge clk);
  wait_cycles(200);
  expect_equal(low.requests, 1, "one per channel: lower gang's requests");
  expect_equal(high.requests, 0, "one per channel: upper gang's requests");
  wait_quiet("one request per channel");
  expect_equal(high.requests, 0, "one per channel: upper gang never requested");
  expect_equal(stray_requests, 0, "one per channel: requests to other engines");
  preempt_watch = null;
  channel_preempt[0] <= 1'b0;
  wait_cycles(20);
endtask

// A suspension followed by a fault: an error before every save ends, a
// failed save write, or a failed resume read
task automatic fault_case(string name, int fault, int expected_suspensions);
  Frame victim;
  Frame head;
  int size;
  int suspends_before;
  size = GANG_LOG2 > 0 ? GANG_LOG2 - 1 : 0;
  suspends_before = suspends_seen[0];
  preempt_threshold <= CASE_THRESHOLD;
  channel_preempt[0] <= 1'b1;
  victim = victim_frame(0, size);
  case (fault)
    1: begin
      victim.save_error[0] = 1;
      victim.error_valid[0] = 1;
      victim.error_row[0] = 1 << size;
      victim.error_column[0] = 5;
      victim.error_rank[0] = 1;
      victim.error_status[0] = OVERRUN;
      victim.error_time[0] = 1000000;
    end
    2: victim.save_failed[(1 << size) - 1] = 1;
    default: victim.restore_error[0] = 1;
  endcase
  post(victim);
  wait_started(victim);
  preempt_watch = victim;
  wait_below_threshold(0);
  wait_cycles(60);
  head = plain_frame(1, GANG_LOG2, 300);
  post(head);
  wait_quiet(name);
  expect_equal(victim.requests, 1, {name, ": requests"});
  expect_equal(suspends_seen[0] - suspends_before, expected_suspensions, {name, ": SUSPENDS"});
  expect_equal(victim.resumes, expected_suspensions, {name, ": resumes"});
  preempt_watch = null;
  channel_preempt[0] <= 1'b0;
  wait_cycles(20);
endtask

// Mode changes: a disable while suspended, RUN cleared while suspending
task automatic mode_case(string name, int change);
  Frame victim;
  Frame head;
  int size;
  longint hold;
  size = GANG_LOG2 > 0 ? GANG_LOG2 - 1 : 0;
  preempt_threshold <= CASE_THRESHOLD;
  channel_preempt[0] <= 1'b1;
  victim = victim_frame(0, size);
  post(victim);
  wait_started(victim);
  preempt_watch = victim;
  wait_below_threshold(0);
  wait_cycles(60);
  head = plain_frame(1, GANG_LOG2, 300);
  post(head);
  while (victim.requests == 0) @(posedge clk);
  if (change == 2) run <= 1'b0;
  while (victim.suspensions == 0) @(posedge clk);
  if (change == 1) begin
    // The suspended frame stays its channel's head and resumes
    channel_enable[0] <= 1'b0;
    wait_cycles(10);
    if (!channel_busy[0]) begin
      $error("%s: channel idle with a suspended frame", name);
      errors++;
    end
  end else begin
    // No frame resumes while RUN is 0
    hold = cycle + 3000;
    while (cycle < hold) begin
      @(posedge clk);
      if (victim.resumes != 0) begin
        $error("%s: resumed while RUN is 0", name);
        errors++;
        break;
      end
    end
    run <= 1'b1;
  end
  while (!victim.retired) @(posedge clk);
  expect_equal(victim.resumes, 1, {name, ": resumes"});
  wait_quiet(name);
  if (change == 1 && channel_busy[0]) begin
    $error("%s: channel busy after its frame retired", name);
    errors++;
  end
  preempt_watch = null;
  channel_preempt[0] <= 1'b0;
  channel_enable[0] <= 1'b1;
  wait_cycles(20);
endtask

// A completion write that fails for good stops the channel while a younger
// frame of it is suspended: that frame is discarded without resuming
task automatic stop_case();
  Frame failed;
  Frame victim;
  Frame head;
  int suspends_before;
  suspends_before = suspends_seen[0];
  preempt_threshold <= CASE_THRESHOLD;
  channel_preempt[0] <= 1'b1;
  failed = plain_frame(0, 0, 2500);
  failed.completion_failures = 3;
  failed.expect_visible = 0;
  failed.expect_stop = 1;
  post(failed);
  victim = victim_frame(0, 0);
  victim.expect_visible = 0;
  post(victim);
  wait_started(failed);
  wait_started(victim);
  preempt_watch = victim;
  wait_below_threshold(0);
  wait_cycles(60);
  head = plain_frame(1, GANG_LOG2, 300);
  post(head);
  while (victim.suspensions == 0) @(posedge clk);
  wait (stop_valid);
  wait (!channel_busy[0]);
  expect_equal(victim.resumes, 0, "stop: resumes of the younger suspended frame");
  expect_equal(suspends_seen[0] - suspends_before, 1, "stop: SUSPENDS");
  if (victim.visible || failed.visible || channel_stopped[0]) begin
    $error("stop: a discarded frame became visible or the channel stays stopped");
    errors++;
  end
  if (out_producer[0+:32] != failed.start[31:0]) begin
    $error("stop: producer %h, expected the failed entry at %h", out_producer[0+:32],
           failed.start[31:0]);
    errors++;
  end
  order[0].delete();
  allocation[0] = failed.start;
  preempt_watch = null;
  channel_preempt[0] <= 1'b0;
  wait_cycles(20);
  channel_enable[0] <= 1'b1;
  post(new_frame(0, 0, 2, 256));
  wait_quiet("stop with a younger suspended frame");
endtask

task automatic preempt_cases();
  for (int c = 0; c < NC; c++) save_base[c*28+:28] <= window_base[c*28+:28] + 28'h10;
  consumer_delay[0] = 20;
  consumer_delay[1] = 20;
  wait_cycles(2);

  // Each qualifying condition violated on its own, then all of them held
  condition_case("PREEMPT cleared", 1, 0, 0);
  condition_case("deficit not below -T", 2, 0, 0);
  condition_case("first CTU not begun", 3, 0, 0);
  condition_case("error in the gang", 4, 0, 0);
  condition_case("frame of 2^29 bytes", 5, 0, 0);
  condition_case("too few declared bits left", 6, 0, 0);
  condition_case("request lapsed at the boundary", 7, 1, 0);
  condition_case("channel disabled", 8, 0, 0);
  condition_case("every condition held", 0, 1, 1);

  if (NE >= 2) begin
    block_choice_case();
    one_per_channel_case();
  end

  fault_case("error before the saves end", 1, 0);
  fault_case("save write failed", 2, 0);
  fault_case("resume read failed", 3, 1);

  mode_case("disabled while suspended", 1);
  mode_case("RUN cleared while suspending", 2);
  if (NE >= 2) stop_case();
endtask

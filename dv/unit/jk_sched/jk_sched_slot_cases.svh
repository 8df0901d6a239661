// =============================================================================
// jk_sched_slot_cases.svh
// Cases of the two descriptor slots of a channel
// =============================================================================

// Included inside tb_jk_sched. Each channel holds at most two fetched or
// fetching descriptors, takes its next descriptor as the head in the cycle
// after a take, and drops both slots and any fetch in flight at a disable,
// a stop and a DESC_CONSUMER write.

// -----------------------------------------------------------------------------
// Slot watch
// -----------------------------------------------------------------------------
// Takes on the watched channel, the cycle after each with the head full, and
// the cycles from each take until the head is ready again
int slot_watch = -1;
int slot_takes;
int slot_promoted;
longint slot_take_cycle;
longint slot_ready_delay[$];
bit slot_waiting;

always @(posedge clk) begin
  if (rst_n && slot_watch >= 0) begin
    if (slot_waiting && dut.head_ready[slot_watch]) begin
      slot_ready_delay.push_back(cycle - slot_take_cycle);
      slot_waiting = 0;
    end
    if (slot_waiting && cycle == slot_take_cycle + 1 && dut.fetch.head_valid_reg[slot_watch]) begin
      slot_promoted++;
    end
    if (dut.slot_take && dut.head_take_channel == slot_watch) begin
      slot_takes++;
      slot_take_cycle = cycle;
      slot_waiting = 1;
    end
  end
end

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
function automatic longint ring_address(int c, int index);
  return desc_base[c*40+:40] + 32 * (index % (1 << desc_size_log2[c*4+:4]));
endfunction

function automatic int reads_at(int c, int index);
  longint address;
  address = ring_address(c, index);
  return reads_of.exists(address) ? reads_of[address] : 0;
endfunction

// Writes DESC_CONSUMER as the registers do, on a disabled and idle channel
task automatic write_desc_consumer(int c, int index);
  if (channel_enable[c] || channel_busy[c]) begin
    $error("channel %0d: DESC_CONSUMER written while enabled or busy", c);
    errors++;
  end
  config_write_value <= 32'(index & 16'hFFFF);
  desc_consumer_write[c] <= 1'b1;
  @(posedge clk);
  desc_consumer_write[c] <= 1'b0;
  @(posedge clk);
endtask

// Host rewinds a disabled, idle channel to the entry of its post count
// and submits new frames at every entry from there up to its producer index.
// The frames the channel never admitted drop out of the expected order, and
// allocation restarts at out_start.
task automatic rewind_channel(int c, int count, longint out_start);
  int   top;
  Frame f;
  top = posted[c];
  foreach (order[c][i]) order[c][i].expect_visible = 0;
  order[c].delete();
  allocation[c] = out_start;
  write_desc_consumer(c, count);
  // Posted in one time step, so the producer index is never seen to move back
  posted[c] = count;
  while (posted[c] < top) begin
    f = plain_frame(c, 0, 150);
    post(f);
  end
endtask

// Waits until both slots of channel c hold a checked descriptor
task automatic wait_slots_full(int c, string phase);
  longint limit;
  limit = cycle + 2000;
  while (!(dut.fetch.head_valid_reg[c] && dut.fetch.next_valid_reg[c])) begin
    if (cycle > limit) begin
      $error("%s: slots of channel %0d not filled", phase, c);
      errors++;
      break;
    end
    @(posedge clk);
  end
endtask

// Waits for a take on channel c and stops admission right after it
task automatic hold_after_take(int c);
  longint limit;
  limit = cycle + 5000;
  do begin
    @(posedge clk);
    if (cycle > limit) begin
      $error("no take on channel %0d", c);
      errors++;
      break;
    end
  end while (!(dut.slot_take && dut.head_take_channel == c));
  run <= 1'b0;
endtask

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
task automatic slot_cases();
  Frame   f;
  Frame   first;
  Frame   second;
  Frame   third;
  Frame   fourth;
  longint limit;
  int     index;
  int     count;
  int     expected_reads[int];
  int     delta         [4];

  // ---------------------------------------------------------------------------
  // Two slots: a third descriptor is not read while both are claimed, and a
  // doorbell that arrives while the next slot is being fetched is read once
  // the head is taken
  // ---------------------------------------------------------------------------
  run <= 1'b0;
  count = posted[2];
  for (int k = 0; k < 3; k++) delta[k] = reads_at(2, count + k);
  first = plain_frame(2, 0, 150);
  post(first);
  wait_reads(ring_address(2, first.index), delta[0] + 1);
  wait_cycles(80);
  read_latency_extra = 200;
  second = plain_frame(2, 0, 150);
  post(second);
  wait_reads(ring_address(2, second.index), delta[1] + 1);
  wait_cycles(3);
  third = plain_frame(2, 0, 150);
  post(third);
  wait_cycles(40);
  if (reads_at(2, third.index) != delta[2] || !channel_busy[2]) begin
    $error("doorbell during the next fetch: third descriptor read %0d times with two slots held",
           reads_at(2, third.index) - delta[2]);
    errors++;
  end
  wait_slots_full(2, "doorbell during the next fetch");
  read_latency_extra = 0;
  run <= 1'b1;
  wait_quiet("doorbell during the next fetch");
  for (int k = 0; k < 3; k++) begin
    if (reads_at(2, count + k) != delta[k] + 1) begin
      $error("doorbell during the next fetch: entry %0d read %0d times, expected once", k,
             reads_at(2, count + k) - delta[k]);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // A ring that empties and refills, past its wrap, in bursts that meet the
  // slots empty, half full and full. Every entry is read once per post.
  // ---------------------------------------------------------------------------
  expected_reads.delete();
  for (int k = 0; k < (1 << desc_size_log2[2*4+:4]); k++) expected_reads[k] = reads_at(2, k);
  index = posted[2];
  for (int round = 0; round < 16; round++) begin
    int burst;
    burst = $urandom_range(1, 4);
    for (int k = 0; k < burst; k++) begin
      f = plain_frame(2, 0, 40 + $urandom_range(0, 200));
      post(f);
    end
    if (round % 4 == 3) wait_quiet("ring refill round");
    else wait_cycles($urandom_range(0, 250));
  end
  wait_quiet("ring empties and refills");
  for (int k = index; k < posted[2]; k++) expected_reads[k%(1<<desc_size_log2[2*4+:4])]++;
  foreach (expected_reads[k]) begin
    if (reads_at(2, k) != expected_reads[k]) begin
      $error("ring refill: entry %0d read %0d times, expected %0d", k, reads_at(2, k),
             expected_reads[k]);
      errors++;
    end
  end
  if (desc_consumer[2*16+:16] != posted[2][15:0]) begin
    $error("ring refill: consumer %0d, producer %0d", desc_consumer[2*16+:16], posted[2]);
    errors++;
  end

  // ---------------------------------------------------------------------------
  // Next slot taken as the head in the cycle after a take
  // ---------------------------------------------------------------------------
  run <= 1'b0;
  count = posted[2];
  delta[1] = reads_at(2, count + 1);
  first = plain_frame(2, 0, 150);
  post(first);
  second = plain_frame(2, 0, 150);
  post(second);
  wait_slots_full(2, "promotion");
  slot_watch = 2;
  slot_takes = 0;
  slot_promoted = 0;
  slot_ready_delay.delete();
  run <= 1'b1;
  while (!second.started) @(posedge clk);
  wait_cycles(10);
  slot_watch = -1;
  $display(
      "promotion: %0d takes, %0d heads full the cycle after, head ready %0d cycles after the first take",
      slot_takes, slot_promoted, slot_ready_delay.size() > 0 ? slot_ready_delay[0] : -1);
  // The new head is ready sooner than the memory's shortest read returns
  if (slot_takes != 2 || slot_promoted != 1 || slot_ready_delay.size() < 1 ||
      slot_ready_delay[0] >= 5 || reads_at(
          2, count + 1
      ) != delta[1] + 1) begin
    $error("promotion: takes %0d, promoted %0d, ready after %0d, reads %0d", slot_takes,
           slot_promoted, slot_ready_delay.size() > 0 ? slot_ready_delay[0] : -1, reads_at(
           2, count + 1) - delta[1]);
    errors++;
  end
  $display("promotion: frames started %0d cycles apart", second.start_cycle - first.start_cycle);
  wait_quiet("promotion");

  // ---------------------------------------------------------------------------
  // Disable with both slots full, then a rewind of DESC_CONSUMER to an entry
  // already run. The new frames come out in ring order from there.
  // ---------------------------------------------------------------------------
  run <= 1'b0;
  count = posted[2];
  for (int k = 0; k < 4; k++) delta[k] = reads_at(2, count - 1 + k);
  first = plain_frame(2, 0, 150);
  post(first);
  second = plain_frame(2, 0, 150);
  post(second);
  third = plain_frame(2, 0, 150);
  post(third);
  wait_slots_full(2, "disable with both slots full");
  wait_cycles(20);
  if (reads_at(2, count + 2) != delta[3]) begin
    $error("third descriptor read with both slots full");
    errors++;
  end
  channel_enable[2] <= 1'b0;
  wait_cycles(3);
  if (channel_busy[2] || desc_consumer[2*16+:16] != first.index) begin
    $error("disable with both slots full: busy %0d, consumer %0d, expected %0d", channel_busy[2],
           desc_consumer[2*16+:16], first.index);
    errors++;
  end
  // Rewind to the last frame that ran, whose output ends at the producer
  rewind_channel(2, count - 1, out_producer[2*32+:32]);
  channel_enable[2] <= 1'b1;
  run <= 1'b1;
  wait_quiet("disable with both slots full");
  for (int k = 0; k < 4; k++) begin
    if (reads_at(2, count - 1 + k) != delta[k] + ((k == 1 || k == 2) ? 2 : 1)) begin
      $error("disable with both slots full: entry %0d read %0d times", k, reads_at(2, count - 1 + k
             ) - delta[k]);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Disable with the head full and the next descriptor in flight just after
  // a take. The channel is enabled again before the dropped read returns,
  // refills both slots from the consumer index after it, is disabled again
  // and is rewound to the taken frame's entry.
  // ---------------------------------------------------------------------------
  run <= 1'b0;
  count = posted[2];
  for (int k = 0; k < 4; k++) delta[k] = reads_at(2, count + k);
  first = plain_frame(2, 0, 150);
  post(first);
  second = plain_frame(2, 0, 150);
  post(second);
  third = plain_frame(2, 0, 150);
  post(third);
  fourth = plain_frame(2, 0, 150);
  post(fourth);
  wait_slots_full(2, "disable with a fetch in flight");
  read_latency_extra = 300;
  run <= 1'b1;
  hold_after_take(2);
  wait_reads(ring_address(2, third.index), delta[2] + 1);
  wait_cycles(5);
  if (!dut.fetch.head_valid_reg[2] || reads_at(2, count + 3) != delta[3]) begin
    $error("disable with a fetch in flight: case did not form");
    errors++;
  end
  channel_enable[2] <= 1'b0;
  wait_cycles(100);
  if (!channel_busy[2]) begin
    $error("channel 2 idle with its next descriptor in flight");
    errors++;
  end
  channel_enable[2] <= 1'b1;
  read_latency_extra = 0;
  while (read_queue_due.size() != 0) begin
    @(posedge clk);
    if (reads_at(2, count + 1) != delta[1] + 1) begin
      $error("enabled again: descriptor read with a dropped read still in flight");
      errors++;
      break;
    end
  end
  wait_slots_full(2, "enabled again after a dropped read");
  wait_cycles(20);
  for (int k = 1; k < 4; k++) begin
    if (reads_at(2, count + k) != delta[k] + ((k < 3) ? 2 : 0)) begin
      $error("enabled again: entry %0d read %0d times", k, reads_at(2, count + k) - delta[k]);
      errors++;
    end
  end
  channel_enable[2] <= 1'b0;
  limit = cycle + 3000;
  while (channel_busy[2] && cycle < limit) @(posedge clk);
  if (channel_busy[2] || !first.visible || second.started || third.started) begin
    $error("disable with a fetch in flight: busy %0d, first visible %0d, later started %0d %0d",
           channel_busy[2], first.visible, second.started, third.started);
    errors++;
  end
  rewind_channel(2, count, out_producer[2*32+:32]);
  channel_enable[2] <= 1'b1;
  run <= 1'b1;
  wait_quiet("disable with a fetch in flight");
  for (int k = 0; k < 4; k++) begin
    if (reads_at(2, count + k) != delta[k] + ((k == 0) ? 2 : (k < 3) ? 3 : 1)) begin
      $error("disable with a fetch in flight: entry %0d read %0d times", k, reads_at(2, count + k
             ) - delta[k]);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stop on a failed completion write with both slots full, then a rewind to
  // the failed frame's entry
  // ---------------------------------------------------------------------------
  count = posted[3];
  f = plain_frame(3, 0, 400);
  f.completion_failures = 3;
  f.expect_visible = 0;
  f.expect_stop = 1;
  post(f);
  while (!f.started) @(posedge clk);
  run <= 1'b0;
  first = plain_frame(3, 0, 150);
  post(first);
  second = plain_frame(3, 0, 150);
  post(second);
  third = plain_frame(3, 0, 150);
  post(third);
  wait_slots_full(3, "stop with both slots full");
  if (f.retired) begin
    $error("stop with both slots full: frame %0d retired before the slots filled", f.tag);
    errors++;
  end
  wait (stop_valid);
  wait_cycles(3);
  if (dut.fetch.head_valid_reg[3] || dut.fetch.next_valid_reg[3]) begin
    $error("stop with both slots full: slots kept after the stop");
    errors++;
  end
  limit = cycle + 5000;
  while (channel_busy[3] && cycle < limit) @(posedge clk);
  if (channel_busy[3] || channel_stopped[3] || first.started) begin
    $error("stop with both slots full: busy %0d, stopped %0d, next started %0d", channel_busy[3],
           channel_stopped[3], first.started);
    errors++;
  end
  // The output ring stays at the failed entry
  rewind_channel(3, count, f.start);
  channel_enable[3] <= 1'b1;
  run <= 1'b1;
  wait_quiet("stop with both slots full");
endtask

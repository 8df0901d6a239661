// =============================================================================
// jk_sched_retire_cases.svh
// Completion hand-over under a flood of DESC frames
// =============================================================================

// Included in the body of tb_jk_sched after its declarations. Channels 0, 1
// and 2 send DESC frames back to back, which are ready for their completion
// entry as soon as they are taken, and fill the low frame slots. A bad frame
// of channel 3 is admitted into a higher slot once the flood holds the low
// ones, and its entry must be handed over while the flood goes on.

// -----------------------------------------------------------------------------
// Completion writer pace
// -----------------------------------------------------------------------------
// The record writer takes an entry once every 50 cycles at most, the rate of
// JK_COMPLETION_OUTSTANDING unanswered entries at the longest write latency
// of the interface specification (400 cycles), and answers it as the
// testbench's writer does. The early answers free the slots of the flood at
// once, so that it keeps the low slots ready.
localparam int RETIRE_PACE = 50;
// Bound of the interface specification, from the final error of a bad frame
// and from the take of a DESC frame
localparam int RETIRE_BOUND = 2000;
// Flood before the bad frame is posted, and after its retire or bound
localparam int RETIRE_FLOOD_LEAD = 3000;
localparam int RETIRE_FLOOD_TAIL = 1000;

// -----------------------------------------------------------------------------
// Monitors
// -----------------------------------------------------------------------------
bit retire_pace = 0;
longint retire_last_handed = 0;
bit retire_take_watch = 0;
longint retire_takes[NC][$];

always @(posedge clk) begin
  if (rst_n && retire_pace && completion_valid && completion_ready) retire_last_handed = cycle;
  if (rst_n && retire_take_watch && dut.desc_take_valid)
    retire_takes[dut.desc_take_channel].push_back(cycle);
end

// Applied between the edges, over the testbench writer's own ready
always @(negedge clk) begin
  if (retire_pace) begin
    if (cycle >= retire_last_handed + RETIRE_PACE) force completion_ready = 1'b1;
    else force completion_ready = 1'b0;
  end
end

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Posts DESC frames (no CTU rows) on channel c while its descriptor ring has
// room, until the flood is stopped
bit   retire_flood = 0;
Frame retire_flood_frames[NC][$];

task automatic retire_flood_channel(int c);
  Frame f;
  int   entries;
  entries = 1 << desc_size_log2[c*4+:4];
  while (retire_flood) begin
    if (((posted[c] - desc_consumer[c*16+:16]) & 16'hFFFF) < entries) begin
      f = new_frame(c, 0, 0, 256);
      post(f);
      if (!f.desc) begin
        $error("flood frame %0d of channel %0d passed its descriptor check", f.tag, c);
        errors++;
      end
      retire_flood_frames[c].push_back(f);
    end
    @(posedge clk);
  end
endtask

// Frame slot that holds the frame of the given tag, or -1
function automatic int retire_slot_of(int tag);
  for (int s = 0; s < (1 << $clog2(NC + NE)); s++) begin
    if (dut.retire.slot_valid_reg[s] && dut.retire.slot_tag_reg[s] == tag) return s;
  end
  return -1;
endfunction

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
task automatic retire_cases();
  Frame   bad;
  int     slot;
  int     slots;
  int     lower_busy;
  longint limit;
  longint desc_worst;
  int     desc_worst_tag;
  int     desc_frames;
  int     saved_delay    [NC];

  slots = 1 << $clog2(NC + NE);
  for (int c = 0; c < NC; c++) begin
    saved_delay[c] = consumer_delay[c];
    consumer_delay[c] = 20;
    retire_takes[c].delete();
    retire_flood_frames[c].delete();
  end
  wait_quiet("retire cases settled");

  // ---------------------------------------------------------------------------
  // Bad frame in a high slot beside a DESC flood
  // ---------------------------------------------------------------------------
  retire_last_handed = cycle;
  retire_pace = 1;
  retire_take_watch = 1;
  retire_flood = 1;
  fork
    retire_flood_channel(0);
    retire_flood_channel(1);
    retire_flood_channel(2);
  join_none
  wait_cycles(RETIRE_FLOOD_LEAD);

  // One slice of 300 cycles with a budget error
  bad = plain_frame(3, 0, 300);
  bad.error_valid[0] = 1;
  bad.error_row[0] = 1;
  bad.error_column[0] = 0;
  bad.error_rank[0] = 5;
  bad.error_status[0] = BUDGET;
  bad.error_time[0] = 100;
  post(bad);
  limit = cycle + 20000;
  while (!bad.started && cycle < limit) @(posedge clk);
  slot = retire_slot_of(bad.tag);
  lower_busy = 0;
  for (int s = 0; s < slot; s++) if (dut.retire.slot_valid_reg[s]) lower_busy++;
  $display("retire under a flood: bad frame %0d in slot %0d of %0d, %0d lower slots held", bad.tag,
           slot, slots, lower_busy);
  if (!bad.started || slot < slots / 2) begin
    $error("retire under a flood: bad frame in slot %0d, case did not form", slot);
    errors++;
  end

  // The flood goes on past the bound from the final error
  while (bad.last_done == 0 && cycle < limit) @(posedge clk);
  limit = bad.last_done + RETIRE_BOUND + RETIRE_FLOOD_TAIL;
  while (!bad.retired && cycle < limit) @(posedge clk);
  $display("retire under a flood: bad frame %0s %0d cycles after its final error, bound %0d",
           bad.retired ? "retired" : "not retired",
           (bad.retired ? bad.retire_cycle : cycle) - bad.last_done, RETIRE_BOUND);
  if (!bad.retired || bad.retire_cycle - bad.last_done > RETIRE_BOUND) begin
    $error("retire bound: bad frame %0d in slot %0d %0s %0d cycles after its final error", bad.tag,
           slot, bad.retired ? "retired" : "not retired",
           (bad.retired ? bad.retire_cycle : cycle) - bad.last_done);
    errors++;
  end
  wait_cycles(RETIRE_FLOOD_TAIL);
  retire_flood = 0;
  wait_quiet("retire under a flood");
  retire_take_watch = 0;
  retire_pace = 0;
  release completion_ready;
  for (int c = 0; c < NC; c++) consumer_delay[c] = saved_delay[c];

  // Every DESC frame of the flood retires within the bound from its take,
  // the k-th take of a channel being its k-th frame
  desc_worst = 0;
  desc_worst_tag = 0;
  desc_frames = 0;
  for (int c = 0; c < 3; c++) begin
    if (retire_takes[c].size() != retire_flood_frames[c].size()) begin
      $error("retire under a flood: channel %0d took %0d DESC frames of %0d", c,
             retire_takes[c].size(), retire_flood_frames[c].size());
      errors++;
    end
    foreach (retire_flood_frames[c][k]) begin
      if (k < retire_takes[c].size() && retire_flood_frames[c][k].retired) begin
        desc_frames++;
        if (retire_flood_frames[c][k].retire_cycle - retire_takes[c][k] > desc_worst) begin
          desc_worst = retire_flood_frames[c][k].retire_cycle - retire_takes[c][k];
          desc_worst_tag = retire_flood_frames[c][k].tag;
        end
      end
    end
  end
  $display("retire under a flood: %0d DESC frames, worst %0d cycles from the take (frame %0d)",
           desc_frames, desc_worst, desc_worst_tag);
  if (desc_worst > RETIRE_BOUND) begin
    $error("retire bound: DESC frame %0d retired %0d cycles after its take", desc_worst_tag,
           desc_worst);
    errors++;
  end
endtask

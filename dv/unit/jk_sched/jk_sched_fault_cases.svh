// =============================================================================
// jk_sched_fault_cases.svh
// Record write failure, one-edge reset and weight-0 DESC charges
// =============================================================================

// Included last in the body of tb_jk_sched, so that the processes above keep
// their random streams. The reset case clears the scheduler's state, so the
// weight-0 cases after it start from deficits of 0.

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// The failing slice would decode for this long if its gang were not stopped
localparam int FAULT_LONG = 20000;
localparam int FAULT_WRITE_AT = 300;
// Retire bound of the interface specification, from the failing response
localparam int FAULT_RETIRE_BOUND = 2000;
localparam longint FAULT_QUANTUM = 512;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// DESC charge of the interface specification, section 10.2: one quantum,
// only down to -(WEIGHT x 512), and nothing at or below it
function automatic longint fault_desc_charge(longint value, int channel_weight);
  longint floor_value;
  floor_value = -FAULT_QUANTUM * channel_weight;
  if (value <= floor_value) return 0;
  if (value - floor_value < FAULT_QUANTUM) return value - floor_value;
  return FAULT_QUANTUM;
endfunction

// A DESC frame of channel 0 from a deficit that nothing else moves
task automatic fault_desc_frame(string label, int channel_weight);
  Frame   f;
  longint value_before;
  longint expected;
  value_before = deficit_of(0);
  expected = value_before - fault_desc_charge(value_before, channel_weight);
  f = new_frame(0, 0, 1, 0);
  post(f);
  wait_quiet(label);
  $display("%s: deficit %0d before the DESC frame, %0d after, expected %0d", label, value_before,
           deficit_of(0), expected);
  if (!f.desc || deficit_of(0) != expected) begin
    $error("%s: DESC frame took the deficit from %0d to %0d, expected %0d", label, value_before,
           deficit_of(0), expected);
    errors++;
  end
endtask

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
task automatic fault_cases();
  Frame            f;
  int              count;
  longint          limit;
  bit     [NC-1:0] saved_enable;

  // ---------------------------------------------------------------------------
  // Record write failure outside a suspension
  // ---------------------------------------------------------------------------
  // The last slice of a full-width gang fails a record write early in a long
  // frame. The gang is stopped, and the frame retires as WRITE with zero
  // counts within the bound of its failing response.
  count = 1 << GANG_LOG2;
  f = plain_frame(0, GANG_LOG2, FAULT_LONG);
  f.lane_failed[count-1] = 1;
  f.write_fail_time[count-1] = FAULT_WRITE_AT;
  post(f);
  limit = cycle + 3 * FAULT_LONG;
  while (!f.retired && cycle < limit) @(posedge clk);
  $display("record write failure: frame %0d %0s %0d cycles after its failing write, bound %0d",
           f.tag, f.retired ? "retired" : "not retired",
           (f.retired ? f.retire_cycle : cycle) - f.fail_cycle, FAULT_RETIRE_BOUND);
  if (!f.retired || f.fail_cycle < 0 || f.retire_cycle - f.fail_cycle > FAULT_RETIRE_BOUND) begin
    $error("record write failure: frame %0d %0s %0d cycles after its failing write", f.tag,
           f.retired ? "retired" : "not retired",
           (f.retired ? f.retire_cycle : cycle) - f.fail_cycle);
    errors++;
  end
  if (f.last_done >= f.start_cycle + FAULT_LONG) begin
    $error("record write failure: frame %0d decoded on to cycle %0d after its failed write", f.tag,
           f.last_done);
    errors++;
  end
  wait_quiet("record write failure");

  // ---------------------------------------------------------------------------
  // Reset of one edge after visible frames
  // ---------------------------------------------------------------------------
  // Admission is held off around the pulse, and the testbench's registers
  // return to their reset values with the scheduler's
  for (int k = 0; k < 3; k++) post(plain_frame(0, 0, 100));
  wait_quiet("frames before a one-edge reset");
  if (out_producer[31:0] == 32'd0) begin
    $error("one-edge reset: channel 0 producer index at zero, case did not form");
    errors++;
  end
  saved_enable = channel_enable;
  run <= 1'b0;
  channel_enable <= {NC{1'b0}};
  wait_cycles(4);
  rst_n <= 1'b0;
  for (int c = 0; c < NC; c++) begin
    posted[c] = 0;
    allocation[c] = 0;
    consumer_value[c] = 0;
  end
  @(posedge clk);
  rst_n <= 1'b1;
  wait_cycles(4);
  if (out_producer != {(NC * 32) {1'b0}} || desc_consumer != {(NC * 16) {1'b0}}) begin
    $error("one-edge reset: producers %h, consumers %h, expected zero", out_producer,
           desc_consumer);
    errors++;
  end
  run <= 1'b1;
  channel_enable <= saved_enable;
  wait_cycles(2);

  // ---------------------------------------------------------------------------
  // DESC frames of a weight-0 channel
  // ---------------------------------------------------------------------------
  // At the deficit of 0 that the reset left, the floor is reached and nothing
  // is charged. A positive deficit below one quantum, left by a frame run at
  // WEIGHT 1, is charged only down to 0 once WEIGHT is 0.
  weight[0*8+:8] <= 8'd0;
  wait_cycles(2);
  if (deficit_of(0) != 0) begin
    $error("weight 0: channel 0 deficit %0d after the reset, case did not form", deficit_of(0));
    errors++;
  end
  fault_desc_frame("weight 0 at the floor", 0);

  weight[0*8+:8] <= 8'd1;
  wait_cycles(2);
  post(plain_frame(0, 0, 150));
  wait_quiet("weight 1 frame");
  weight[0*8+:8] <= 8'd0;
  wait_cycles(2);
  if (deficit_of(0) <= 0 || deficit_of(0) >= FAULT_QUANTUM) begin
    $error("weight 0: deficit of channel 0 is %0d, not inside one quantum, case did not form",
           deficit_of(0));
    errors++;
  end
  fault_desc_frame("weight 0 inside a quantum", 0);
  weight[0*8+:8] <= 8'd1;
  wait_cycles(2);
endtask

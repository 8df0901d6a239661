// =============================================================================
// jk_sched_fault_cases.svh
// Record write failure outside a suspension
// =============================================================================

// Included last in the body of tb_jk_sched, so that the processes above keep
// their random streams.

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// The failing slice would decode for this long if its gang were not stopped
localparam int FAULT_LONG = 20000;
localparam int FAULT_WRITE_AT = 300;
// Retire bound of the interface specification, from the failing response
localparam int FAULT_RETIRE_BOUND = 2000;

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
task automatic fault_cases();
  Frame   f;
  int     count;
  longint limit;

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
endtask

// =============================================================================
// tb_jk_pe_slot_ring.sv
// Unit testbench of the token slot ring
// =============================================================================

module tb_jk_pe_slot_ring;

  localparam longint RunCycles = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int lane_errors[2];
  int lane_pops  [2];
  int lane_trims [2];
  int lane_fulls [2];
  bit run = 1'b0;

  // Four slots as in the partitions, and eight to cover the widths
  tb_jk_pe_slot_ring_lane #(
      .SLOT_W(2),
      .SEED  (32'h5107_0002)
  ) u_four (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(lane_errors[0]),
      .pops  (lane_pops[0]),
      .trims (lane_trims[0]),
      .fulls (lane_fulls[0])
  );

  tb_jk_pe_slot_ring_lane #(
      .SLOT_W(3),
      .SEED  (32'h5107_0003)
  ) u_eight (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(lane_errors[1]),
      .pops  (lane_pops[1]),
      .trims (lane_trims[1]),
      .fulls (lane_fulls[1])
  );

  int failures = 0;

  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
    repeat (RunCycles) @(posedge clk);
    @(negedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    for (int i = 0; i < 2; i++) begin
      failures += lane_errors[i];
      // Every kind of event must have been seen often
      if (lane_pops[i] < 5000 || lane_trims[i] < 200 || lane_fulls[i] < 1000) begin
        $error("tb_jk_pe_slot_ring: lane %0d saw %0d pops, %0d trims, %0d full cycles", i,
               lane_pops[i], lane_trims[i], lane_fulls[i]);
        failures++;
      end
    end
    $display("tb_jk_pe_slot_ring: pops %0d %0d, trims %0d %0d in %0d cycles", lane_pops[0],
             lane_pops[1], lane_trims[0], lane_trims[1], cycle);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_jk_pe_slot_ring: %0d failures", failures);
    end
    $finish;
  end

endmodule

// =============================================================================
// One ring with its driver and scoreboard
// =============================================================================
module tb_jk_pe_slot_ring_lane #(
    parameter int          SLOT_W = 2,
    parameter logic [31:0] SEED   = 32'h1
) (
    input  logic clk,
    input  logic rst_n,
    input  bit   run,
    output int   errors,
    output int   pops,
    output int   trims,
    output int   fulls
);

  localparam int SlotCount = 1 << SLOT_W;

  logic                 slice_start = 1'b0;
  logic                 halted = 1'b0;
  logic                 allocate = 1'b0;
  logic [SlotCount-1:0] slot_complete = '0;
  logic [   SLOT_W-1:0] slot_head;
  logic [   SLOT_W-1:0] slot_tail;
  logic [     SLOT_W:0] slot_count;
  logic                 head_valid;
  logic                 head_ready = 1'b0;

  jk_pe_slot_ring #(
      .SLOT_W(SLOT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_start  (slice_start),
      .halted       (halted),
      .allocate     (allocate),
      .slot_complete(slot_complete),
      .slot_head    (slot_head),
      .slot_tail    (slot_tail),
      .slot_count   (slot_count),
      .head_valid   (head_valid),
      .head_ready   (head_ready)
  );

  logic [31:0] random_state = SEED;
  function automatic int unsigned next_random();
    logic [31:0] x;
    x = random_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    random_state = x;
    return x;
  endfunction

  // Model: the slots in order from the head, and the head itself
  int   model_slots           [$];
  int   model_head = 0;
  bit   allocate_done = 1'b0;
  logic fill_valid = 1'b0;
  int   fill_slot = 0;
  int   allocate_percent = 60;
  int   ready_percent = 50;
  int   halt_left = 0;

  initial begin
    errors = 0;
    pops   = 0;
    trims  = 0;
    fulls  = 0;
  end

  function automatic bit model_valid();
    return (model_slots.size() != 0) && slot_complete[model_slots[0]];
  endfunction

  function automatic bit model_trim();
    if (!halted) return 1'b0;
    foreach (model_slots[i]) if (!slot_complete[model_slots[i]]) return 1'b1;
    return 1'b0;
  endfunction

  // Advance the model by the cycle just ended, check the ring, then drive
  // the next cycle. Inputs change only here, so every rising edge sees the
  // values the model used, and the completion flags change after the check
  // because the head's flag reaches the ring without a register.
  always @(negedge clk) begin
    int next_slot;
    bit pop;
    bit trim;
    if (!rst_n || slice_start) begin
      model_slots.delete();
      model_head = 0;
    end else begin
      pop       = model_valid() && head_ready;
      trim      = model_trim();
      next_slot = (model_head + model_slots.size()) % SlotCount;
      if (pop) begin
        void'(model_slots.pop_front());
        model_head = (model_head + 1) % SlotCount;
        pops++;
      end
      if (trim) begin
        void'(model_slots.pop_back());
        trims++;
      end
      if (allocate) model_slots.push_back(next_slot);
    end
    if (model_slots.size() == SlotCount) fulls++;

    // Check
    if (rst_n) begin
      if (int'(slot_head) != model_head || int'(slot_count) != model_slots.size() ||
          int'(slot_tail) != (model_head + model_slots.size()) % SlotCount ||
          head_valid !== model_valid()) begin
        $error(
            "tb_jk_pe_slot_ring: %0d slots: head %0d tail %0d count %0d valid %b, expected %0d %0d %0d %b",
            SlotCount, slot_head, slot_tail, slot_count, head_valid, model_head,
            (model_head + model_slots.size()) % SlotCount, model_slots.size(), model_valid());
        errors++;
      end
    end

    // Slot payloads of the partition, written as its registers would be
    if (rst_n && !slice_start) begin
      if (allocate) slot_complete[next_slot] = (next_random() % 100) < 40;
      if (fill_valid) slot_complete[fill_slot] = 1'b1;
    end

    // Drive: halts last a few cycles and end in a new slice
    slice_start = 1'b0;
    if (halt_left > 0) begin
      halt_left--;
      if (halt_left == 0) begin
        halted      = 1'b0;
        slice_start = 1'b1;
      end
    end else if (run && (next_random() % 400 == 0)) begin
      halted    = 1'b1;
      halt_left = 2 + int'(next_random() % 8);
    end
    allocate = run && !halted && !slice_start && (model_slots.size() < SlotCount) &&
        ((next_random() % 100) < allocate_percent);
    head_ready = run && ((next_random() % 100) < ready_percent);
    fill_valid = 1'b0;
    if (run && model_slots.size() != 0 && (next_random() % 100) < 30) begin
      fill_slot  = model_slots[next_random()%model_slots.size()];
      fill_valid = 1'b1;
    end
    // Random phases of slow and fast traffic
    if (next_random() % 300 == 0) begin
      allocate_percent = 10 + int'(next_random() % 91);
      ready_percent    = 10 + int'(next_random() % 91);
    end
  end

endmodule

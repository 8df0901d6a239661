// =============================================================================
// jk_sched_checker.sv
// Assertions on the scheduler's handshakes and invariants
// =============================================================================

`include "jk_defs.vh"

module jk_sched_checker #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter DEFICIT_W    = `JK_DEFICIT_W
) (
    input wire clk,
    input wire unit_rst_n,

    input wire                               m_read_valid,
    input wire                               m_read_ready,
    input wire [                       39:0] m_read_address,
    input wire                               m_read_beats,
    input wire [                        3:0] m_read_channel,
    input wire                               completion_valid,
    input wire                               completion_ready,
    input wire [                        3:0] completion_channel,
    input wire [                       31:0] completion_offset,
    input wire [                      511:0] completion_data,
    input wire                               completion_done,
    input wire [            NUM_ENGINES-1:0] start_valid,
    input wire [            NUM_ENGINES-1:0] engine_owned,
    input wire [          NUM_ENGINES*3-1:0] engine_gang_base,
    input wire [          NUM_ENGINES*2-1:0] engine_gang_size_log2,
    input wire [NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask,
    input wire [            NUM_ENGINES-1:0] region_valid,
    input wire                               visible_valid,
    input wire                               stop_valid,

    // Sharing
    input wire                              run,
    input wire [          NUM_CHANNELS-1:0] channel_enable,
    input wire                              reserve_valid,
    input wire [                       3:0] reserve_channel,
    input wire [                       7:0] reserve_mask,
    input wire                              slot_allocate,
    input wire                              slot_allocate_desc,
    input wire [                       3:0] slot_allocate_channel,
    input wire [                       2:0] slot_allocate_base,
    input wire [                       1:0] slot_allocate_slices_log2,
    input wire [                      31:0] slot_allocate_end,
    input wire [NUM_CHANNELS*DEFICIT_W-1:0] deficit,
    input wire [          NUM_CHANNELS-1:0] deficit_positive,
    input wire [          NUM_CHANNELS-1:0] deficit_over_quantum,
    input wire [          NUM_CHANNELS-1:0] backlogged,
    input wire [        NUM_CHANNELS*8-1:0] weight,
    input wire                              desc_take_valid,
    input wire [                       3:0] desc_take_channel,
    input wire [       NUM_CHANNELS*10-1:0] desc_amount,
    input wire [             DEFICIT_W-1:0] move_left,
    input wire [                      15:0] move_refund,
    input wire [                      16:0] move_charge,

    // Output rings
    input wire [   NUM_CHANNELS*32-1:0] out_consumer,
    input wire [`JK_MAX_CHANNELS*5-1:0] ring_size_log2,

    // Admission of the reservation holder
    input wire        holder_ready,
    input wire [ 1:0] holder_size,
    input wire        holder_enable,
    input wire        holder_stopped,
    input wire        holder_head_ready,
    input wire        holder_ring_blocked,
    input wire [31:0] holder_allocation,
    input wire [31:0] holder_consumer,
    input wire [31:0] holder_total,
    input wire [ 4:0] holder_ring_log2,
    input wire        holder_resumable,
    input wire        resume_place,

    // Suspension requests and answers
    input wire [  NUM_ENGINES-1:0] suspend_request,
    input wire [  NUM_ENGINES-1:0] suspend_group_valid,
    input wire [NUM_ENGINES*8-1:0] suspend_group,
    input wire [NUM_ENGINES*35-1:0] remaining_bits,
    input wire [  NUM_ENGINES-1:0] suspend_answer_valid,
    input wire [  NUM_ENGINES-1:0] suspend_answer_take
);

  // Checks run once the unit's own reset has been seen, because the unit's
  // reset copy powers up unknown
  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!unit_rst_n) reset_seen_reg <= 1'b1;
  end

  // Disables read this reset as sampled at the edge. A simulator that
  // reads the live net there already sees the unit's reset copy released
  // while the unit's outputs still hold their values from before the reset.
  wire rst_n = unit_rst_n && reset_seen_reg;
  default disable iff (!$sampled(rst_n));

  localparam QUANTUM = 512;
  // A grant, a step of a takeover's moved idle charge and a cycle's charges
  localparam STEP_MAX = 255 * QUANTUM + 65535 + 16 + QUANTUM;
  // Cycles from a free reserved block to the head's commit: an admission
  // under way, the cycle after it and the head's own pick
  localparam START_LIMIT = 16;

  // Descriptor reads
  property request_held;
    @(posedge clk) m_read_valid && !m_read_ready |=> m_read_valid;
  endproperty
  property request_stable;
    @(posedge clk) m_read_valid && !m_read_ready |=> $stable(
        {m_read_address, m_read_beats, m_read_channel}
    );
  endproperty
  assert property (request_held)
  else $error("descriptor read dropped before ready");
  assert property (request_stable)
  else $error("descriptor read changed before ready");
  assert property (@(posedge clk) m_read_valid |-> m_read_address[4:0] == 5'd0)
  else $error("descriptor read not 32-byte aligned");

  // Completion entries
  property completion_held;
    @(posedge clk) completion_valid && !completion_ready |=> completion_valid;
  endproperty
  property completion_stable;
    @(posedge clk) completion_valid && !completion_ready |=> $stable(
        {completion_channel, completion_offset, completion_data}
    );
  endproperty
  assert property (completion_held)
  else $error("completion entry dropped before ready");
  assert property (completion_stable)
  else $error("completion entry changed before ready");
  assert property (@(posedge clk)
      completion_valid |-> completion_offset[5:0] == 6'd0)
  else $error("completion entry not 64-byte aligned");

  // Owner table
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_engine
      wire [2:0] base = engine_gang_base[e*3+:3];
      wire [1:0] size = engine_gang_size_log2[e*2+:2];
      // A gang is aligned to its size and contains the engine
      assert property (@(posedge clk)
          engine_owned[e] |-> ((base & ((3'd1 << size) - 3'd1)) == 3'd0) &&
          (e >= base) && (e < base + (1 << size)))
      else $error("engine %0d owned by a misaligned gang", e);
      // Every engine of a gang agrees on it, so no engine is in two gangs
      assert property (@(posedge clk)
          engine_owned[e] |-> engine_owned[base] && engine_gang_base[base*3+:3] == base &&
          engine_gang_size_log2[base*2+:2] == size)
      else $error("engine %0d disagrees with its gang base", e);
      // Gang routes hold while the engine is owned. A reset of one edge is
      // already past when the next edge reads the table from before it, so
      // that edge checks the empty table of the reset instead.
      assert property (@(posedge clk) engine_owned[e] && $past(
          engine_owned[e]
      ) && $past(
          rst_n
      ) |-> $stable(
          engine_gang_base[e*3+:3]
      ) && $stable(
          engine_gang_size_log2[e*2+:2]
      ))
      else $error("gang of engine %0d changed while owned", e);
      assert property (@(posedge clk)
          !$past(rst_n) |-> !engine_owned[e] && base == 3'd0 && size == 2'd0)
      else
        $error(
            "engine %0d after a reset: owned %b, gang at %0d of 2^%0d",
            e,
            $sampled(engine_owned[e]),
            $sampled(base),
            $sampled(size)
        );
      // Engines start only when owned, together with their record region
      assert property (@(posedge clk) start_valid[e] |-> engine_owned[e])
      else $error("engine %0d started while free", e);
      assert property (@(posedge clk) start_valid[e] == region_valid[e])
      else $error("engine %0d start and region out of step", e);
      assert property (@(posedge clk)
          start_valid[e] |-> start_gang_mask[e*NUM_ENGINES+:NUM_ENGINES] == (start_valid & engine_owned))
      else $error("engine %0d started apart from its gang", e);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Gang blocks and reservation, shared with the formal proofs
  // ---------------------------------------------------------------------------
  // Same expressions as the proof harness, so a simulation failure and a
  // proof failure point at the same rule
  `include "jk_sched_reference.svh"

  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_formal_engine
      formal_gang_whole :
      assert property (@(posedge clk) rule_gang_whole[e])
      else $error("engine %0d is in a gang that is not whole", e);
    end
  endgenerate

  formal_placed_on_free :
  assert property (@(posedge clk) rule_placed_on_free)
  else $error("frame of channel %0d placed on owned engines", slot_allocate_channel);

  // One aligned block below NUM_ENGINES held by a channel below
  // NUM_CHANNELS, present exactly while reserved
  assert property (@(posedge clk) reserve_valid == (reserve_mask != 8'd0))
  else $error("reservation mask and valid disagree");
  formal_reserve_holder :
  assert property (@(posedge clk) rule_reserve_block)
  else
    $error(
        "reservation %b of channel %0d is not one aligned block of engines",
        reserve_mask,
        reserve_channel
    );

  formal_reserve_single :
  assert property (@(posedge clk) rule_reserve_single)
  else $error("reservation replaced while it stands");

  // No other frame is placed on a reserved engine
  assert property (@(posedge clk) rule_reserve_kept)
  else
    $error(
        "frame of channel %0d placed on reserved engines %b", slot_allocate_channel, reserve_mask
    );

  formal_reserve_progress :
  assert property (@(posedge clk) rule_reserve_progress)
  else $error("reserved head of channel %0d waits on a free block", reserve_channel);

  // ---------------------------------------------------------------------------
  // Reserved head's start
  // ---------------------------------------------------------------------------
  // Only the holder's frame placed on engines ends the wait, as in the
  // reference count. A DESC frame uses no engine, so its take leaves the
  // count running.
  wire holder_placed = reference_holder_placed;

  // The head starts once the engines busy on its block at the reservation
  // have all been freed
  reg [7:0] waiting_reg;
  reg [7:0] wait_count_reg;
  reg reserve_valid_last;
  reg [3:0] reserve_channel_last;
  always @(posedge clk) begin
    reserve_valid_last   <= rst_n && reserve_valid;
    reserve_channel_last <= reserve_channel;
    if (!rst_n || !reserve_valid || holder_placed) begin
      waiting_reg <= 8'd0;
      wait_count_reg <= 8'd0;
    end else if (!reserve_valid_last || reserve_channel != reserve_channel_last) begin
      waiting_reg <= reserve_mask & reference_owned;
      wait_count_reg <= 8'd0;
    end else begin
      waiting_reg <= waiting_reg & reference_owned;
      if ((waiting_reg & reference_owned) == 8'd0 && run && wait_count_reg != 8'hFF) begin
        wait_count_reg <= wait_count_reg + 8'd1;
      end
    end
  end
  assert property (@(posedge clk) wait_count_reg <= START_LIMIT)
  else $error("reserved head of channel %0d waits on a free block", reserve_channel);

  // A reservation ends only when its head is placed or its holder can't
  // start for a reason other than engines, and then in the next cycle
  formal_reserve_release :
  assert property (@(posedge clk) rule_reserve_release)
  else $error("reservation of channel %0d dropped", reserve_channel_last);
  formal_reserve_drop :
  assert property (@(posedge clk) rule_reserve_drop)
  else $error("reservation of channel %0d kept by a holder that can't start", reserve_channel);
  formal_reserve_release_bound :
  assert property (@(posedge clk) rule_reserve_release_bound)
  else $error("reservation of channel %0d outlives its holder's cause", reserve_channel);

  // A DESC take shows in the cycle after its admission
  reg desc_allocate_last;
  reg [3:0] desc_allocate_channel_last;
  always @(posedge clk) begin
    desc_allocate_last <= rst_n && slot_allocate && slot_allocate_desc;
    desc_allocate_channel_last <= slot_allocate_channel;
  end
  assert property (@(posedge clk)
      desc_take_valid == desc_allocate_last &&
      (!desc_take_valid || desc_take_channel == desc_allocate_channel_last))
  else $error("DESC take of channel %0d out of step with its admission", desc_take_channel);

  // Output-ring credit
  wire [31:0] allocate_consumer = out_consumer[slot_allocate_channel*32+:32];
  wire [ 4:0] allocate_ring_log2 = ring_size_log2[slot_allocate_channel*5+:5];
  wire [31:0] allocate_used = slot_allocate_end - allocate_consumer;
  assert property (@(posedge clk)
      slot_allocate |-> {1'b0, allocate_used} <= (33'd1 << allocate_ring_log2))
  else
    $error(
        "frame of channel %0d reserves to %h, past consumer %h and ring of 2^%0d bytes",
        slot_allocate_channel,
        slot_allocate_end,
        allocate_consumer,
        allocate_ring_log2
    );

  // ---------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------
  reg [NUM_CHANNELS*DEFICIT_W-1:0] deficit_last;
  reg [        NUM_CHANNELS*8-1:0] weight_last;
  reg                              deficit_last_valid;
  always @(posedge clk) begin
    deficit_last_valid <= rst_n;
    deficit_last <= deficit;
    weight_last <= weight;
  end

  // DESC charge of a take: one quantum, less only where the deficit of the
  // take's cycle is within a quantum of -(WEIGHT x 512)
  function automatic [9:0] desc_expected(input logic signed [DEFICIT_W-1:0] value,
                                         input logic [7:0] channel_weight);
    logic signed [DEFICIT_W+1:0] room;
    room = value + signed'({1'b0, channel_weight}) * QUANTUM;
    if (room >= QUANTUM) return 10'(QUANTUM);
    if (room <= 0) return 10'd0;
    return 10'(room);
  endfunction

  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  genvar c;
  genvar m_gen;
  generate
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin : gen_channel
      wire signed [DEFICIT_W-1:0] value = deficit[c*DEFICIT_W+:DEFICIT_W];
      wire signed [DEFICIT_W-1:0] value_last = deficit_last[c*DEFICIT_W+:DEFICIT_W];
      wire signed [DEFICIT_W+1:0] step = {{2{value[DEFICIT_W-1]}}, value} -
          {{2{value_last[DEFICIT_W-1]}}, value_last};
      // Saturation: a step never wraps round the range, and only the cap of
      // an idle channel takes away more than one cycle's charge
      assert property (@(posedge clk) disable iff (!$sampled(rst_n) || !$sampled(deficit_last_valid))
          step <= STEP_MAX && (step >= -STEP_MAX || value <= QUANTUM))
      else $error("deficit of channel %0d jumped from %0d to %0d", c, value_last, value);
      // DESC charges stop at -(WEIGHT x 512), and the counter's own floor
      // is never reached
      wire [9:0] amount = desc_amount[c*10+:10];
      wire signed [DEFICIT_W+1:0] desc_floor = -(signed'({1'b0, weight_last[c*8+:8]}) * QUANTUM);
      assert property (@(posedge clk) disable iff (!$sampled(rst_n) || !$sampled(deficit_last_valid))
          desc_take_valid && desc_take_channel == c |->
          amount == desc_expected(value_last, weight_last[c*8+:8]) &&
          (amount == 10'd0 || value_last - signed'({1'b0, amount}) >= desc_floor))
      else $error("DESC charge of channel %0d was %0d at deficit %0d", c, amount, value_last);
      assert property (@(posedge clk) value != DEFICIT_FLOOR)
      else $error("deficit of channel %0d reached the floor of its range", c);
      // Flags registered with the deficit, which the selection and the cap read
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          deficit_positive[c] == (value > 0) && deficit_over_quantum[c] == (value > QUANTUM))
      else
        $error("deficit flags of channel %0d are %b (positive) and %b (over a quantum) at %0d",
               c, deficit_positive[c], deficit_over_quantum[c], value);
      // A channel without backlog keeps at most one quantum. The two edges
      // after a reset read backlog from before it, and the first of them
      // checks the reset values instead.
      assert property (@(posedge clk) !backlogged[c] && $past(
          !backlogged[c]
      ) && $past(
          !backlogged[c], 2
      ) && $past(
          rst_n, 1
      ) && $past(
          rst_n, 2
      ) |-> value <= QUANTUM)
      else $error("deficit of idle channel %0d is %0d", c, value);
      assert property (@(posedge clk) !$past(rst_n) |-> value == 0 && !backlogged[c])
      else
        $error("deficit of channel %0d is %0d after a reset, backlog %b", c, $sampled(value),
               $sampled(backlogged[c]));
    end
  endgenerate

  // Takeover move step, registered with the amount left: at most 65,535
  // refunded to the old holder and the same charged to the taker
  wire [15:0] move_step_expected = (|move_left[DEFICIT_W-1:16]) ? 16'hffff : move_left[15:0];
  assert property (@(posedge clk)
      move_refund == move_step_expected && move_charge == 17'(-{1'b0, move_step_expected}))
  else $error("move step %0d, charge %0d, with %0d engine-cycles left", move_refund,
              $signed(move_charge), move_left);

  // ---------------------------------------------------------------------------
  // Suspension requests
  // ---------------------------------------------------------------------------
  // Remaining declared bits of each gang, against the rule's 60,000 per
  // engine, over the four cycles up to a request
  reg [NUM_ENGINES-1:0] bits_enough;
  reg [NUM_ENGINES-1:0] bits_enough_reg[1:4];
  reg [NUM_ENGINES-1:0] lapsed_reg;
  reg [37:0] gang_bits;
  integer b;
  integer m;
  always @(*) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      gang_bits = 38'd0;
      for (m = 0; m < NUM_ENGINES; m = m + 1) begin
        if (m >= b && m < b + (1 << engine_gang_size_log2[b*2+:2])) begin
          gang_bits = gang_bits + {3'd0, remaining_bits[m*35+:35]};
        end
      end
      bits_enough[b] = gang_bits > reference_bits_needed(engine_gang_size_log2[b*2+:2]);
    end
  end
  // Cleared with the unit, so that a request after a reset is matched only
  // with bits counted after it
  always @(posedge clk) begin
    if (!rst_n) begin
      for (m = 1; m <= 4; m = m + 1) bits_enough_reg[m] <= {NUM_ENGINES{1'b0}};
    end else begin
      bits_enough_reg[1] <= bits_enough;
      for (m = 2; m <= 4; m = m + 1) bits_enough_reg[m] <= bits_enough_reg[m-1];
    end
  end

  // A lapsed request is not made again for the same frame
  always @(posedge clk) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      if (!rst_n || start_valid[b]) begin
        lapsed_reg[b] <= 1'b0;
      end else if (suspend_answer_valid[b] && !suspend_answer_take[b]) begin
        lapsed_reg[b] <= 1'b1;
      end
    end
  end

  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_suspend
      // Requests go to the first engine of a gang only
      assert property (@(posedge clk)
          suspend_request[e] |-> engine_owned[e] && engine_gang_base[e*3+:3] == e)
      else $error("suspension requested of engine %0d, not the first of a gang", e);
      assert property (@(posedge clk) suspend_request[e] |=> !suspend_request[e])
      else $error("suspension request to engine %0d held", e);
      assert property (@(posedge clk)
          suspend_request[e] |-> bits_enough_reg[1][e] || bits_enough_reg[2][e] ||
          bits_enough_reg[3][e] || bits_enough_reg[4][e])
      else $error("suspension of the gang at engine %0d requested with too few bits left", e);
      assert property (@(posedge clk) suspend_request[e] |-> !lapsed_reg[e])
      else $error("suspension of the gang at engine %0d requested again after a lapse", e);

      // The target group reaches every engine of the gang together
      for (m_gen = 0; m_gen < NUM_ENGINES; m_gen = m_gen + 1) begin : gen_member
        assert property (@(posedge clk)
            suspend_group_valid[e] && engine_owned[m_gen] &&
            engine_gang_base[m_gen*3+:3] == engine_gang_base[e*3+:3] |->
            suspend_group_valid[m_gen] && suspend_group[m_gen*8+:8] == suspend_group[e*8+:8])
        else $error("target group given to engine %0d apart from engine %0d", e, m_gen);
      end
    end
  endgenerate

  wire unused = &{1'b0, completion_done, visible_valid, stop_valid};

endmodule

bind jk_sched jk_sched_checker #(
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk                      (clk),
    .unit_rst_n               (rst_n),
    .m_read_valid             (m_read_valid),
    .m_read_ready             (m_read_ready),
    .m_read_address           (m_read_address),
    .m_read_beats             (m_read_beats),
    .m_read_channel           (m_read_channel),
    .completion_valid         (completion_valid),
    .completion_ready         (completion_ready),
    .completion_channel       (completion_channel),
    .completion_offset        (completion_offset),
    .completion_data          (completion_data),
    .completion_done          (completion_done),
    .start_valid              (start_valid),
    .engine_owned             (engine_owned),
    .engine_gang_base         (engine_gang_base),
    .engine_gang_size_log2    (engine_gang_size_log2),
    .start_gang_mask          (start_gang_mask),
    .region_valid             (region_valid),
    .visible_valid            (visible_valid),
    .stop_valid               (stop_valid),
    .run                      (run),
    .channel_enable           (channel_enable),
    .reserve_valid            (reserve_valid),
    .reserve_channel          (reserve_channel),
    .reserve_mask             (reserve_mask),
    .slot_allocate            (slot_allocate),
    .slot_allocate_desc       (slot_allocate_desc),
    .slot_allocate_channel    (slot_allocate_channel),
    .slot_allocate_base       (slot_allocate_base),
    .slot_allocate_slices_log2(slot_allocate_slices_log2),
    .slot_allocate_end        (slot_allocate_end),
    .deficit                  (deficit),
    .deficit_positive         (deficit_positive),
    .deficit_over_quantum     (share.over_quantum_reg),
    .backlogged               (backlogged),
    .weight                   (weight),
    .desc_take_valid          (desc_take_valid),
    .desc_take_channel        (desc_take_channel),
    .desc_amount              (share.desc_amount_reg),
    .move_left                (share.move_left_reg),
    .move_refund              (share.move_refund_reg),
    .move_charge              (share.move_charge_reg),
    .out_consumer             (out_consumer),
    .ring_size_log2           (ring_size_log2),
    .holder_ready             (admit.channel_ready[reserve_channel]),
    .holder_size              (admit.own_slices_log2[reserve_channel*2+:2]),
    .holder_enable            (channel_enable[reserve_channel]),
    .holder_stopped           (channel_stopped[reserve_channel]),
    .holder_head_ready        (head_ready[reserve_channel]),
    .holder_ring_blocked      (ring_blocked[reserve_channel]),
    .holder_allocation        (admit.commit.allocation_reg[reserve_channel]),
    .holder_consumer          (out_consumer[reserve_channel*32+:32]),
    .holder_total             (head_total[reserve_channel*32+:32]),
    .holder_ring_log2         (ring_size_log2[reserve_channel*5+:5]),
    .holder_resumable         (channel_resumable[reserve_channel]),
    .resume_place             (resume_fire),
    .suspend_request          (suspend_request),
    .suspend_group_valid      (suspend_group_valid),
    .suspend_group            (suspend_group),
    .remaining_bits           (remaining_bits),
    .suspend_answer_valid     (suspend_answer_valid),
    .suspend_answer_take      (suspend_answer_take)
);

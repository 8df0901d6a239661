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
    input wire rst_n,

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
    input wire [NUM_CHANNELS*DEFICIT_W-1:0] deficit,
    input wire [          NUM_CHANNELS-1:0] backlogged,

    // Admission of the reservation holder
    input wire       holder_ready,
    input wire [1:0] holder_size
);

  localparam QUANTUM = 512;
  // A grant, a step of a takeover's moved idle charge and a cycle's charges
  localparam STEP_MAX = 255 * QUANTUM + 65535 + 16 + QUANTUM;
  // Cycles from a free reserved block to the head's commit: an admission
  // under way, the cycle after it and the head's own pick
  localparam START_LIMIT = 16;

  // Descriptor reads
  property request_held;
    @(posedge clk) disable iff (!rst_n) m_read_valid && !m_read_ready |=> m_read_valid;
  endproperty
  property request_stable;
    @(posedge clk) disable iff (!rst_n) m_read_valid && !m_read_ready |=> $stable(
        {m_read_address, m_read_beats, m_read_channel}
    );
  endproperty
  assert property (request_held)
  else $error("descriptor read dropped before ready");
  assert property (request_stable)
  else $error("descriptor read changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n) m_read_valid |-> m_read_address[4:0] == 5'd0)
  else $error("descriptor read not 32-byte aligned");

  // Completion entries
  property completion_held;
    @(posedge clk) disable iff (!rst_n) completion_valid && !completion_ready |=> completion_valid;
  endproperty
  property completion_stable;
    @(posedge clk) disable iff (!rst_n) completion_valid && !completion_ready |=> $stable(
        {completion_channel, completion_offset, completion_data}
    );
  endproperty
  assert property (completion_held)
  else $error("completion entry dropped before ready");
  assert property (completion_stable)
  else $error("completion entry changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      completion_valid |-> completion_offset[5:0] == 6'd0)
  else $error("completion entry not 64-byte aligned");

  // Owner table
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_engine
      wire [2:0] base = engine_gang_base[e*3+:3];
      wire [1:0] size = engine_gang_size_log2[e*2+:2];
      // A gang is aligned to its size and contains the engine
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_owned[e] |-> ((base & ((3'd1 << size) - 3'd1)) == 3'd0) &&
          (e >= base) && (e < base + (1 << size)))
      else $error("engine %0d owned by a misaligned gang", e);
      // Every engine of a gang agrees on it, so no engine is in two gangs
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_owned[e] |-> engine_owned[base] && engine_gang_base[base*3+:3] == base &&
          engine_gang_size_log2[base*2+:2] == size)
      else $error("engine %0d disagrees with its gang base", e);
      // Gang routes hold while the engine is owned
      assert property (@(posedge clk) disable iff (!rst_n) engine_owned[e] && $past(
          engine_owned[e]
      ) |-> $stable(
          engine_gang_base[e*3+:3]
      ) && $stable(
          engine_gang_size_log2[e*2+:2]
      ))
      else $error("gang of engine %0d changed while owned", e);
      // Engines start only when owned, together with their record region
      assert property (@(posedge clk) disable iff (!rst_n) start_valid[e] |-> engine_owned[e])
      else $error("engine %0d started while free", e);
      assert property (@(posedge clk) disable iff (!rst_n) start_valid[e] == region_valid[e])
      else $error("engine %0d start and region out of step", e);
      assert property (@(posedge clk) disable iff (!rst_n)
          start_valid[e] |-> start_gang_mask[e*NUM_ENGINES+:NUM_ENGINES] == (start_valid & engine_owned))
      else $error("engine %0d started apart from its gang", e);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Head-of-line reservation
  // ---------------------------------------------------------------------------
  wire [7:0] placed_mask = ((8'd1 << (4'd1 << slot_allocate_slices_log2)) - 8'd1) <<
      slot_allocate_base;
  wire holder_placed = slot_allocate && reserve_valid && slot_allocate_channel == reserve_channel;

  function automatic bit aligned_block(input bit [7:0] mask);
    for (int size = 0; size < 4; size++) begin
      for (int base = 0; base < 8; base += (1 << size)) begin
        if (mask == 8'(((9'd1 << (1 << size)) - 9'd1) << base)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One aligned block below NUM_ENGINES, present exactly while reserved
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid == (reserve_mask != 8'd0))
  else $error("reservation mask and valid disagree");
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> aligned_block(
      reserve_mask
  ) && (reserve_mask >> NUM_ENGINES) == 8'd0)
  else $error("reservation %b is not one aligned block of engines", reserve_mask);

  // No other frame is placed on a reserved engine
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_allocate && !slot_allocate_desc && !holder_placed |-> (placed_mask & reserve_mask) == 8'd0)
  else
    $error(
        "frame of channel %0d placed on reserved engines %b", slot_allocate_channel, reserve_mask
    );

  // The head starts once the engines busy on its block at the reservation
  // have all been freed
  reg  [7:0] waiting_reg;
  reg  [7:0] wait_count_reg;
  reg        reserve_valid_last;
  reg  [3:0] reserve_channel_last;
  wire [7:0] owned_wide = 8'(engine_owned);
  always @(posedge clk) begin
    reserve_valid_last   <= rst_n && reserve_valid;
    reserve_channel_last <= reserve_channel;
    if (!rst_n || !reserve_valid || holder_placed) begin
      waiting_reg <= 8'd0;
      wait_count_reg <= 8'd0;
    end else if (!reserve_valid_last || reserve_channel != reserve_channel_last) begin
      waiting_reg <= reserve_mask & owned_wide;
      wait_count_reg <= 8'd0;
    end else begin
      waiting_reg <= waiting_reg & owned_wide;
      if ((waiting_reg & owned_wide) == 8'd0 && run && wait_count_reg != 8'hFF) begin
        wait_count_reg <= wait_count_reg + 8'd1;
      end
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n) wait_count_reg <= START_LIMIT)
  else $error("reserved head of channel %0d waits on a free block", reserve_channel);

  // A reservation ends only when its head is placed or its channel is disabled
  reg holder_enabled;
  always @(*) begin
    holder_enabled = 1'b0;
    for (int i = 0; i < NUM_CHANNELS; i++) begin
      if (reserve_channel == 4'(i)) holder_enabled = channel_enable[i];
    end
  end
  reg holder_placed_last;
  reg holder_enabled_last;
  always @(posedge clk) begin
    holder_placed_last  <= holder_placed;
    holder_enabled_last <= holder_enabled;
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid_last && !reserve_valid |-> holder_placed_last || !holder_enabled_last)
  else $error("reservation of channel %0d dropped", reserve_channel_last);

  // ---------------------------------------------------------------------------
  // Properties shared with the formal proofs
  // ---------------------------------------------------------------------------
  // Same expressions as the proof harness, so a simulation failure and a
  // proof failure point at the same rule
  localparam FORMAL_START_LIMIT = 16;

  function automatic [7:0] gang_block(input [2:0] base, input [1:0] size_log2);
    gang_block = 8'(((9'd1 << (4'd1 << size_log2)) - 9'd1) << base);
  endfunction

  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_formal_engine
      wire [2:0] base = engine_gang_base[e*3+:3];
      wire [1:0] size = engine_gang_size_log2[e*2+:2];
      wire [7:0] block = gang_block(base, size);
      reg        block_whole;
      always @(*) begin
        block_whole = (block >> NUM_ENGINES) == 8'd0;
        for (int j = 0; j < NUM_ENGINES; j++) begin
          if (block[j] && (!engine_owned[j] || engine_gang_base[j*3+:3] != base ||
                           engine_gang_size_log2[j*2+:2] != size)) begin
            block_whole = 1'b0;
          end
        end
      end
      formal_gang_whole :
      assert property (@(posedge clk) disable iff (!rst_n) engine_owned[e] |-> block_whole)
      else $error("engine %0d is in a gang that is not whole", e);
    end
  endgenerate

  formal_placed_on_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_allocate && !slot_allocate_desc |-> (placed_mask & owned_wide) == 8'd0 &&
      (placed_mask >> NUM_ENGINES) == 8'd0)
  else $error("frame of channel %0d placed on owned engines", slot_allocate_channel);

  formal_reserve_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> reserve_channel < NUM_CHANNELS)
  else $error("reservation held by channel %0d", reserve_channel);

  formal_reserve_single :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid && $past(
      reserve_valid
  ) |-> ($stable(
      reserve_channel
  ) && $stable(
      reserve_mask
  )) || (!$stable(
      reserve_channel
  ) && $countones(
      reserve_mask
  ) > $countones(
      $past(reserve_mask)
  )))
  else $error("reservation replaced while it stands");

  // A free aligned block of the holder's size below NUM_ENGINES
  reg       holder_fits;
  reg [7:0] holder_block;
  always @(*) begin
    holder_fits = 1'b0;
    for (int base = 0; base < NUM_ENGINES; base++) begin
      holder_block = gang_block(3'(base), holder_size);
      if ((base & ((1 << holder_size) - 1)) == 0 && (holder_block >> NUM_ENGINES) == 8'd0 &&
          (holder_block & owned_wide) == 8'd0) begin
        holder_fits = 1'b1;
      end
    end
  end

  // Consecutive cycles in which the holder may be admitted and an aligned
  // block of its size is free
  reg [4:0] formal_free_wait_reg;
  always @(posedge clk) begin
    if (!rst_n || !reserve_valid || holder_placed || !holder_ready || !holder_fits) begin
      formal_free_wait_reg <= 5'd0;
    end else if (formal_free_wait_reg != 5'd31) begin
      formal_free_wait_reg <= formal_free_wait_reg + 5'd1;
    end
  end
  formal_reserve_progress :
  assert property (@(posedge clk) disable iff (!rst_n) formal_free_wait_reg <= FORMAL_START_LIMIT)
  else $error("reserved head of channel %0d waits on a free block", reserve_channel);

  // ---------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------
  reg [NUM_CHANNELS*DEFICIT_W-1:0] deficit_last;
  reg                              deficit_last_valid;
  always @(posedge clk) begin
    deficit_last_valid <= rst_n;
    deficit_last <= deficit;
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin : gen_channel
      wire signed [DEFICIT_W-1:0] value = deficit[c*DEFICIT_W+:DEFICIT_W];
      wire signed [DEFICIT_W-1:0] value_last = deficit_last[c*DEFICIT_W+:DEFICIT_W];
      wire signed [DEFICIT_W+1:0] step = {{2{value[DEFICIT_W-1]}}, value} -
          {{2{value_last[DEFICIT_W-1]}}, value_last};
      // Saturation: a step never wraps round the range, and only the cap of
      // an idle channel takes away more than one cycle's charge
      assert property (@(posedge clk) disable iff (!rst_n || !deficit_last_valid)
          step <= STEP_MAX && (step >= -STEP_MAX || value <= QUANTUM))
      else $error("deficit of channel %0d jumped from %0d to %0d", c, value_last, value);
      // A channel without backlog keeps at most one quantum
      assert property (@(posedge clk) disable iff (!rst_n) !backlogged[c] && $past(
          !backlogged[c]
      ) && $past(
          !backlogged[c], 2
      ) |-> value <= QUANTUM)
      else $error("deficit of idle channel %0d is %0d", c, value);
    end
  endgenerate

  wire unused = &{1'b0, completion_done, visible_valid, stop_valid};

endmodule

bind jk_sched jk_sched_checker #(
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk                      (clk),
    .rst_n                    (rst_n),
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
    .deficit                  (deficit),
    .backlogged               (backlogged),
    .holder_ready             (admit.channel_ready[reserve_channel]),
    .holder_size              (slot_slices_log2[reserve_channel*2+:2])
);

// =============================================================================
// jk_sched_reference.svh
// Gang blocks and reserved-head wait of the scheduler
// =============================================================================

// Included in the body of the scheduler checker and of the scheduler proof,
// so that simulation and the proofs check the same expressions. The
// including module declares NUM_ENGINES and NUM_CHANNELS and the owner table,
// reservation, frame placement, RUN and holder signals named below.

// Cycles from a free block to the reserved head's commit
localparam REFERENCE_WAIT_LIMIT = 16;

// Cycles a reservation stands while its holder can't start for a reason
// other than engines: one output-ring check round and its four stages
localparam REFERENCE_RELEASE_CYCLES = NUM_CHANNELS + 4;

// Remaining declared bits a gang of 2^size_log2 engines needs for a
// suspension: what its decoders read in the suspend bound at their peak
function automatic [37:0] reference_bits_needed;
  input [1:0] size_log2;
  begin
    reference_bits_needed = 38'd60000 << size_log2;
  end
endfunction

// -----------------------------------------------------------------------------
// Gang blocks
// -----------------------------------------------------------------------------
function automatic [7:0] reference_block;
  input [2:0] base;
  input [1:0] size_log2;
  begin
    reference_block = ((9'd1 << (4'd1 << size_log2)) - 9'd1) << base;
  end
endfunction

function automatic [3:0] reference_count;
  input [7:0] mask;
  integer i;
  begin
    reference_count = 4'd0;
    for (i = 0; i < 8; i = i + 1) reference_count = reference_count + {3'd0, mask[i]};
  end
endfunction

reg [7:0] reference_owned;
always @(*) begin
  reference_owned = 8'd0;
  reference_owned[NUM_ENGINES-1:0] = engine_owned;
end

// Every owned engine lies in an aligned block below NUM_ENGINES whose
// engines are all owned with the same base and size
reg     [NUM_ENGINES-1:0] reference_gang_whole;
reg     [            7:0] reference_gang_mask;
integer                   reference_engine;
integer                   reference_member;
always @(*) begin
  reference_gang_mask = 8'd0;
  for (
      reference_engine = 0; reference_engine < NUM_ENGINES; reference_engine = reference_engine + 1
  ) begin
    reference_gang_whole[reference_engine] = 1'b1;
    if (engine_owned[reference_engine]) begin
      reference_gang_mask = reference_block(engine_gang_base[reference_engine*3+:3],
                                            engine_gang_size_log2[reference_engine*2+:2]);
      if ((engine_gang_base[reference_engine*3+:3] &
           ((3'd1 << engine_gang_size_log2[reference_engine*2+:2]) - 3'd1)) != 3'd0) begin
        reference_gang_whole[reference_engine] = 1'b0;
      end
      if (!reference_gang_mask[reference_engine] || (reference_gang_mask >> NUM_ENGINES) != 8'd0) begin
        reference_gang_whole[reference_engine] = 1'b0;
      end
      for (
          reference_member = 0;
          reference_member < NUM_ENGINES;
          reference_member = reference_member + 1
      ) begin
        if (reference_gang_mask[reference_member] && (!engine_owned[reference_member] ||
            engine_gang_base[reference_member*3+:3] != engine_gang_base[reference_engine*3+:3] ||
            engine_gang_size_log2[reference_member*2+:2] !=
            engine_gang_size_log2[reference_engine*2+:2])) begin
          reference_gang_whole[reference_engine] = 1'b0;
        end
      end
    end
  end
end

// Frame placed on engines, at a start or a resume, and the reservation
// holder's own placement. A resume takes no frame slot, so it shows as
// resume_place with the placement fields of slot_allocate.
wire [7:0] reference_placed_mask = reference_block(slot_allocate_base, slot_allocate_slices_log2);
wire reference_placed = (slot_allocate && !slot_allocate_desc) || resume_place;
wire reference_holder_placed = reference_placed && reserve_valid &&
    slot_allocate_channel == reserve_channel;

// -----------------------------------------------------------------------------
// Reservation
// -----------------------------------------------------------------------------
reg reference_reserve_aligned;
integer reference_size;
integer reference_base;
always @(*) begin
  reference_reserve_aligned = 1'b0;
  for (reference_size = 0; reference_size < 4; reference_size = reference_size + 1) begin
    for (reference_base = 0; reference_base < 8; reference_base = reference_base + 1) begin
      if ((reference_base & ((1 << reference_size) - 1)) == 0 && reserve_mask == reference_block(
              reference_base[2:0], reference_size[1:0]
          )) begin
        reference_reserve_aligned = 1'b1;
      end
    end
  end
end

reg       reference_reserve_valid_last;
reg [3:0] reference_reserve_channel_last;
reg [7:0] reference_reserve_mask_last;
always @(posedge clk) begin
  reference_reserve_valid_last   <= rst_n && reserve_valid;
  reference_reserve_channel_last <= reserve_channel;
  reference_reserve_mask_last    <= reserve_mask;
end

// The holder can't start for a reason other than engines, or it starts. A
// holder whose head is a suspended frame is held back only by RUN.
wire reference_holder_drop = !run || (!holder_resumable && (!holder_enable || holder_stopped ||
    !holder_head_ready || holder_ring_blocked));
wire reference_holder_start = (slot_allocate || resume_place) && reserve_valid &&
    slot_allocate_channel == reserve_channel;

// The same causes as the architecture states them, with the output-ring room
// taken from the allocation point and OUT_CONSUMER
wire [31:0] reference_holder_used = holder_allocation - holder_consumer;
wire reference_holder_ring_short = ({1'b0, reference_holder_used} + {1'b0, holder_total}) >
    (33'd1 << holder_ring_log2);
wire reference_holder_cause = !run || (!holder_resumable && (!holder_enable || holder_stopped ||
    !holder_head_ready || reference_holder_ring_short));
reg  reference_holder_drop_last;
reg  reference_holder_start_last;
always @(posedge clk) begin
  reference_holder_drop_last  <= reference_holder_drop;
  reference_holder_start_last <= reference_holder_start;
end

// A free aligned block of the holder's size below NUM_ENGINES
reg     [7:0] reference_holder_block;
reg           reference_holder_fits;
integer       reference_holder_base;
always @(*) begin
  reference_holder_block = 8'd0;
  reference_holder_fits  = 1'b0;
  for (
      reference_holder_base = 0;
      reference_holder_base < NUM_ENGINES;
      reference_holder_base = reference_holder_base + 1
  ) begin
    reference_holder_block = reference_block(reference_holder_base[2:0], holder_size);
    if ((reference_holder_base & ((1 << holder_size) - 1)) == 0 &&
        (reference_holder_block >> NUM_ENGINES) == 8'd0 &&
        (reference_holder_block & reference_owned) == 8'd0) begin
      reference_holder_fits = 1'b1;
    end
  end
end

// Consecutive cycles in which the holder may be admitted and an aligned
// block of its size is free
reg [4:0] reference_free_wait_reg;
always @(posedge clk) begin
  if (!rst_n || !reserve_valid || reference_holder_placed || !holder_ready ||
      !reference_holder_fits) begin
    reference_free_wait_reg <= 5'd0;
  end else if (reference_free_wait_reg != 5'd31) begin
    reference_free_wait_reg <= reference_free_wait_reg + 5'd1;
  end
end

// Earlier consecutive cycles in which the same holder has such a cause. A
// takeover starts the count again for the taker.
reg  [4:0] reference_cause_wait_reg;
wire [4:0] reference_cause_wait = (reference_reserve_valid_last &&
    reserve_channel != reference_reserve_channel_last) ? 5'd0 : reference_cause_wait_reg;
always @(posedge clk) begin
  if (!rst_n || !reserve_valid || !reference_holder_cause) begin
    reference_cause_wait_reg <= 5'd0;
  end else if (reference_cause_wait != 5'd31) begin
    reference_cause_wait_reg <= reference_cause_wait + 5'd1;
  end
end

// -----------------------------------------------------------------------------
// Rules, true in every cycle outside reset
// -----------------------------------------------------------------------------
wire [NUM_ENGINES-1:0] rule_gang_whole = reference_gang_whole;
wire rule_placed_on_free = !reference_placed ||
    ((reference_placed_mask & reference_owned) == 8'd0 &&
     (reference_placed_mask >> NUM_ENGINES) == 8'd0);
wire rule_reserve_block = reserve_valid ?
    (reference_reserve_aligned && (reserve_mask >> NUM_ENGINES) == 8'd0 &&
     reserve_channel < NUM_CHANNELS) :
    reserve_mask == 8'd0;
// A wider head of another channel may take the reservation over
wire reference_takeover = reference_reserve_valid_last && reserve_valid &&
    reserve_channel != reference_reserve_channel_last;
wire [3:0] reference_reserve_width = reference_count(reserve_mask);
wire [3:0] reference_reserve_width_last = reference_count(reference_reserve_mask_last);
wire rule_reserve_single = !(reference_reserve_valid_last && reserve_valid) ||
    (reserve_channel == reference_reserve_channel_last &&
     reserve_mask == reference_reserve_mask_last) ||
    (reference_takeover && reference_reserve_width > reference_reserve_width_last);
wire rule_reserve_kept = !reference_placed || reference_holder_placed ||
    (reference_placed_mask & reserve_mask) == 8'd0;
wire rule_reserve_progress = reference_free_wait_reg <= REFERENCE_WAIT_LIMIT;
// A reservation ends only when its head starts or its holder can't start
// for a reason other than engines, and then in the next cycle
wire rule_reserve_release = !(reference_reserve_valid_last && !reserve_valid) ||
    reference_holder_start_last || reference_holder_drop_last;
wire rule_reserve_drop = !(reference_reserve_valid_last && reference_holder_drop_last) ||
    !reserve_valid || reserve_channel != reference_reserve_channel_last;
// A holder that can't start for a reason other than engines loses the
// reservation within REFERENCE_RELEASE_CYCLES cycles
wire rule_reserve_release_bound = !(reserve_valid && reference_holder_cause) ||
    reference_cause_wait < REFERENCE_RELEASE_CYCLES;

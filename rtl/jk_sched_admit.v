// =============================================================================
// jk_sched_admit.v
// Admission by credit, gang allocation and engine start
// =============================================================================

`include "jk_defs.vh"

module jk_sched_admit #(
    parameter NUM_ENGINES   = 8,
    parameter NUM_CHANNELS  = 16,
    parameter GANG_LOG2_MAX = 3,
    parameter SLOTS         = 16,
    parameter SLOT_W        = 4,
    parameter POOL          = 8,
    parameter POOL_COUNT_W  = 7
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire                                  run,
    input wire [              NUM_CHANNELS-1:0] channel_enable,
    input wire [           NUM_CHANNELS*32-1:0] out_consumer,
    input wire [        `JK_MAX_CHANNELS*5-1:0] ring_size_log2,
    input wire [NUM_CHANNELS*`JK_BIN_CAP_W-1:0] bin_cap,
    input wire [                          31:0] watchdog_limit,
    input wire [              NUM_CHANNELS-1:0] out_producer_write,
    input wire [                          31:0] config_write_value,

    // Head slots
    input wire [NUM_CHANNELS-1:0] head_ready,
    input wire [NUM_CHANNELS-1:0] head_error,
    input wire [NUM_CHANNELS-1:0] channel_stopped,
    input wire [NUM_CHANNELS*2-1:0] head_slices_log2,
    input wire [NUM_CHANNELS*32-1:0] head_total,

    output wire                     head_read_enable,
    output wire [`JK_CHANNEL_W-1:0] head_read_channel,
    input  wire [   `JK_ADDR_W-1:0] head_read_address,
    input  wire [             31:0] head_read_length,
    input  wire [    `JK_ROW_W-1:0] head_read_rows,
    input  wire [             31:0] head_read_tag,
    input  wire [             15:0] head_read_index,
    input  wire [             31:0] head_read_region_big,
    input  wire [             31:0] head_read_region_small,

    output wire                     head_take,
    output wire [`JK_CHANNEL_W-1:0] head_take_channel,
    output wire                     desc_take_valid,
    output wire [`JK_CHANNEL_W-1:0] desc_take_channel,

    // Deficits and the slot pool
    input  wire [NUM_CHANNELS-1:0] deficit_positive,
    output wire [NUM_CHANNELS-1:0] credit_request,
    output wire [NUM_CHANNELS-1:0] credit_hold,
    input  wire                    transfer_busy,
    output wire [NUM_CHANNELS-1:0] ring_blocked,
    input  wire [NUM_CHANNELS-1:0] channel_slot_held,
    input  wire [POOL_COUNT_W-1:0] pool_used,

    // Head-of-line reservation
    output wire                       reserve_valid,
    output wire [  `JK_CHANNEL_W-1:0] reserve_channel,
    output wire [`JK_MAX_ENGINES-1:0] reserve_mask,

    // Head frame
    output wire                     head_valid,
    output wire [`JK_CHANNEL_W-1:0] head_channel,
    output wire [              1:0] head_size_log2,

    // Frame slots and release
    input wire [          SLOTS-1:0] slot_free,
    input wire [   NUM_CHANNELS-1:0] channel_full,
    input wire [    NUM_ENGINES-1:0] engine_release,
    input wire [   NUM_CHANNELS-1:0] allocation_reset,
    input wire [NUM_CHANNELS*32-1:0] out_producer,

    output wire                     slot_allocate,
    output wire [       SLOT_W-1:0] slot_allocate_index,
    output wire [`JK_CHANNEL_W-1:0] slot_allocate_channel,
    output wire                     slot_allocate_desc,
    output wire [ `JK_ENGINE_W-1:0] slot_allocate_base,
    output wire [              1:0] slot_allocate_slices_log2,
    output wire [             31:0] slot_allocate_start,
    output wire [             31:0] slot_allocate_end,
    output wire [             31:0] slot_allocate_size,
    output wire [             31:0] slot_allocate_tag,
    output wire [             15:0] slot_allocate_desc_index,

    output wire                    gang_start,
    output wire [`JK_ENGINE_W-1:0] gang_start_base,

    // Owner table
    output wire [NUM_ENGINES-1:0] engine_owned,
    output wire [NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base,
    output wire [NUM_ENGINES*2-1:0] engine_gang_size_log2,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] engine_channel,

    // Engine start
    output wire [              NUM_ENGINES-1:0] start_valid,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] start_channel,
    output wire [   NUM_ENGINES*`JK_ADDR_W-1:0] start_frame_address,
    output wire [           NUM_ENGINES*32-1:0] start_frame_length,
    output wire [            NUM_ENGINES*2-1:0] start_slices_log2,
    output wire [ NUM_ENGINES*`JK_ENGINE_W-1:0] start_slice_index,
    output wire [    NUM_ENGINES*`JK_ROW_W-1:0] start_rows,
    output wire [NUM_ENGINES*`JK_BIN_CAP_W-1:0] start_bin_cap,
    output wire [           NUM_ENGINES*32-1:0] start_region_bytes,
    output wire [              NUM_ENGINES-1:0] start_first,
    output wire [  NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask,
    output wire [ NUM_ENGINES*`JK_ENGINE_W-1:0] start_gang_base,
    output wire [           NUM_ENGINES*32-1:0] start_watchdog_limit,

    // Record regions
    output wire [              NUM_ENGINES-1:0] region_valid,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel,
    output wire [           NUM_ENGINES*32-1:0] region_offset,
    output wire [           NUM_ENGINES*32-1:0] region_bytes
);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_COMMIT = 3'd2;
  localparam [2:0] STATE_REGIONS = 3'd3;
  localparam [2:0] STATE_START = 3'd4;

  integer                     c;
  integer                     e;

  reg     [              2:0] state_reg;

  // ---------------------------------------------------------------------------
  // Credit, one channel a cycle in turn
  // ---------------------------------------------------------------------------
  // A channel's credit can only shrink when its allocation or its head
  // changes, and both drop its head out of ready. So a credit bit is cleared
  // whenever the head is not ready, and set only by a check that saw the same
  // ready head at its start and at its end.
  reg     [             31:0] allocation_reg             [0:NUM_CHANNELS-1];
  reg     [             31:0] allocation_sum_reg         [0:NUM_CHANNELS-1];
  reg     [ NUM_CHANNELS-1:0] credit_ok_reg;
  reg     [ NUM_CHANNELS-1:0] credit_checked_reg;

  reg     [`JK_CHANNEL_W-1:0] credit_channel_reg;
  reg     [              3:1] credit_valid_reg;
  reg     [`JK_CHANNEL_W-1:0] credit_stage_channel_reg   [             1:3];
  reg     [             31:0] credit_allocation_reg;
  reg     [             31:0] credit_consumer_reg;
  reg     [             31:0] credit_total_reg           [             1:3];
  reg     [              4:0] credit_ring_reg            [             1:3];
  reg     [             16:0] credit_used_low_reg;
  reg     [             15:0] credit_allocation_high_reg;
  reg     [             15:0] credit_consumer_high_reg;
  reg     [             31:0] credit_used_reg;

  // Channel under check
  reg     [             31:0] credit_pick_allocation;
  reg     [             31:0] credit_pick_consumer;
  reg     [             31:0] credit_pick_total;
  reg     [              4:0] credit_pick_ring;
  reg                         credit_pick_ready;
  always @(*) begin
    credit_pick_allocation = 32'd0;
    credit_pick_consumer = 32'd0;
    credit_pick_total = 32'd0;
    credit_pick_ring = 5'd0;
    credit_pick_ready = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (credit_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        credit_pick_allocation = allocation_reg[c];
        credit_pick_consumer = out_consumer[c*32+:32];
        credit_pick_total = head_total[c*32+:32];
        credit_pick_ring = ring_size_log2[c*5+:5];
        credit_pick_ready = head_ready[c];
      end
    end
  end

  wire [`JK_CHANNEL_W-1:0] credit_done_channel = credit_stage_channel_reg[3];
  wire credit_fits = ({1'b0, credit_used_reg} + {1'b0, credit_total_reg[3]}) <=
      (33'd1 << credit_ring_reg[3]);
  localparam integer CREDIT_LAST_VALUE = NUM_CHANNELS - 1;
  localparam [`JK_CHANNEL_W-1:0] CREDIT_LAST = CREDIT_LAST_VALUE[`JK_CHANNEL_W-1:0];

  // Channel selects take only the bits that NUM_CHANNELS needs
  localparam integer CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      credit_valid_reg <= 3'd0;
      credit_allocation_reg <= 32'd0;
      credit_consumer_reg <= 32'd0;
      credit_used_low_reg <= 17'd0;
      credit_allocation_high_reg <= 16'd0;
      credit_consumer_high_reg <= 16'd0;
      credit_used_reg <= 32'd0;
      for (k = 1; k <= 3; k = k + 1) begin
        credit_stage_channel_reg[k] <= {`JK_CHANNEL_W{1'b0}};
        credit_total_reg[k] <= 32'd0;
        credit_ring_reg[k] <= 5'd0;
      end
    end else begin
      credit_channel_reg <= (credit_channel_reg == CREDIT_LAST) ? {`JK_CHANNEL_W{1'b0}} :
          credit_channel_reg + 1'b1;

      // Stage 1: the channel's values
      credit_valid_reg[1] <= credit_pick_ready;
      credit_stage_channel_reg[1] <= credit_channel_reg;
      credit_allocation_reg <= credit_pick_allocation;
      credit_consumer_reg <= credit_pick_consumer;
      credit_total_reg[1] <= credit_pick_total;
      credit_ring_reg[1] <= credit_pick_ring;

      // Stage 2 and 3: the used space in two 16-bit halves
      credit_valid_reg[2] <= credit_valid_reg[1];
      credit_used_low_reg <= {1'b0, credit_allocation_reg[15:0]} - {1'b0, credit_consumer_reg[15:0]};
      credit_allocation_high_reg <= credit_allocation_reg[31:16];
      credit_consumer_high_reg <= credit_consumer_reg[31:16];
      credit_valid_reg[3] <= credit_valid_reg[2];
      credit_used_reg <= {
        credit_allocation_high_reg - credit_consumer_high_reg - {15'd0, credit_used_low_reg[16]},
        credit_used_low_reg[15:0]
      };
      for (k = 2; k <= 3; k = k + 1) begin
        credit_stage_channel_reg[k] <= credit_stage_channel_reg[k-1];
        credit_total_reg[k] <= credit_total_reg[k-1];
        credit_ring_reg[k] <= credit_ring_reg[k-1];
      end
    end
  end

  // Stage 4: the verdict
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n || !head_ready[c]) begin
        credit_ok_reg[c]      <= 1'b0;
        credit_checked_reg[c] <= 1'b0;
      end else if (credit_valid_reg[3] && credit_done_channel == c[`JK_CHANNEL_W-1:0]) begin
        credit_ok_reg[c]      <= credit_fits;
        credit_checked_reg[c] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Owner table and free aligned blocks
  // ---------------------------------------------------------------------------
  reg [NUM_ENGINES-1:0] owned_reg;
  reg [`JK_ENGINE_W-1:0] owner_base_reg[0:NUM_ENGINES-1];
  reg [1:0] owner_size_reg[0:NUM_ENGINES-1];
  reg [`JK_CHANNEL_W-1:0] owner_channel_reg[0:NUM_ENGINES-1];

  // Engines past NUM_ENGINES are never free
  reg [`JK_MAX_ENGINES-1:0] engine_free;
  always @(*) begin
    for (e = 0; e < `JK_MAX_ENGINES; e = e + 1) begin
      engine_free[e] = (e < NUM_ENGINES) ? !owned_reg[e%NUM_ENGINES] : 1'b0;
    end
  end

  // Bit s is set when an aligned block of 2^s engines is free
  function automatic [3:0] blocks_available;
    input [`JK_MAX_ENGINES-1:0] free;
    begin
      blocks_available = {
        (&free) && (GANG_LOG2_MAX >= 3),
        (&free[7:4] || &free[3:0]) && (GANG_LOG2_MAX >= 2),
        (&free[7:6] || &free[5:4] || &free[3:2] || &free[1:0]) && (GANG_LOG2_MAX >= 1),
        |free
      };
    end
  endfunction

  // Lowest free aligned block of 2^size engines
  function automatic [`JK_ENGINE_W-1:0] lowest_block;
    input [`JK_MAX_ENGINES-1:0] free;
    input [1:0] size;
    integer b;
    begin
      lowest_block = {`JK_ENGINE_W{1'b0}};
      case (size)
        2'd0: begin
          for (b = 7; b >= 0; b = b - 1) begin
            if (free[b]) lowest_block = b[2:0];
          end
        end
        2'd1: begin
          for (b = 3; b >= 0; b = b - 1) begin
            if (&free[2*b+:2]) lowest_block = {b[1:0], 1'b0};
          end
        end
        2'd2: begin
          if (&free[7:4]) lowest_block = 3'd4;
          if (&free[3:0]) lowest_block = 3'd0;
        end
        default: lowest_block = 3'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Head-of-line reservation
  // ---------------------------------------------------------------------------
  reg                           reserve_valid_reg;
  reg     [  `JK_CHANNEL_W-1:0] reserve_channel_reg;
  reg     [`JK_MAX_ENGINES-1:0] reserve_mask_reg;

  wire    [`JK_MAX_ENGINES-1:0] engine_open = engine_free & ~reserve_mask_reg;
  wire    [                3:0] gang_available = blocks_available(engine_free);
  wire    [                3:0] gang_open = blocks_available(engine_open);

  // Block of each size with the fewest busy engines, the lowest on a tie.
  // Only blocks that lie wholly below NUM_ENGINES are candidates.
  reg     [   `JK_ENGINE_W-1:0] fewest_base                                    [0:3];
  reg     [     `JK_ENGINE_W:0] fewest_count;
  reg     [     `JK_ENGINE_W:0] block_count;
  integer                       log2_size;
  integer                       block_base;
  always @(*) begin
    for (log2_size = 0; log2_size < 4; log2_size = log2_size + 1) begin
      fewest_base[log2_size] = {`JK_ENGINE_W{1'b0}};
      fewest_count = {(`JK_ENGINE_W + 1) {1'b1}};
      for (
          block_base = 0; block_base < `JK_MAX_ENGINES; block_base = block_base + (1 << log2_size)
      ) begin
        block_count = {(`JK_ENGINE_W + 1) {1'b0}};
        for (e = 0; e < NUM_ENGINES; e = e + 1) begin
          if (e >= block_base && e < block_base + (1 << log2_size) && owned_reg[e]) begin
            block_count = block_count + 1'b1;
          end
        end
        if (block_base + (1 << log2_size) <= NUM_ENGINES && block_count < fewest_count) begin
          fewest_count = block_count;
          fewest_base[log2_size] = block_base[`JK_ENGINE_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  // A channel needing a second slot takes it from the shared pool. While the
  // reservation holder needs a pool slot, the last one is kept for it.
  reg holder_enable;
  reg holder_stopped;
  reg holder_head_ready;
  reg holder_ring_blocked;
  reg holder_slot_held;
  always @(*) begin
    holder_enable = 1'b0;
    holder_stopped = 1'b0;
    holder_head_ready = 1'b0;
    holder_ring_blocked = 1'b0;
    holder_slot_held = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (reserve_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        holder_enable = channel_enable[c];
        holder_stopped = channel_stopped[c];
        holder_head_ready = head_ready[c];
        holder_ring_blocked = ring_blocked[c];
        holder_slot_held = channel_slot_held[c];
      end
    end
  end

  wire pool_keep = reserve_valid_reg && holder_slot_held;
  wire pool_room_holder = pool_used < POOL[POOL_COUNT_W-1:0];
  wire pool_room_other = (pool_used + {{(POOL_COUNT_W - 1) {1'b0}}, pool_keep}) <
      POOL[POOL_COUNT_W-1:0];

  reg [`JK_CHANNEL_W-1:0] last_pick_reg;
  reg [NUM_CHANNELS-1:0] is_holder;
  reg [NUM_CHANNELS-1:0] channel_ready;
  reg [NUM_CHANNELS-1:0] fits_free;
  reg [NUM_CHANNELS-1:0] selectable;
  reg [NUM_CHANNELS-1:0] taker;
  reg [NUM_CHANNELS-1:0] eligible;
  reg holder_go;
  reg [1:0] claim_size_reg;
  always @(*) begin
    holder_go = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      is_holder[c] = reserve_valid_reg && (reserve_channel_reg == c[`JK_CHANNEL_W-1:0]);
      channel_ready[c] = run && channel_enable[c] && !channel_stopped[c] && head_ready[c] &&
          credit_ok_reg[c] && !channel_full[c] &&
          (!channel_slot_held[c] || (is_holder[c] ? pool_room_holder : pool_room_other));
      fits_free[c] = head_error[c] || gang_available[head_slices_log2[c*2+:2]];
      selectable[c] = channel_ready[c] && (!reserve_valid_reg ||
          (!is_holder[c] && (head_error[c] || gang_open[head_slices_log2[c*2+:2]])));
      // A wider head with credit and no free block of its size takes the
      // reservation over. The claimed size is the reserved one while no
      // claim is under way, and no pick is made during a claim.
      taker[c] = reserve_valid_reg && !transfer_busy && channel_ready[c] && !is_holder[c] && !head_error[c] &&
          deficit_positive[c] && !fits_free[c] &&
          (head_slices_log2[c*2+:2] > claim_size_reg);
      if (is_holder[c] && channel_ready[c] && fits_free[c]) begin
        holder_go = 1'b1;
      end
    end
  end

  // A channel with credit starts on free engines whatever the others wait for
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      eligible[c] = taker[c] || (selectable[c] && (deficit_positive[c] || head_error[c]));
    end
  end

  // Widest first: only heads of the widest gang among the eligible ones, and
  // DESC heads, go round the pointer
  reg [             3:1] width_present;
  reg [             1:0] widest;
  reg [NUM_CHANNELS-1:0] candidate;
  always @(*) begin
    width_present = 3'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (eligible[c] && !head_error[c]) begin
        case (head_slices_log2[c*2+:2])
          2'd3: width_present[3] = 1'b1;
          2'd2: width_present[2] = 1'b1;
          2'd1: width_present[1] = 1'b1;
          default: ;
        endcase
      end
    end
    widest = width_present[3] ? 2'd3 : width_present[2] ? 2'd2 : width_present[1] ? 2'd1 : 2'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      candidate[c] = eligible[c] && (head_error[c] || head_slices_log2[c*2+:2] == widest);
    end
  end

  reg [`JK_CHANNEL_W-1:0] pick_channel;
  reg                     pick_found;
  reg [ NUM_CHANNELS-1:0] pick_above;
  reg [`JK_CHANNEL_W-1:0] pick_lowest;
  reg [`JK_CHANNEL_W-1:0] pick_lowest_above;
  reg [`JK_CHANNEL_W-1:0] rotate_channel;

  // Deficit round robin: the pointer stays on a channel while it can start
  // frames, then moves to the next one above it
  always @(*) begin
    pick_lowest = {`JK_CHANNEL_W{1'b0}};
    pick_lowest_above = {`JK_CHANNEL_W{1'b0}};
    for (c = NUM_CHANNELS - 1; c >= 0; c = c - 1) begin
      pick_above[c] = candidate[c] && (c[`JK_CHANNEL_W-1:0] >= last_pick_reg);
      if (candidate[c]) pick_lowest = c[`JK_CHANNEL_W-1:0];
      if (pick_above[c]) pick_lowest_above = c[`JK_CHANNEL_W-1:0];
    end
    rotate_channel = (|pick_above) ? pick_lowest_above : pick_lowest;
    pick_found = holder_go || (|candidate);
    pick_channel = holder_go ? reserve_channel_reg : rotate_channel;
  end

  // A head that finds no free block of its size reserves one
  wire [CHANNEL_INDEX_W-1:0] rotate_index = rotate_channel[CHANNEL_INDEX_W-1:0];
  wire       pick_fits = holder_go ||
      (reserve_valid_reg ? !taker[rotate_index] : fits_free[rotate_index]);
  wire [1:0] pick_size = head_slices_log2[rotate_channel*2+:2];

  // A reservation is claimed in the pick cycle and its block chosen in the
  // next, when no pick is made, because the pick and the block choice
  // together miss the clock
  reg commit_last_reg;
  reg claim_reg;
  reg [`JK_CHANNEL_W-1:0] claim_channel_reg;
  wire pick_fire = (state_reg == STATE_IDLE) && pick_found && !commit_last_reg && !claim_reg;
  wire pick_admit = pick_fire && pick_fits;
  wire pick_reserve = pick_fire && !pick_fits;
  wire [3:0] claim_count = 4'd1 << claim_size_reg;
  wire [`JK_MAX_ENGINES-1:0] claim_mask =
      (8'hFF >> (4'd8 - claim_count)) << fewest_base[claim_size_reg];

  // The head memories are read a cycle after the pick, from the register,
  // because the pick and the read together miss the clock
  assign head_read_enable = state_reg == STATE_READ;
  assign credit_request = selectable & ~head_error;
  // A head still in its output-ring check counts as ready, because the
  // check ends within NUM_CHANNELS + 4 cycles
  assign credit_hold = {NUM_CHANNELS{run}} & channel_enable & ~channel_stopped & ~ring_blocked &
      (((channel_ready | (head_ready & ~credit_checked_reg)) & ~head_error) | is_holder);
  assign ring_blocked = head_ready & credit_checked_reg & ~credit_ok_reg;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  reg [`JK_CHANNEL_W-1:0] chosen_reg;

  // The chosen channel is always below NUM_CHANNELS, so these selects never
  // leave their vectors
  wire [CHANNEL_INDEX_W-1:0] chosen_index = chosen_reg[CHANNEL_INDEX_W-1:0];
  wire [1:0] chosen_slices = head_slices_log2[chosen_reg*2+:2];
  wire [31:0] chosen_total = head_total[chosen_reg*32+:32];
  wire [31:0] chosen_end = allocation_sum_reg[chosen_index];
  wire [`JK_BIN_CAP_W-1:0] chosen_bin_cap = bin_cap[chosen_reg*`JK_BIN_CAP_W+:`JK_BIN_CAP_W];
  wire [31:0] chosen_start = allocation_reg[chosen_index];
  wire chosen_desc = head_error[chosen_index];
  wire chosen_enable = channel_enable[chosen_index];
  wire chosen_ready = head_ready[chosen_index];
  wire chosen_stopped = channel_stopped[chosen_index];
  wire commit_valid = (state_reg == STATE_COMMIT) && run && chosen_enable && !chosen_stopped &&
      chosen_ready;
  wire chosen_holder = reserve_valid_reg && (reserve_channel_reg == chosen_reg);

  // Lowest free slot
  reg [SLOT_W-1:0] free_slot;
  integer s;
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (slot_free[s]) begin
        free_slot = s[SLOT_W-1:0];
      end
    end
  end

  // Lowest free aligned block of the chosen size, outside the reservation
  // unless the frame holds it
  wire [`JK_ENGINE_W-1:0] free_base = lowest_block(
      chosen_holder ? engine_free : engine_open, chosen_slices
  );

  wire [3:0] chosen_count = 4'd1 << chosen_slices;
  wire [`JK_MAX_ENGINES-1:0] chosen_mask = (8'hFF >> (4'd8 - chosen_count)) << free_base;

  // ---------------------------------------------------------------------------
  // Frame registers
  // ---------------------------------------------------------------------------
  reg [`JK_ADDR_W-1:0] frame_address_reg;
  reg [31:0] frame_length_reg;
  reg [1:0] frame_slices_reg;
  reg [`JK_ROW_W-1:0] frame_rows_reg;
  reg [`JK_BIN_CAP_W-1:0] frame_bin_cap_reg;
  reg [31:0] frame_watchdog_reg;
  reg [`JK_ENGINE_W-1:0] frame_base_reg;
  reg [`JK_MAX_ENGINES-1:0] frame_mask_reg;
  reg [31:0] frame_big_reg;
  reg [31:0] frame_small_reg;
  reg [2:0] frame_split_reg;
  reg [31:0] cursor_reg;
  reg [31:0] allocation_start_reg;
  reg [`JK_ENGINE_W-1:0] slice_reg;
  reg [NUM_ENGINES-1:0] start_valid_reg;
  reg [31:0] region_offset_reg[0:NUM_ENGINES-1];
  reg [31:0] region_bytes_reg[0:NUM_ENGINES-1];

  wire [31:0] slice_bytes = (slice_reg < frame_split_reg) ? frame_big_reg : frame_small_reg;
  wire [`JK_ENGINE_W-1:0] slice_engine = frame_base_reg + slice_reg;
  wire [`JK_ENGINE_W-1:0] slice_last = (3'd1 << frame_slices_reg) - 3'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg            <= STATE_IDLE;
      last_pick_reg        <= {`JK_CHANNEL_W{1'b0}};
      chosen_reg           <= {`JK_CHANNEL_W{1'b0}};
      frame_address_reg    <= {`JK_ADDR_W{1'b0}};
      frame_length_reg     <= 32'd0;
      frame_slices_reg     <= 2'd0;
      frame_rows_reg       <= {`JK_ROW_W{1'b0}};
      frame_bin_cap_reg    <= {`JK_BIN_CAP_W{1'b0}};
      frame_watchdog_reg   <= 32'd0;
      frame_base_reg       <= {`JK_ENGINE_W{1'b0}};
      frame_mask_reg       <= {`JK_MAX_ENGINES{1'b0}};
      frame_big_reg        <= 32'd0;
      frame_small_reg      <= 32'd0;
      frame_split_reg      <= 3'd0;
      cursor_reg           <= 32'd0;
      allocation_start_reg <= 32'd0;
      slice_reg            <= {`JK_ENGINE_W{1'b0}};
      start_valid_reg      <= {NUM_ENGINES{1'b0}};
    end else begin
      start_valid_reg <= {NUM_ENGINES{1'b0}};
      case (state_reg)
        STATE_IDLE: begin
          if (pick_fire) begin
            last_pick_reg <= pick_channel;
          end
          if (pick_admit) begin
            chosen_reg <= pick_channel;
            state_reg  <= STATE_READ;
          end
        end
        STATE_READ: begin
          allocation_start_reg <= chosen_start;
          state_reg <= STATE_COMMIT;
        end
        STATE_COMMIT: begin
          if (!commit_valid || chosen_desc) begin
            state_reg <= STATE_IDLE;
          end else begin
            frame_address_reg  <= head_read_address;
            frame_length_reg   <= head_read_length;
            frame_slices_reg   <= chosen_slices;
            frame_rows_reg     <= head_read_rows;
            frame_bin_cap_reg  <= chosen_bin_cap;
            frame_watchdog_reg <= watchdog_limit;
            frame_base_reg     <= free_base;
            frame_mask_reg     <= chosen_mask;
            frame_big_reg      <= head_read_region_big;
            frame_small_reg    <= head_read_region_small;
            frame_split_reg    <= head_read_rows[2:0] & (chosen_count[2:0] - 3'd1);
            cursor_reg         <= allocation_start_reg + 32'd`JK_COMPLETION_BYTES;
            slice_reg          <= {`JK_ENGINE_W{1'b0}};
            state_reg          <= STATE_REGIONS;
          end
        end
        STATE_REGIONS: begin
          cursor_reg <= cursor_reg + slice_bytes;
          slice_reg  <= slice_reg + 3'd1;
          if (slice_reg == slice_last) begin
            state_reg <= STATE_START;
          end
        end
        STATE_START: begin
          start_valid_reg <= frame_mask_reg[NUM_ENGINES-1:0];
          state_reg       <= STATE_IDLE;
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Region of each slice, one a cycle
  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        region_offset_reg[e] <= 32'd0;
        region_bytes_reg[e]  <= 32'd0;
      end else if (state_reg == STATE_REGIONS && slice_engine == e[`JK_ENGINE_W-1:0]) begin
        region_offset_reg[e] <= cursor_reg;
        region_bytes_reg[e]  <= slice_bytes;
      end
    end
  end

  // Reservation pointers. The next value is summed a cycle ahead, because the
  // allocation and the head's total both hold for cycles before any commit.
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        allocation_sum_reg[c] <= 32'd0;
      end else begin
        allocation_sum_reg[c] <= allocation_reg[c] + head_total[c*32+:32];
      end
    end
  end

  wire commit_fire = commit_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_last_reg <= 1'b0;
    end else begin
      commit_last_reg <= commit_fire;
    end
  end
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        allocation_reg[c] <= 32'd0;
      end else if (out_producer_write[c]) begin
        allocation_reg[c] <= config_write_value;
      end else if (allocation_reset[c]) begin
        allocation_reg[c] <= out_producer[c*32+:32];
      end else if (commit_fire && chosen_reg == c[`JK_CHANNEL_W-1:0]) begin
        allocation_reg[c] <= allocation_sum_reg[c];
      end
    end
  end

  // Reservation, made for a head that does not fit, moved to a wider head
  // that takes it over, and dropped when its head starts. It is also dropped
  // as soon as the holder can't start for a reason other than engines: RUN
  // or ENABLE is 0, the channel has stopped, its head is gone or its output
  // ring has no room for the head. Waits on the holder's own frames in
  // flight and on the frame slots keep it. A takeover keeps the old block
  // until the new one is claimed.
  wire holder_start = commit_fire && chosen_holder;
  wire holder_cancel = reserve_valid_reg && (!run || !holder_enable || holder_stopped ||
      !holder_head_ready || holder_ring_blocked);
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg         <= 1'b0;
      claim_size_reg    <= 2'd0;
      claim_channel_reg <= {`JK_CHANNEL_W{1'b0}};
    end else if (pick_reserve) begin
      claim_reg         <= 1'b1;
      claim_size_reg    <= pick_size;
      claim_channel_reg <= pick_channel;
    end else begin
      claim_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid_reg   <= 1'b0;
      reserve_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      reserve_mask_reg    <= {`JK_MAX_ENGINES{1'b0}};
    end else if (claim_reg) begin
      reserve_valid_reg   <= 1'b1;
      reserve_channel_reg <= claim_channel_reg;
      reserve_mask_reg    <= claim_mask;
    end else if (holder_start || holder_cancel) begin
      reserve_valid_reg <= 1'b0;
      reserve_mask_reg  <= {`JK_MAX_ENGINES{1'b0}};
    end
  end

  // Head frame, from its pick to its commit. A pick made beside a
  // reservation is not the head, because the holder stays the head until a
  // wider head takes the reservation over.
  reg head_valid_reg;
  reg [`JK_CHANNEL_W-1:0] head_channel_reg;
  reg [1:0] head_size_reg;
  wire [CHANNEL_INDEX_W-1:0] pick_index = pick_channel[CHANNEL_INDEX_W-1:0];
  wire pick_desc = head_error[pick_index];

  wire head_commit = (state_reg == STATE_COMMIT) && (chosen_reg == head_channel_reg) &&
      (commit_valid || !chosen_holder);
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg   <= 1'b0;
      head_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      head_size_reg    <= 2'd0;
    end else if (pick_reserve || (pick_fire && !reserve_valid_reg)) begin
      head_valid_reg   <= !pick_desc;
      head_channel_reg <= pick_channel;
      head_size_reg    <= pick_size;
    end else if (head_commit || holder_cancel) begin
      head_valid_reg <= 1'b0;
    end
  end

  // DESC frame taken, its completion entry reserved
  reg desc_take_reg;
  reg [`JK_CHANNEL_W-1:0] desc_take_channel_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_take_reg         <= 1'b0;
      desc_take_channel_reg <= {`JK_CHANNEL_W{1'b0}};
    end else begin
      desc_take_reg         <= commit_fire && chosen_desc;
      desc_take_channel_reg <= chosen_reg;
    end
  end

  // Owner table
  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        owned_reg[e]         <= 1'b0;
        owner_base_reg[e]    <= {`JK_ENGINE_W{1'b0}};
        owner_size_reg[e]    <= 2'd0;
        owner_channel_reg[e] <= {`JK_CHANNEL_W{1'b0}};
      end else if (commit_fire && !chosen_desc && chosen_mask[e]) begin
        owned_reg[e]         <= 1'b1;
        owner_base_reg[e]    <= free_base;
        owner_size_reg[e]    <= chosen_slices;
        owner_channel_reg[e] <= chosen_reg;
      end else if (engine_release[e]) begin
        owned_reg[e] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign head_take = commit_fire;
  assign head_take_channel = chosen_reg;
  assign desc_take_valid = desc_take_reg;
  assign desc_take_channel = desc_take_channel_reg;
  assign head_read_channel = chosen_reg;

  assign slot_allocate = commit_fire;
  assign slot_allocate_index = free_slot;
  assign slot_allocate_channel = chosen_reg;
  assign slot_allocate_desc = chosen_desc;
  assign slot_allocate_base = free_base;
  assign slot_allocate_slices_log2 = chosen_slices;
  assign slot_allocate_start = allocation_start_reg;
  assign slot_allocate_end = chosen_end;
  assign slot_allocate_size = chosen_total;
  assign slot_allocate_tag = head_read_tag;
  assign slot_allocate_desc_index = head_read_index;

  assign gang_start = state_reg == STATE_START;

  assign reserve_valid = reserve_valid_reg;
  assign reserve_channel = reserve_channel_reg;
  assign reserve_mask = reserve_mask_reg;
  assign head_valid = head_valid_reg;
  assign head_channel = head_channel_reg;
  assign head_size_log2 = head_size_reg;
  assign gang_start_base = frame_base_reg;

  genvar h;
  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_engine
      localparam [`JK_ENGINE_W-1:0] ENGINE_INDEX = h;

      assign engine_owned[h] = owned_reg[h];
      assign engine_gang_base[h*`JK_ENGINE_W+:`JK_ENGINE_W] = owner_base_reg[h];
      assign engine_gang_size_log2[h*2+:2] = owner_size_reg[h];
      assign engine_channel[h*`JK_CHANNEL_W+:`JK_CHANNEL_W] = owner_channel_reg[h];

      assign start_valid[h] = start_valid_reg[h];
      assign start_channel[h*`JK_CHANNEL_W+:`JK_CHANNEL_W] = chosen_reg;
      assign start_frame_address[h*`JK_ADDR_W+:`JK_ADDR_W] = frame_address_reg;
      assign start_frame_length[h*32+:32] = frame_length_reg;
      assign start_slices_log2[h*2+:2] = frame_slices_reg;
      assign start_slice_index[h*`JK_ENGINE_W+:`JK_ENGINE_W] = ENGINE_INDEX - frame_base_reg;
      assign start_rows[h*`JK_ROW_W+:`JK_ROW_W] = frame_rows_reg;
      assign start_bin_cap[h*`JK_BIN_CAP_W+:`JK_BIN_CAP_W] = frame_bin_cap_reg;
      assign start_region_bytes[h*32+:32] = region_bytes_reg[h];
      assign start_first[h] = ENGINE_INDEX == frame_base_reg;
      assign start_gang_mask[h*NUM_ENGINES+:NUM_ENGINES] = frame_mask_reg[NUM_ENGINES-1:0];
      assign start_gang_base[h*`JK_ENGINE_W+:`JK_ENGINE_W] = frame_base_reg;
      assign start_watchdog_limit[h*32+:32] = frame_watchdog_reg;

      assign region_valid[h] = start_valid_reg[h];
      assign region_channel[h*`JK_CHANNEL_W+:`JK_CHANNEL_W] = chosen_reg;
      assign region_offset[h*32+:32] = region_offset_reg[h];
      assign region_bytes[h*32+:32] = region_bytes_reg[h];
    end
  endgenerate

  wire unused_mask = &{1'b0, frame_mask_reg};

endmodule

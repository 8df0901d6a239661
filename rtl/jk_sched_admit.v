// =============================================================================
// jk_sched_admit.v
// Channel selection and head-of-line reservation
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

    output wire                     slot_take,
    output wire [`JK_CHANNEL_W-1:0] head_take_channel,
    output wire                     desc_take_valid,
    output wire [`JK_CHANNEL_W-1:0] desc_take_channel,

    // Suspended frames as heads, and their resume
    input  wire [       NUM_CHANNELS-1:0] channel_resumable,
    input  wire [     NUM_CHANNELS*2-1:0] resume_slices_log2,
    input  wire [         `JK_ADDR_W-1:0] resume_address,
    input  wire [                   31:0] resume_length,
    input  wire [          `JK_ROW_W-1:0] resume_rows,
    input  wire [                   31:0] resume_region_start,
    input  wire [                   31:0] resume_region_big,
    input  wire [                   31:0] resume_region_small,
    input  wire [                    2:0] resume_region_split,
    input  wire [             SLOT_W-1:0] resume_slot,
    input  wire [`JK_MAX_CHANNELS*28-1:0] save_base,
    output wire                           resume_fire,
    output wire [      `JK_CHANNEL_W-1:0] resume_channel,
    input  wire [        NUM_ENGINES-1:0] engine_qualify,

    // Frame of each started gang
    output wire [`JK_CHANNEL_W-1:0] gang_start_channel,
    output wire [   `JK_ADDR_W-1:0] gang_start_address,
    output wire [             31:0] gang_start_length,
    output wire [    `JK_ROW_W-1:0] gang_start_rows,
    output wire [              1:0] gang_start_slices_log2,
    output wire [             31:0] gang_start_region_start,
    output wire [             31:0] gang_start_region_big,
    output wire [             31:0] gang_start_region_small,
    output wire [              2:0] gang_start_region_split,
    output wire [       SLOT_W-1:0] gang_start_slot,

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
    output wire [              NUM_ENGINES-1:0] start_resume,
    output wire [   NUM_ENGINES*`JK_ADDR_W-1:0] start_save_address,
    output wire [  NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask,
    output wire [ NUM_ENGINES*`JK_ENGINE_W-1:0] start_gang_base,
    output wire [           NUM_ENGINES*32-1:0] start_watchdog_limit,

    // Record regions
    output wire [              NUM_ENGINES-1:0] region_valid,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel,
    output wire [           NUM_ENGINES*32-1:0] region_offset,
    output wire [           NUM_ENGINES*32-1:0] region_bytes
);

  integer c;
  integer e;

  // Channel index width
  localparam integer CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // ---------------------------------------------------------------------------
  // Commit, allocation and engine start
  // ---------------------------------------------------------------------------
  wire head_take;
  wire [NUM_CHANNELS-1:0] credit_ok;
  wire [NUM_CHANNELS-1:0] credit_checked;
  wire pick_ready;
  wire commit_decide;
  wire pick_admit;
  reg [`JK_CHANNEL_W-1:0] pick_channel;

  reg reserve_valid_reg;
  reg [`JK_CHANNEL_W-1:0] reserve_channel_reg;
  reg [`JK_MAX_ENGINES-1:0] reserve_mask_reg;

  jk_sched_commit #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (SLOTS),
      .SLOT_W      (SLOT_W)
  ) commit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .run                      (run),
      .channel_enable           (channel_enable),
      .out_consumer             (out_consumer),
      .ring_size_log2           (ring_size_log2),
      .bin_cap                  (bin_cap),
      .watchdog_limit           (watchdog_limit),
      .out_producer_write       (out_producer_write),
      .config_write_value       (config_write_value),
      .head_ready               (head_ready),
      .head_error               (head_error),
      .channel_stopped          (channel_stopped),
      .head_slices_log2         (head_slices_log2),
      .head_total               (head_total),
      .head_read_enable         (head_read_enable),
      .head_read_channel        (head_read_channel),
      .head_read_address        (head_read_address),
      .head_read_length         (head_read_length),
      .head_read_rows           (head_read_rows),
      .head_read_tag            (head_read_tag),
      .head_read_index          (head_read_index),
      .head_read_region_big     (head_read_region_big),
      .head_read_region_small   (head_read_region_small),
      .head_take                (head_take),
      .slot_take                (slot_take),
      .head_take_channel        (head_take_channel),
      .desc_take_valid          (desc_take_valid),
      .desc_take_channel        (desc_take_channel),
      .channel_resumable        (channel_resumable),
      .resume_slices_log2       (resume_slices_log2),
      .resume_address           (resume_address),
      .resume_length            (resume_length),
      .resume_rows              (resume_rows),
      .resume_region_start      (resume_region_start),
      .resume_region_big        (resume_region_big),
      .resume_region_small      (resume_region_small),
      .resume_region_split      (resume_region_split),
      .resume_slot              (resume_slot),
      .save_base                (save_base),
      .resume_fire              (resume_fire),
      .resume_channel           (resume_channel),
      .gang_start_channel       (gang_start_channel),
      .gang_start_address       (gang_start_address),
      .gang_start_length        (gang_start_length),
      .gang_start_rows          (gang_start_rows),
      .gang_start_slices_log2   (gang_start_slices_log2),
      .gang_start_region_start  (gang_start_region_start),
      .gang_start_region_big    (gang_start_region_big),
      .gang_start_region_small  (gang_start_region_small),
      .gang_start_region_split  (gang_start_region_split),
      .gang_start_slot          (gang_start_slot),
      .credit_ok                (credit_ok),
      .credit_checked           (credit_checked),
      .pick_ready               (pick_ready),
      .pick_admit               (pick_admit),
      .pick_channel             (pick_channel),
      .commit_decide            (commit_decide),
      .reserve_valid            (reserve_valid_reg),
      .reserve_channel          (reserve_channel_reg),
      .reserve_mask             (reserve_mask_reg),
      .slot_free                (slot_free),
      .engine_release           (engine_release),
      .allocation_reset         (allocation_reset),
      .out_producer             (out_producer),
      .slot_allocate            (slot_allocate),
      .slot_allocate_index      (slot_allocate_index),
      .slot_allocate_channel    (slot_allocate_channel),
      .slot_allocate_desc       (slot_allocate_desc),
      .slot_allocate_base       (slot_allocate_base),
      .slot_allocate_slices_log2(slot_allocate_slices_log2),
      .slot_allocate_start      (slot_allocate_start),
      .slot_allocate_end        (slot_allocate_end),
      .slot_allocate_size       (slot_allocate_size),
      .slot_allocate_tag        (slot_allocate_tag),
      .slot_allocate_desc_index (slot_allocate_desc_index),
      .gang_start               (gang_start),
      .gang_start_base          (gang_start_base),
      .engine_owned             (engine_owned),
      .engine_gang_base         (engine_gang_base),
      .engine_gang_size_log2    (engine_gang_size_log2),
      .engine_channel           (engine_channel),
      .start_valid              (start_valid),
      .start_channel            (start_channel),
      .start_frame_address      (start_frame_address),
      .start_frame_length       (start_frame_length),
      .start_slices_log2        (start_slices_log2),
      .start_slice_index        (start_slice_index),
      .start_rows               (start_rows),
      .start_bin_cap            (start_bin_cap),
      .start_region_bytes       (start_region_bytes),
      .start_first              (start_first),
      .start_resume             (start_resume),
      .start_save_address       (start_save_address),
      .start_gang_mask          (start_gang_mask),
      .start_gang_base          (start_gang_base),
      .start_watchdog_limit     (start_watchdog_limit),
      .region_valid             (region_valid),
      .region_channel           (region_channel),
      .region_offset            (region_offset),
      .region_bytes             (region_bytes)
  );

  // ---------------------------------------------------------------------------
  // Heads, with a suspended frame ahead of the descriptor slots
  // ---------------------------------------------------------------------------
  wire [  NUM_CHANNELS-1:0] own_ready = head_ready | channel_resumable;
  wire [  NUM_CHANNELS-1:0] own_error = head_error & ~channel_resumable;
  reg  [NUM_CHANNELS*2-1:0] own_slices_log2;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      own_slices_log2[c*2+:2] = channel_resumable[c] ? resume_slices_log2[c*2+:2] :
          head_slices_log2[c*2+:2];
    end
  end

  // ---------------------------------------------------------------------------
  // Free aligned blocks
  // ---------------------------------------------------------------------------
  // Free engines
  reg [`JK_MAX_ENGINES-1:0] engine_free;
  always @(*) begin
    for (e = 0; e < `JK_MAX_ENGINES; e = e + 1) begin
      engine_free[e] = (e < NUM_ENGINES) ? !engine_owned[e%NUM_ENGINES] : 1'b0;
    end
  end

  // Free block sizes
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

  wire [`JK_MAX_ENGINES-1:0] engine_open = engine_free & ~reserve_mask_reg;
  wire [3:0] gang_available = blocks_available(engine_free);
  wire [3:0] gang_open = blocks_available(engine_open);

  // Fewest busy engines per size, counting first the engines whose frames do
  // not qualify for suspension and then all busy engines. Only blocks that
  // lie wholly below NUM_ENGINES count, the lowest on a tie.
  reg [`JK_ENGINE_W-1:0] fewest_base[0:3];
  reg [2*`JK_ENGINE_W+1:0] fewest_count;
  reg [`JK_ENGINE_W:0] block_count;
  reg [`JK_ENGINE_W:0] block_fixed;
  integer log2_size;
  integer block_base;
  always @(*) begin
    for (log2_size = 0; log2_size < 4; log2_size = log2_size + 1) begin
      fewest_base[log2_size] = {`JK_ENGINE_W{1'b0}};
      fewest_count = {(2 * `JK_ENGINE_W + 2) {1'b1}};
      for (
          block_base = 0; block_base < `JK_MAX_ENGINES; block_base = block_base + (1 << log2_size)
      ) begin
        block_count = {(`JK_ENGINE_W + 1) {1'b0}};
        block_fixed = {(`JK_ENGINE_W + 1) {1'b0}};
        for (e = 0; e < NUM_ENGINES; e = e + 1) begin
          if (e >= block_base && e < block_base + (1 << log2_size) && engine_owned[e]) begin
            block_count = block_count + 1'b1;
            if (!engine_qualify[e]) block_fixed = block_fixed + 1'b1;
          end
        end
        if (block_base + (1 << log2_size) <= NUM_ENGINES &&
            {block_fixed, block_count} < fewest_count) begin
          fewest_count = {block_fixed, block_count};
          fewest_base[log2_size] = block_base[`JK_ENGINE_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  // Holder state
  reg holder_enable;
  reg holder_stopped;
  reg holder_head_ready;
  reg holder_ring_blocked;
  reg holder_slot_held;
  reg holder_resumable;
  always @(*) begin
    holder_resumable = 1'b0;
    holder_enable = 1'b0;
    holder_stopped = 1'b0;
    holder_head_ready = 1'b0;
    holder_ring_blocked = 1'b0;
    holder_slot_held = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (reserve_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        holder_enable = channel_enable[c];
        holder_stopped = channel_stopped[c];
        holder_head_ready = own_ready[c];
        holder_ring_blocked = ring_blocked[c];
        holder_slot_held = channel_slot_held[c];
        holder_resumable = channel_resumable[c];
      end
    end
  end

  // Pool room
  // The last pool slot is kept for the holder while it needs one.
  wire pool_keep = reserve_valid_reg && holder_slot_held;
  wire pool_room_holder = pool_used < POOL[POOL_COUNT_W-1:0];
  wire pool_room_other = (pool_used + {{(POOL_COUNT_W - 1) {1'b0}}, pool_keep}) <
      POOL[POOL_COUNT_W-1:0];

  // Channel state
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
      channel_ready[c] = channel_resumable[c] ? run : (run && channel_enable[c] &&
          !channel_stopped[c] && head_ready[c] && credit_ok[c] && !channel_full[c] &&
          (!channel_slot_held[c] || (is_holder[c] ? pool_room_holder : pool_room_other)));
      fits_free[c] = own_error[c] || gang_available[own_slices_log2[c*2+:2]];
      selectable[c] = channel_ready[c] && (!reserve_valid_reg ||
          (!is_holder[c] && (own_error[c] || gang_open[own_slices_log2[c*2+:2]])));
      // The claimed size is the reserved one while no claim is under way, and
      // no pick is made during a claim.
      taker[c] = reserve_valid_reg && !transfer_busy && channel_ready[c] && !is_holder[c] && !own_error[c] &&
          deficit_positive[c] && !fits_free[c] &&
          (own_slices_log2[c*2+:2] > claim_size_reg);
      if (is_holder[c] && channel_ready[c] && fits_free[c]) begin
        holder_go = 1'b1;
      end
    end
  end

  // Eligible channels
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      eligible[c] = taker[c] || (selectable[c] && (deficit_positive[c] || own_error[c]));
    end
  end

  // Widest gang first
  reg [             3:1] width_present;
  reg [             1:0] widest;
  reg [NUM_CHANNELS-1:0] candidate;
  always @(*) begin
    width_present = 3'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (eligible[c] && !own_error[c]) begin
        case (own_slices_log2[c*2+:2])
          2'd3: width_present[3] = 1'b1;
          2'd2: width_present[2] = 1'b1;
          2'd1: width_present[1] = 1'b1;
          default: ;
        endcase
      end
    end
    widest = width_present[3] ? 2'd3 : width_present[2] ? 2'd2 : width_present[1] ? 2'd1 : 2'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      candidate[c] = eligible[c] && (own_error[c] || own_slices_log2[c*2+:2] == widest);
    end
  end

  // Round-robin pointer
  reg [`JK_CHANNEL_W-1:0] pick_lowest;
  reg [`JK_CHANNEL_W-1:0] pick_lowest_above;
  reg [ NUM_CHANNELS-1:0] pick_above;
  reg [`JK_CHANNEL_W-1:0] rotate_channel;
  reg                     pick_found;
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

  // Admit or reserve
  wire [CHANNEL_INDEX_W-1:0] rotate_index = rotate_channel[CHANNEL_INDEX_W-1:0];
  wire       pick_fits = holder_go ||
      (reserve_valid_reg ? !taker[rotate_index] : fits_free[rotate_index]);
  wire [1:0] pick_size = own_slices_log2[rotate_channel*2+:2];

  // A reservation is claimed in the pick cycle and its block chosen in the
  // next, when no pick is made, because the pick and the block choice
  // together miss the clock.
  reg claim_reg;
  reg [`JK_CHANNEL_W-1:0] claim_channel_reg;
  wire pick_fire = pick_ready && pick_found && !claim_reg;
  wire pick_reserve = pick_fire && !pick_fits;
  wire [3:0] claim_count = 4'd1 << claim_size_reg;
  wire [`JK_MAX_ENGINES-1:0] claim_mask =
      (8'hFF >> (4'd8 - claim_count)) << fewest_base[claim_size_reg];

  assign pick_admit = pick_fire && pick_fits;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pick_reg <= {`JK_CHANNEL_W{1'b0}};
    end else if (pick_fire) begin
      last_pick_reg <= pick_channel;
    end
  end

  // Credit requests and holds
  // A head still in its output-ring check counts as ready, because the check
  // ends within NUM_CHANNELS + `JK_CREDIT_STAGES + 1 cycles.
  assign credit_request = selectable & ~own_error;
  assign credit_hold = ({NUM_CHANNELS{run}} & channel_enable & ~channel_stopped & ~ring_blocked &
      (((channel_ready | (head_ready & ~credit_checked)) & ~head_error) | is_holder)) |
      ({NUM_CHANNELS{run}} & channel_resumable);
  assign ring_blocked = head_ready & credit_checked & ~credit_ok & ~channel_resumable;

  // ---------------------------------------------------------------------------
  // Head-of-line reservation
  // ---------------------------------------------------------------------------
  // The reservation is dropped as soon as its holder can't start for a reason
  // other than engines. Waits on the holder's own frames in flight and on the
  // frame slots keep it, and a takeover keeps the old block until the new one
  // is claimed.
  wire chosen_holder = reserve_valid_reg && (reserve_channel_reg == head_take_channel);
  wire holder_start = head_take && chosen_holder;
  // A suspended holder keeps the reservation through a disable, a stop that
  // does not discard it and a full output ring
  wire holder_cancel = reserve_valid_reg && (!run || (!holder_resumable && (!holder_enable ||
      holder_stopped || !holder_head_ready || holder_ring_blocked)));

  // Claim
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

  // Reserved block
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

  // ---------------------------------------------------------------------------
  // Head frame
  // ---------------------------------------------------------------------------
  // A pick made beside a reservation is not the head, because the holder stays
  // the head until a wider head takes the reservation over.
  reg head_valid_reg;
  reg [`JK_CHANNEL_W-1:0] head_channel_reg;
  reg [1:0] head_size_reg;
  wire [CHANNEL_INDEX_W-1:0] pick_index = pick_channel[CHANNEL_INDEX_W-1:0];
  wire pick_desc = own_error[pick_index];

  wire head_commit = commit_decide && (head_take_channel == head_channel_reg) &&
      (head_take || !chosen_holder);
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

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign reserve_valid = reserve_valid_reg;
  assign reserve_channel = reserve_channel_reg;
  assign reserve_mask = reserve_mask_reg;
  assign head_valid = head_valid_reg;
  assign head_channel = head_channel_reg;
  assign head_size_log2 = head_size_reg;

endmodule

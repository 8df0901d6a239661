// =============================================================================
// jk_sched_proof.sv
// Proof properties of the scheduler's gangs and reservation
// =============================================================================

module jk_sched_proof #(
    parameter NUM_ENGINES  = 4,
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [  NUM_ENGINES-1:0] engine_owned,
    input wire [NUM_ENGINES*3-1:0] engine_gang_base,
    input wire [NUM_ENGINES*2-1:0] engine_gang_size_log2,
    input wire                     reserve_valid,
    input wire [              3:0] reserve_channel,
    input wire [              7:0] reserve_mask,
    input wire                     slot_allocate,
    input wire                     slot_allocate_desc,
    input wire [              3:0] slot_allocate_channel,
    input wire [              2:0] slot_allocate_base,
    input wire [              1:0] slot_allocate_slices_log2,
    input wire                     holder_ready,
    input wire [              1:0] holder_size
);

  // Cycles from a free block to the reserved head's commit
  localparam START_LIMIT = 16;

  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Gang exclusivity
  // ---------------------------------------------------------------------------
  wire [7:0] owned_wide = {{(8 - NUM_ENGINES) {1'b0}}, engine_owned};

  function automatic [7:0] block_mask;
    input [2:0] base;
    input [1:0] size_log2;
    begin
      block_mask = ((9'd1 << (4'd1 << size_log2)) - 9'd1) << base;
    end
  endfunction

  // Every owned engine lies in an aligned block below NUM_ENGINES whose
  // engines are all owned with the same base and size
  reg [NUM_ENGINES-1:0] gang_whole;
  integer e;
  integer j;
  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      gang_whole[e] = 1'b1;
      if (engine_owned[e]) begin
        if ((engine_gang_base[e*3+:3] & ((3'd1 << engine_gang_size_log2[e*2+:2]) - 3'd1)) != 3'd0)
          gang_whole[e] = 1'b0;
        if (!block_mask(engine_gang_base[e*3+:3], engine_gang_size_log2[e*2+:2]) [e])
          gang_whole[e] = 1'b0;
        if ((block_mask(
                engine_gang_base[e*3+:3], engine_gang_size_log2[e*2+:2]
            ) >> NUM_ENGINES) != 8'd0)
          gang_whole[e] = 1'b0;
        for (j = 0; j < NUM_ENGINES; j = j + 1) begin
          if (block_mask(
                  engine_gang_base[e*3+:3], engine_gang_size_log2[e*2+:2]
              ) [j] && (!engine_owned[j] || engine_gang_base[j*3+:3] != engine_gang_base[e*3+:3] ||
                        engine_gang_size_log2[j*2+:2] != engine_gang_size_log2[e*2+:2]))
            gang_whole[e] = 1'b0;
        end
      end
    end
  end

  wire [7:0] placed_mask = block_mask(slot_allocate_base, slot_allocate_slices_log2);
  wire placed = slot_allocate && !slot_allocate_desc;
  wire holder_placed = placed && reserve_valid && slot_allocate_channel == reserve_channel;

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      gang_exclusive : assert (&gang_whole);
      placed_on_free :
      assert (!placed || ((placed_mask & owned_wide) == 8'd0 &&
                                           (placed_mask >> NUM_ENGINES) == 8'd0));
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation
  // ---------------------------------------------------------------------------
  reg aligned_reserve;
  integer size;
  always @(*) begin
    aligned_reserve = 1'b0;
    for (size = 0; size < 4; size = size + 1) begin
      for (e = 0; e < 8; e = e + (1 << size)) begin
        if (reserve_mask == block_mask(e[2:0], size[1:0])) aligned_reserve = 1'b1;
      end
    end
  end

  function automatic [3:0] block_count;
    input [7:0] mask;
    integer i;
    begin
      block_count = 4'd0;
      for (i = 0; i < 8; i = i + 1) block_count = block_count + {3'd0, mask[i]};
    end
  endfunction

  reg       reserve_valid_last = 1'b0;
  reg [3:0] reserve_channel_last;
  reg [7:0] reserve_mask_last;
  always @(posedge clk) begin
    reserve_valid_last   <= rst_n && reserve_valid;
    reserve_channel_last <= reserve_channel;
    reserve_mask_last    <= reserve_mask;
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      // One aligned block, present exactly while reserved, held by one channel
      reserve_block :
      assert (reserve_valid ? (aligned_reserve && (reserve_mask >> NUM_ENGINES) == 8'd0 &&
                                               reserve_channel < NUM_CHANNELS) :
                                              reserve_mask == 8'd0);
      // A standing reservation keeps its holder and block, or passes to
      // another channel's wider block, so at most one exists
      reserve_single :
      assert (!(reserve_valid_last && reserve_valid) ||
                               (reserve_channel == reserve_channel_last &&
                                reserve_mask == reserve_mask_last) ||
                               (reserve_channel != reserve_channel_last &&
                                block_count(reserve_mask) > block_count(reserve_mask_last)));
      // No other frame is placed on a reserved engine
      reserve_kept : assert (!placed || holder_placed || (placed_mask & reserve_mask) == 8'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Progress: consecutive cycles in which the holder may be admitted and an
  // aligned block of its size is free
  // ---------------------------------------------------------------------------
  // A free aligned block of the holder's size below NUM_ENGINES
  reg holder_fits;
  integer block_base;
  always @(*) begin
    holder_fits = 1'b0;
    for (block_base = 0; block_base < NUM_ENGINES; block_base = block_base + 1) begin
      if ((block_base & ((1 << holder_size) - 1)) == 0 && (block_mask(
              block_base[2:0], holder_size
          ) >> NUM_ENGINES) == 8'd0 && (block_mask(
              block_base[2:0], holder_size
          ) & owned_wide) == 8'd0)
        holder_fits = 1'b1;
    end
  end

  reg [4:0] free_wait_reg = 5'd0;
  always @(posedge clk) begin
    if (!rst_n || !reserve_valid || holder_placed || !holder_ready || !holder_fits) begin
      free_wait_reg <= 5'd0;
    end else if (free_wait_reg != 5'd31) begin
      free_wait_reg <= free_wait_reg + 5'd1;
    end
  end

`ifdef JK_FORMAL_PROGRESS
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      reserve_progress : assert (free_wait_reg <= START_LIMIT);
    end
  end
`endif

`ifdef JK_FORMAL_COVER
  // ---------------------------------------------------------------------------
  // Reachability of the proved states
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      cover_wide_gang :
      cover (engine_owned == {NUM_ENGINES{1'b1}} && engine_gang_size_log2[1:0] != 2'd0);
    end
  end
`endif

endmodule

bind jk_sched jk_sched_proof #(
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS)
) proof (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .engine_owned             (engine_owned),
    .engine_gang_base         (engine_gang_base),
    .engine_gang_size_log2    (engine_gang_size_log2),
    .reserve_valid            (reserve_valid),
    .reserve_channel          (reserve_channel),
    .reserve_mask             (reserve_mask),
    .slot_allocate            (slot_allocate),
    .slot_allocate_desc       (slot_allocate_desc),
    .slot_allocate_channel    (slot_allocate_channel),
    .slot_allocate_base       (slot_allocate_base),
    .slot_allocate_slices_log2(slot_allocate_slices_log2),
    .holder_ready             (admit.channel_ready[reserve_channel]),
    .holder_size              (slot_slices_log2[reserve_channel*2+:2])
);

// =============================================================================
// jk_sched_fetch.v
// Descriptor fetch, head slots and descriptor checks
// =============================================================================

`include "jk_defs.vh"

module jk_sched_fetch #(
    parameter NUM_CHANNELS  = 16,
    parameter GANG_LOG2_MAX = 3
) (
    input wire clk,
    input wire rst_n,

    // Channel configuration
    input wire [       NUM_CHANNELS-1:0] channel_enable,
    input wire [    NUM_CHANNELS*40-1:0] desc_base,
    input wire [     NUM_CHANNELS*4-1:0] desc_size_log2,
    input wire [    NUM_CHANNELS*16-1:0] desc_producer,
    input wire [       NUM_CHANNELS-1:0] desc_consumer_write,
    input wire [                   31:0] config_write_value,
    input wire [`JK_MAX_CHANNELS*28-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*28-1:0] window_limit,
    input wire [ `JK_MAX_CHANNELS*5-1:0] ring_size_log2,

    // Descriptor read requester
    output wire                     m_read_valid,
    input  wire                     m_read_ready,
    output wire [   `JK_ADDR_W-1:0] m_read_address,
    output wire                     m_read_beats,
    output wire [`JK_CHANNEL_W-1:0] m_read_channel,

    // Read return bus
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [ `JK_AXI_DATA_W-1:0] return_data,
    input wire                       return_poison,

    // Head slots
    output wire [NUM_CHANNELS-1:0] head_ready,
    output wire [NUM_CHANNELS-1:0] head_error,
    output wire [NUM_CHANNELS*2-1:0] head_slices_log2,
    output wire [NUM_CHANNELS*32-1:0] head_total,

    input  wire                     head_read_enable,
    input  wire [`JK_CHANNEL_W-1:0] head_read_channel,
    output wire [   `JK_ADDR_W-1:0] head_read_address,
    output wire [             31:0] head_read_length,
    output wire [    `JK_ROW_W-1:0] head_read_rows,
    output wire [             31:0] head_read_tag,
    output wire [             15:0] head_read_index,
    output wire [             31:0] head_read_region_big,
    output wire [             31:0] head_read_region_small,

    input wire                     head_take,
    input wire [`JK_CHANNEL_W-1:0] head_take_channel,

    output wire [NUM_CHANNELS*16-1:0] desc_consumer,
    output wire [   NUM_CHANNELS-1:0] fetch_busy,
    output wire [   NUM_CHANNELS-1:0] desc_queued
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam OUTSTANDING_DEPTH = 8;
  localparam RAW_W = `JK_ADDR_W + 32 + `JK_ROW_W + 32 + 16;
  localparam REGION_W = 64;
  localparam [1:0] HEAD_AGE_READY = 2'd3;
  localparam [`JK_ROW_W-1:0] ROWS_MAX = `JK_MAX_ROWS;
  // Bit s is set when a gang of 2^s engines exists
  localparam [3:0] SLICES_LEGAL = (4'd2 << GANG_LOG2_MAX) - 4'd1;

  integer                    c;

  // ---------------------------------------------------------------------------
  // Per-channel state
  // ---------------------------------------------------------------------------
  reg     [            15:0] consumer_reg   [0:NUM_CHANNELS-1];
  reg     [NUM_CHANNELS-1:0] pending_reg;
  reg     [NUM_CHANNELS-1:0] discard_reg;
  reg     [NUM_CHANNELS-1:0] head_valid_reg;
  reg     [NUM_CHANNELS-1:0] head_error_reg;
  reg     [             1:0] head_age_reg   [0:NUM_CHANNELS-1];
  reg     [             1:0] head_slices_reg[0:NUM_CHANNELS-1];
  reg     [            31:0] head_total_reg [0:NUM_CHANNELS-1];

  // ---------------------------------------------------------------------------
  // Fetch selection
  // ---------------------------------------------------------------------------
  reg     [NUM_CHANNELS-1:0] queued;
  reg     [NUM_CHANNELS-1:0] want_fetch;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      queued[c] = desc_producer[c*16+:16] != consumer_reg[c];
      want_fetch[c] = channel_enable[c] && !pending_reg[c] && !head_valid_reg[c] && queued[c];
    end
  end

  reg [`JK_CHANNEL_W-1:0] last_pick_reg;
  reg [`JK_CHANNEL_W-1:0] pick_channel;
  reg                     pick_found;
  reg [ NUM_CHANNELS-1:0] pick_above;
  reg [`JK_CHANNEL_W-1:0] pick_lowest;
  reg [`JK_CHANNEL_W-1:0] pick_lowest_above;

  // Round robin: the lowest requester above the last pick, else the lowest
  always @(*) begin
    pick_lowest = {`JK_CHANNEL_W{1'b0}};
    pick_lowest_above = {`JK_CHANNEL_W{1'b0}};
    for (c = NUM_CHANNELS - 1; c >= 0; c = c - 1) begin
      pick_above[c] = want_fetch[c] && (c[`JK_CHANNEL_W-1:0] > last_pick_reg);
      if (want_fetch[c]) pick_lowest = c[`JK_CHANNEL_W-1:0];
      if (pick_above[c]) pick_lowest_above = c[`JK_CHANNEL_W-1:0];
    end
    pick_found   = |want_fetch;
    pick_channel = (|pick_above) ? pick_lowest_above : pick_lowest;
  end

  wire order_s_ready;
  wire order_m_valid;
  wire [`JK_CHANNEL_W-1:0] order_m_data;

  // Pick, entry offset, then the address add, one stage each
  reg stage_valid_reg;
  reg [`JK_CHANNEL_W-1:0] stage_channel_reg;
  reg offset_valid_reg;
  reg [`JK_CHANNEL_W-1:0] offset_channel_reg;
  reg [39:0] offset_base_reg;
  reg [20:0] offset_bytes_reg;
  reg request_valid_reg;
  reg [`JK_ADDR_W-1:0] request_address_reg;
  reg [`JK_CHANNEL_W-1:0] request_channel_reg;

  wire pick_fire = pick_found && order_s_ready && !stage_valid_reg;
  wire offset_advance = offset_valid_reg && (!request_valid_reg || m_read_ready);
  wire stage_advance = stage_valid_reg && (!offset_valid_reg || offset_advance);

  // Entry of the consumer index
  reg [15:0] stage_consumer;
  reg [3:0] stage_size;
  reg [39:0] stage_base;
  always @(*) begin
    stage_consumer = 16'd0;
    stage_size = 4'd0;
    stage_base = 40'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (stage_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        stage_consumer = consumer_reg[c];
        stage_size = desc_size_log2[c*4+:4];
        stage_base = desc_base[c*40+:40];
      end
    end
  end
  wire [15:0] stage_entry = stage_consumer & ~(16'hFFFF << stage_size);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pick_reg       <= {`JK_CHANNEL_W{1'b0}};
      stage_valid_reg     <= 1'b0;
      stage_channel_reg   <= {`JK_CHANNEL_W{1'b0}};
      offset_valid_reg    <= 1'b0;
      offset_channel_reg  <= {`JK_CHANNEL_W{1'b0}};
      offset_base_reg     <= 40'd0;
      offset_bytes_reg    <= 21'd0;
      request_valid_reg   <= 1'b0;
      request_address_reg <= {`JK_ADDR_W{1'b0}};
      request_channel_reg <= {`JK_CHANNEL_W{1'b0}};
    end else begin
      if (pick_fire) begin
        last_pick_reg     <= pick_channel;
        stage_valid_reg   <= 1'b1;
        stage_channel_reg <= pick_channel;
      end else if (stage_advance) begin
        stage_valid_reg <= 1'b0;
      end
      if (stage_advance) begin
        offset_valid_reg   <= 1'b1;
        offset_channel_reg <= stage_channel_reg;
        offset_base_reg    <= stage_base;
        offset_bytes_reg   <= {stage_entry, 5'd0};
      end else if (offset_advance) begin
        offset_valid_reg <= 1'b0;
      end
      if (offset_advance) begin
        request_valid_reg   <= 1'b1;
        request_address_reg <= offset_base_reg + {19'd0, offset_bytes_reg};
        request_channel_reg <= offset_channel_reg;
      end else if (m_read_ready) begin
        request_valid_reg <= 1'b0;
      end
    end
  end

  assign m_read_valid   = request_valid_reg;
  assign m_read_address = request_address_reg;
  assign m_read_beats   = 1'b0;
  assign m_read_channel = request_channel_reg;

  // Return order of descriptor reads
  wire descriptor_return = return_valid && (return_kind == `JK_READ_DESCRIPTOR);

  jk_fifo #(
      .WIDTH(`JK_CHANNEL_W),
      .DEPTH(OUTSTANDING_DEPTH)
  ) order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pick_fire),
      .s_ready(order_s_ready),
      .s_data (pick_channel),
      .m_valid(order_m_valid),
      .m_ready(descriptor_return),
      .m_data (order_m_data),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Check pipeline
  // ---------------------------------------------------------------------------
  // Stage 1: capture the descriptor
  reg                      capture_valid_reg;
  reg  [`JK_CHANNEL_W-1:0] capture_channel_reg;
  reg                      capture_poison_reg;
  reg  [   `JK_ADDR_W-1:0] capture_address_reg;
  reg  [             31:0] capture_length_reg;
  reg  [              1:0] capture_slices_reg;
  reg  [    `JK_ROW_W-1:0] capture_rows_reg;
  reg  [             31:0] capture_budget_reg;
  reg  [             27:0] capture_window_base_reg;
  reg  [             28:0] capture_window_end_reg;
  reg  [              4:0] capture_ring_reg;

  wire [             31:0] return_word0 = return_data[31:0];
  wire [             31:0] return_word1 = return_data[63:32];
  wire [             31:0] return_word2 = return_data[95:64];
  wire [             31:0] return_word3 = return_data[127:96];
  wire [             31:0] return_word4 = return_data[159:128];
  wire [             31:0] return_word5 = return_data[191:160];
  wire [   `JK_ADDR_W-1:0] return_address = {return_word1[7:0], return_word0};

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg       <= 1'b0;
      capture_channel_reg     <= {`JK_CHANNEL_W{1'b0}};
      capture_poison_reg      <= 1'b0;
      capture_address_reg     <= {`JK_ADDR_W{1'b0}};
      capture_length_reg      <= 32'd0;
      capture_slices_reg      <= 2'd0;
      capture_rows_reg        <= {`JK_ROW_W{1'b0}};
      capture_budget_reg      <= 32'd0;
      capture_window_base_reg <= 28'd0;
      capture_window_end_reg  <= 29'd0;
      capture_ring_reg        <= 5'd0;
    end else begin
      capture_valid_reg <= descriptor_return;
      if (descriptor_return) begin
        capture_channel_reg <= order_m_data;
        capture_poison_reg <= return_poison;
        capture_address_reg <= return_address;
        capture_length_reg <= return_word2;
        capture_slices_reg      <= return_poison ? 2'd0 :
            return_word3[`JK_DESC_SLICES_MSB:`JK_DESC_SLICES_LSB];
        capture_rows_reg <= return_word3[`JK_DESC_ROWS_MSB:`JK_DESC_ROWS_LSB];
        capture_budget_reg <= return_word4;
        capture_window_base_reg <= window_base[order_m_data*28+:28];
        capture_window_end_reg <= {1'b0, window_limit[order_m_data*28+:28]} + 29'd1;
        capture_ring_reg <= ring_size_log2[order_m_data*5+:5];
      end
    end
  end

  // Raw fields go to the head memory at capture; the region sizes follow.
  // A poisoned beat gives no tag, because its data is undefined.
  reg [15:0] return_index;
  always @(*) begin
    return_index = 16'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (order_m_data == c[`JK_CHANNEL_W-1:0]) begin
        return_index = consumer_reg[c];
      end
    end
  end

  wire [RAW_W-1:0] raw_write_data = {
    return_address,
    return_word2,
    return_word3[`JK_DESC_ROWS_MSB:`JK_DESC_ROWS_LSB],
    return_poison ? 32'd0 : return_word5,
    return_index
  };

  // Stage 2: field checks, window bounds, row split
  reg decode_valid_reg;
  reg [`JK_CHANNEL_W-1:0] decode_channel_reg;
  reg decode_fields_ok_reg;
  reg decode_low_ok_reg;
  reg [20:0] decode_end_low_reg;
  reg [19:0] decode_address_high_reg;
  reg [11:0] decode_length_high_reg;
  reg [28:0] decode_window_end_reg;
  reg [1:0] decode_slices_reg;
  reg [`JK_ROW_W-1:0] decode_rows_big_reg;
  reg [`JK_ROW_W-1:0] decode_rows_small_reg;
  reg [2:0] decode_split_reg;
  reg [31:0] decode_budget_reg;
  reg [4:0] decode_ring_reg;

  wire [3:0] capture_slice_count = 4'd1 << capture_slices_reg;
  wire [31:0] capture_length_min = 32'd64 + 32'd40 * {28'd0, capture_slice_count};
  wire [`JK_ROW_W-1:0] capture_rows_short = capture_rows_reg >> capture_slices_reg;
  wire [2:0] capture_split = capture_rows_reg[2:0] & (capture_slice_count[2:0] - 3'd1);
  wire capture_fields_ok = !capture_poison_reg && (capture_address_reg[5:0] == 6'd0) &&
      SLICES_LEGAL[capture_slices_reg] && (capture_rows_reg != {`JK_ROW_W{1'b0}}) &&
      (capture_rows_reg <= ROWS_MAX) && (capture_budget_reg != 32'd0) &&
      (capture_length_reg >= capture_length_min);

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg        <= 1'b0;
      decode_channel_reg      <= {`JK_CHANNEL_W{1'b0}};
      decode_fields_ok_reg    <= 1'b0;
      decode_low_ok_reg       <= 1'b0;
      decode_end_low_reg      <= 21'd0;
      decode_address_high_reg <= 20'd0;
      decode_length_high_reg  <= 12'd0;
      decode_window_end_reg   <= 29'd0;
      decode_slices_reg       <= 2'd0;
      decode_rows_big_reg     <= {`JK_ROW_W{1'b0}};
      decode_rows_small_reg   <= {`JK_ROW_W{1'b0}};
      decode_split_reg        <= 3'd0;
      decode_budget_reg       <= 32'd0;
      decode_ring_reg         <= 5'd0;
    end else begin
      decode_valid_reg <= capture_valid_reg;
      if (capture_valid_reg) begin
        decode_channel_reg <= capture_channel_reg;
        decode_fields_ok_reg <= capture_fields_ok;
        decode_low_ok_reg <= capture_address_reg >= {capture_window_base_reg, 12'd0};
        decode_end_low_reg <= {1'b0, capture_address_reg[19:0]} + {1'b0, capture_length_reg[19:0]};
        decode_address_high_reg <= capture_address_reg[39:20];
        decode_length_high_reg <= capture_length_reg[31:20];
        decode_window_end_reg <= capture_window_end_reg;
        decode_slices_reg <= capture_slices_reg;
        decode_rows_big_reg   <= capture_rows_short + {{(`JK_ROW_W - 1) {1'b0}}, capture_split != 3'd0};
        decode_rows_small_reg <= capture_rows_short;
        decode_split_reg <= capture_split;
        decode_budget_reg <= capture_budget_reg;
        decode_ring_reg <= capture_ring_reg;
      end
    end
  end

  // Stages 3 to 9 carry the same side fields
  localparam LAST_STAGE = 7;
  reg [LAST_STAGE:1] side_valid_reg;
  reg [`JK_CHANNEL_W-1:0] side_channel_reg[1:LAST_STAGE];
  reg [LAST_STAGE:1] side_ok_reg;
  reg [1:0] side_slices_reg[1:LAST_STAGE];
  reg [2:0] side_split_reg[1:LAST_STAGE];
  reg [4:0] side_ring_reg[1:LAST_STAGE];

  // The window end is added in two halves, in stage 2 and stage 3, and
  // compared in stage 4 in whole pages of the window
  reg [28:0] end_page_reg;
  reg end_aligned_reg;
  reg [28:0] window_end_page_reg;
  wire [20:0] end_high = {1'b0, decode_address_high_reg} + {9'd0, decode_length_high_reg} +
      {20'd0, decode_end_low_reg[20]};
  wire end_fits = (end_page_reg < window_end_page_reg) ||
      (end_page_reg == window_end_page_reg && end_aligned_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      end_page_reg        <= 29'd0;
      end_aligned_reg     <= 1'b0;
      window_end_page_reg <= 29'd0;
    end else begin
      end_page_reg        <= {end_high, decode_end_low_reg[19:12]};
      end_aligned_reg     <= decode_end_low_reg[11:0] == 12'd0;
      window_end_page_reg <= decode_window_end_reg;
    end
  end

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= {LAST_STAGE{1'b0}};
      side_ok_reg    <= {LAST_STAGE{1'b0}};
      for (k = 1; k <= LAST_STAGE; k = k + 1) begin
        side_channel_reg[k] <= {`JK_CHANNEL_W{1'b0}};
        side_slices_reg[k]  <= 2'd0;
        side_split_reg[k]   <= 3'd0;
        side_ring_reg[k]    <= 5'd0;
      end
    end else begin
      side_valid_reg[1] <= decode_valid_reg;
      side_channel_reg[1] <= decode_channel_reg;
      side_ok_reg[1] <= decode_fields_ok_reg && decode_low_ok_reg;
      side_slices_reg[1] <= decode_slices_reg;
      side_split_reg[1] <= decode_split_reg;
      side_ring_reg[1] <= decode_ring_reg;
      for (k = 2; k <= LAST_STAGE; k = k + 1) begin
        side_valid_reg[k]   <= side_valid_reg[k-1];
        side_channel_reg[k] <= side_channel_reg[k-1];
        side_ok_reg[k]      <= side_ok_reg[k-1] && (k != 2 || end_fits);
        side_slices_reg[k]  <= side_slices_reg[k-1];
        side_split_reg[k]   <= side_split_reg[k-1];
        side_ring_reg[k]    <= side_ring_reg[k-1];
      end
    end
  end

  // Stage 3: rows times budget, the shifted budgets reduced to a sum and a
  // carry word. Stages 4 and 5 add the two words in halves, because a ripple
  // add of 39 bits misses the clock.
  localparam PRODUCT_W = 39;
  localparam PRODUCT_LOW_W = 20;
  localparam PRODUCT_HIGH_W = PRODUCT_W - PRODUCT_LOW_W;

  function automatic [PRODUCT_W-1:0] budget_term;
    input [31:0] budget;
    input bit_set;
    input [2:0] shift;
    begin
      budget_term = bit_set ? ({7'd0, budget} << shift) : {PRODUCT_W{1'b0}};
    end
  endfunction

  function automatic [2*PRODUCT_W-1:0] carry_save;
    input [PRODUCT_W-1:0] x;
    input [PRODUCT_W-1:0] y;
    input [PRODUCT_W-1:0] z;
    begin
      carry_save = {x ^ y ^ z, ((x & y) | (x & z) | (y & z)) << 1};
    end
  endfunction

  // Seven terms in four levels of carry-save adders
  function automatic [2*PRODUCT_W-1:0] product_words;
    input [31:0] budget;
    input [`JK_ROW_W-1:0] rows;
    reg [2*PRODUCT_W-1:0] first;
    reg [2*PRODUCT_W-1:0] second;
    reg [2*PRODUCT_W-1:0] third;
    reg [2*PRODUCT_W-1:0] fourth;
    begin
      first = carry_save(
          budget_term(
              budget, rows[0], 3'd0
          ),
          budget_term(
              budget, rows[1], 3'd1
          ),
          budget_term(
              budget, rows[2], 3'd2)
      );
      second = carry_save(
          budget_term(
              budget, rows[3], 3'd3
          ),
          budget_term(
              budget, rows[4], 3'd4
          ),
          budget_term(
              budget, rows[5], 3'd5)
      );
      third = carry_save(first[2*PRODUCT_W-1:PRODUCT_W], first[PRODUCT_W-1:0],
                         second[2*PRODUCT_W-1:PRODUCT_W]);
      fourth =
          carry_save(third[2*PRODUCT_W-1:PRODUCT_W], third[PRODUCT_W-1:0], second[PRODUCT_W-1:0]);
      product_words = carry_save(fourth[2*PRODUCT_W-1:PRODUCT_W], fourth[PRODUCT_W-1:0],
                                 budget_term(budget, rows[6], 3'd6));
    end
  endfunction

  reg [2*PRODUCT_W-1:0] big_words_reg;
  reg [2*PRODUCT_W-1:0] small_words_reg;

  // Stage 4 and 5: the product
  reg [PRODUCT_LOW_W:0] big_low_reg;
  reg [PRODUCT_LOW_W:0] small_low_reg;
  reg [2*PRODUCT_HIGH_W-1:0] big_high_reg;
  reg [2*PRODUCT_HIGH_W-1:0] small_high_reg;
  reg [PRODUCT_W-1:0] big_product_reg;
  reg [PRODUCT_W-1:0] small_product_reg;

  function automatic [PRODUCT_W-1:0] joined_sum;
    input [PRODUCT_LOW_W:0] low;
    input [2*PRODUCT_HIGH_W-1:0] high;
    begin
      joined_sum = {
        high[2*PRODUCT_HIGH_W-1:PRODUCT_HIGH_W] + high[PRODUCT_HIGH_W-1:0] +
            {{(PRODUCT_HIGH_W - 1) {1'b0}}, low[PRODUCT_LOW_W]},
        low[PRODUCT_LOW_W-1:0]
      };
    end
  endfunction

  // Stage 6: region sizes in whole lines, held at 2^32 bytes, which no ring
  // reaches, so that the later sums stay narrow
  localparam [32:0] REGION_CLAMP = 33'h1_0000_0000;
  reg  [32:0] big_region_reg;
  reg  [32:0] small_region_reg;
  reg  [ 3:0] short_count_reg;
  wire [32:0] big_lines = big_product_reg[38:6] + {32'd0, |big_product_reg[5:0]};
  wire [32:0] small_lines = small_product_reg[38:6] + {32'd0, |small_product_reg[5:0]};
  wire [ 3:0] stage5_count = 4'd1 << side_slices_reg[3];

  // Stage 7: long and short slices scaled by their counts, with the entry,
  // again as a sum and a carry word. Stages 8 and 9 add the two in halves.
  localparam [PRODUCT_W-1:0] ENTRY_TERM = `JK_COMPLETION_BYTES;

  function automatic [PRODUCT_W-1:0] region_term;
    input [32:0] region;
    input bit_set;
    input [1:0] shift;
    begin
      region_term = bit_set ? ({6'd0, region} << shift) : {PRODUCT_W{1'b0}};
    end
  endfunction

  function automatic [2*PRODUCT_W-1:0] total_words;
    input [32:0] long_region;
    input [32:0] short_region;
    input [2:0] long_count;
    input [3:0] short_count;
    reg [2*PRODUCT_W-1:0] first;
    reg [2*PRODUCT_W-1:0] second;
    reg [2*PRODUCT_W-1:0] third;
    reg [2*PRODUCT_W-1:0] fourth;
    reg [2*PRODUCT_W-1:0] fifth;
    begin
      first = carry_save(
          region_term(
              long_region, long_count[0], 2'd0
          ),
          region_term(
              long_region, long_count[1], 2'd1
          ),
          region_term(
              long_region, long_count[2], 2'd2)
      );
      second = carry_save(
          region_term(
              short_region, short_count[0], 2'd0
          ),
          region_term(
              short_region, short_count[1], 2'd1
          ),
          region_term(
              short_region, short_count[2], 2'd2)
      );
      third = carry_save(first[2*PRODUCT_W-1:PRODUCT_W], first[PRODUCT_W-1:0],
                         second[2*PRODUCT_W-1:PRODUCT_W]);
      fourth = carry_save(second[PRODUCT_W-1:0], region_term(short_region, short_count[3], 2'd3),
                          ENTRY_TERM);
      fifth = carry_save(third[2*PRODUCT_W-1:PRODUCT_W], third[PRODUCT_W-1:0],
                         fourth[2*PRODUCT_W-1:PRODUCT_W]);
      total_words =
          carry_save(fifth[2*PRODUCT_W-1:PRODUCT_W], fifth[PRODUCT_W-1:0], fourth[PRODUCT_W-1:0]);
    end
  endfunction

  reg [2*PRODUCT_W-1:0] total_words_reg;
  reg [PRODUCT_LOW_W:0] total_low_reg;
  reg [2*PRODUCT_HIGH_W-1:0] total_high_reg;
  reg [31:0] big_keep_reg[7:8];
  reg [31:0] small_keep_reg[7:8];
  wire [PRODUCT_W-1:0] total_sum = joined_sum(total_low_reg, total_high_reg);

  // Stage 9: whole reservation
  reg [36:0] total_bytes_reg;
  reg [31:0] total_big_reg;
  reg [31:0] total_small_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      big_words_reg     <= {2 * PRODUCT_W{1'b0}};
      small_words_reg   <= {2 * PRODUCT_W{1'b0}};
      big_low_reg       <= {(PRODUCT_LOW_W + 1) {1'b0}};
      small_low_reg     <= {(PRODUCT_LOW_W + 1) {1'b0}};
      big_high_reg      <= {2 * PRODUCT_HIGH_W{1'b0}};
      small_high_reg    <= {2 * PRODUCT_HIGH_W{1'b0}};
      big_product_reg   <= {PRODUCT_W{1'b0}};
      small_product_reg <= {PRODUCT_W{1'b0}};
      big_region_reg    <= 33'd0;
      small_region_reg  <= 33'd0;
      short_count_reg   <= 4'd0;
      total_words_reg   <= {2 * PRODUCT_W{1'b0}};
      total_low_reg     <= {(PRODUCT_LOW_W + 1) {1'b0}};
      total_high_reg    <= {2 * PRODUCT_HIGH_W{1'b0}};
      big_keep_reg[7]   <= 32'd0;
      big_keep_reg[8]   <= 32'd0;
      small_keep_reg[7] <= 32'd0;
      small_keep_reg[8] <= 32'd0;
      total_bytes_reg   <= 37'd0;
      total_big_reg     <= 32'd0;
      total_small_reg   <= 32'd0;
    end else begin
      // Stage 3
      big_words_reg <= product_words(decode_budget_reg, decode_rows_big_reg);
      small_words_reg <= product_words(decode_budget_reg, decode_rows_small_reg);

      // Stage 4
      big_low_reg <= {1'b0, big_words_reg[PRODUCT_W+PRODUCT_LOW_W-1:PRODUCT_W]} +
          {1'b0, big_words_reg[PRODUCT_LOW_W-1:0]};
      small_low_reg <= {1'b0, small_words_reg[PRODUCT_W+PRODUCT_LOW_W-1:PRODUCT_W]} +
          {1'b0, small_words_reg[PRODUCT_LOW_W-1:0]};
      big_high_reg <= {
        big_words_reg[2*PRODUCT_W-1:PRODUCT_W+PRODUCT_LOW_W],
        big_words_reg[PRODUCT_W-1:PRODUCT_LOW_W]
      };
      small_high_reg <= {
        small_words_reg[2*PRODUCT_W-1:PRODUCT_W+PRODUCT_LOW_W],
        small_words_reg[PRODUCT_W-1:PRODUCT_LOW_W]
      };

      // Stage 5
      big_product_reg <= joined_sum(big_low_reg, big_high_reg);
      small_product_reg <= joined_sum(small_low_reg, small_high_reg);

      // Stage 6
      big_region_reg <= (big_lines[32:26] != 7'd0) ? REGION_CLAMP : {1'b0, big_lines[25:0], 6'd0};
      small_region_reg <= (small_lines[32:26] != 7'd0) ? REGION_CLAMP :
          {1'b0, small_lines[25:0], 6'd0};
      short_count_reg <= stage5_count - {1'b0, side_split_reg[3]};

      // Stage 7
      total_words_reg <= total_words(
          big_region_reg, small_region_reg, side_split_reg[4], short_count_reg
      );
      big_keep_reg[7] <= big_region_reg[31:0];
      small_keep_reg[7] <= small_region_reg[31:0];

      // Stage 8
      total_low_reg <= {1'b0, total_words_reg[PRODUCT_W+PRODUCT_LOW_W-1:PRODUCT_W]} +
          {1'b0, total_words_reg[PRODUCT_LOW_W-1:0]};
      total_high_reg <= {
        total_words_reg[2*PRODUCT_W-1:PRODUCT_W+PRODUCT_LOW_W],
        total_words_reg[PRODUCT_W-1:PRODUCT_LOW_W]
      };
      big_keep_reg[8] <= big_keep_reg[7];
      small_keep_reg[8] <= small_keep_reg[7];

      // Stage 9
      total_bytes_reg <= total_sum[36:0];
      total_big_reg <= big_keep_reg[8];
      total_small_reg <= small_keep_reg[8];
    end
  end

  wire total_valid_reg = side_valid_reg[LAST_STAGE];
  wire [`JK_CHANNEL_W-1:0] total_channel_reg = side_channel_reg[LAST_STAGE];
  wire total_ok_reg = side_ok_reg[LAST_STAGE];
  wire [1:0] total_slices_reg = side_slices_reg[LAST_STAGE];
  wire [4:0] total_ring_reg = side_ring_reg[LAST_STAGE];

  wire total_fits = total_bytes_reg <= (37'd1 << total_ring_reg);
  wire total_error = !(total_ok_reg && total_fits);
  reg total_drop;
  always @(*) begin
    total_drop = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (total_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        total_drop = discard_reg[c] || !channel_enable[c];
      end
    end
  end
  wire total_write = total_valid_reg && !total_drop;

  // ---------------------------------------------------------------------------
  // Head memories
  // ---------------------------------------------------------------------------
  wire [RAW_W-1:0] raw_read_data;
  wire [REGION_W-1:0] region_read_data;

  jk_ram_1r1w #(
      .WIDTH(RAW_W),
      .DEPTH(`JK_MAX_CHANNELS)
  ) raw_memory (
      .clk          (clk),
      .read_enable  (head_read_enable),
      .read_address (head_read_channel),
      .read_data    (raw_read_data),
      .write_enable (descriptor_return),
      .write_address(order_m_data),
      .write_data   (raw_write_data)
  );

  jk_ram_1r1w #(
      .WIDTH(REGION_W),
      .DEPTH(`JK_MAX_CHANNELS)
  ) region_memory (
      .clk          (clk),
      .read_enable  (head_read_enable),
      .read_address (head_read_channel),
      .read_data    (region_read_data),
      .write_enable (total_write),
      .write_address(total_channel_reg),
      .write_data   ({total_big_reg, total_small_reg})
  );

  assign head_read_address = raw_read_data[RAW_W-1-:`JK_ADDR_W];
  assign head_read_length = raw_read_data[RAW_W-1-`JK_ADDR_W-:32];
  assign head_read_rows = raw_read_data[RAW_W-1-`JK_ADDR_W-32-:`JK_ROW_W];
  assign head_read_tag = raw_read_data[47:16];
  assign head_read_index = raw_read_data[15:0];
  assign head_read_region_big = region_read_data[63:32];
  assign head_read_region_small = region_read_data[31:0];

  // ---------------------------------------------------------------------------
  // Channel state updates
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        consumer_reg[c]    <= 16'd0;
        pending_reg[c]     <= 1'b0;
        discard_reg[c]     <= 1'b0;
        head_valid_reg[c]  <= 1'b0;
        head_error_reg[c]  <= 1'b0;
        head_age_reg[c]    <= 2'd0;
        head_slices_reg[c] <= 2'd0;
        head_total_reg[c]  <= 32'd0;
      end else begin
        if (pick_fire && pick_channel == c[`JK_CHANNEL_W-1:0]) begin
          pending_reg[c] <= 1'b1;
        end

        if (total_valid_reg && total_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
          pending_reg[c] <= 1'b0;
          discard_reg[c] <= 1'b0;
          if (!total_drop) begin
            head_valid_reg[c]  <= 1'b1;
            head_error_reg[c]  <= total_error;
            head_age_reg[c]    <= 2'd0;
            head_slices_reg[c] <= total_slices_reg;
            head_total_reg[c]  <= total_error ? 32'd64 : total_bytes_reg[31:0];
          end
        end else if (!channel_enable[c] && pending_reg[c]) begin
          discard_reg[c] <= 1'b1;
        end

        if (head_valid_reg[c] && head_age_reg[c] != HEAD_AGE_READY) begin
          head_age_reg[c] <= head_age_reg[c] + 2'd1;
        end

        if (!channel_enable[c] || (head_take && head_take_channel == c[`JK_CHANNEL_W-1:0])) begin
          head_valid_reg[c] <= 1'b0;
        end

        if (desc_consumer_write[c]) begin
          consumer_reg[c] <= config_write_value[15:0];
        end else if (head_take && head_take_channel == c[`JK_CHANNEL_W-1:0]) begin
          consumer_reg[c] <= consumer_reg[c] + 16'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_out
      assign head_ready[h] = head_valid_reg[h] && (head_age_reg[h] == HEAD_AGE_READY);
      assign head_error[h] = head_error_reg[h];
      assign head_slices_log2[h*2+:2] = head_slices_reg[h];
      assign head_total[h*32+:32] = head_total_reg[h];
      assign desc_consumer[h*16+:16] = consumer_reg[h];
      assign fetch_busy[h] = pending_reg[h] || head_valid_reg[h];
      assign desc_queued[h] = queued[h];
    end
  endgenerate

  wire unused_inputs = &{
    1'b0,
    order_m_valid,
    return_data[255:192],
    return_word1[31:8],
    return_word3[31:15],
    return_word3[7:2],
    config_write_value[31:16],
    total_bytes_reg[36:32],
    total_sum[38:37],
    side_split_reg[LAST_STAGE]
  };

endmodule

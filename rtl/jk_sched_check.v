// =============================================================================
// jk_sched_check.v
// Descriptor checks and reservation sizes
// =============================================================================

`include "jk_defs.vh"

module jk_sched_check #(
    parameter GANG_LOG2_MAX = 3,
    parameter TAG_W         = 2
) (
    input wire clk,
    input wire rst_n,

    // Channel configuration
    input wire [`JK_MAX_CHANNELS*28-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*28-1:0] window_limit,
    input wire [`JK_MAX_CHANNELS*`JK_RING_SIZE_LOG2_W-1:0] ring_size_log2,

    // Returned descriptor
    input wire                      return_valid,
    input wire [ `JK_CHANNEL_W-1:0] return_channel,
    input wire [         TAG_W-1:0] return_tag,
    input wire [`JK_AXI_DATA_W-1:0] return_data,
    input wire                      return_poison,

    // Checked descriptor
    output wire                          check_valid,
    output wire [     `JK_CHANNEL_W-1:0] check_channel,
    output wire [             TAG_W-1:0] check_tag,
    output wire                          check_error,
    output wire [                   1:0] check_slices_log2,
    output wire [`JK_REGION_BYTES_W-1:0] check_total,
    output wire [`JK_REGION_BYTES_W-1:0] check_region_big,
    output wire [`JK_REGION_BYTES_W-1:0] check_region_small
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam [`JK_ROW_W-1:0] ROWS_MAX = `JK_MAX_ROWS;
  // Bit s is set when a gang of 2^s engines exists
  localparam [3:0] SLICES_LEGAL = (4'd2 << GANG_LOG2_MAX) - 4'd1;
  // Shortest frame: the header and a length table entry for each partition
  // of every slice
  localparam [`JK_DESC_LENGTH_W-1:0] HEADER_LENGTH = `JK_TABLE_OFFSET;
  localparam [`JK_DESC_LENGTH_W-1:0] SLICE_TABLE_LENGTH = `JK_PARTITIONS * `JK_TABLE_ENTRY_BYTES;
  // Halves of the window end sum
  localparam END_SPLIT = 20;
  localparam ADDRESS_HIGH_W = `JK_ADDR_W - END_SPLIT;
  localparam LENGTH_HIGH_W = `JK_DESC_LENGTH_W - END_SPLIT;

  // ---------------------------------------------------------------------------
  // Stage 1: capture the descriptor
  // ---------------------------------------------------------------------------
  reg capture_valid_reg;
  reg [`JK_CHANNEL_W-1:0] capture_channel_reg;
  reg [TAG_W-1:0] capture_tag_reg;
  reg capture_poison_reg;
  reg [`JK_ADDR_W-1:0] capture_address_reg;
  reg [`JK_DESC_LENGTH_W-1:0] capture_length_reg;
  reg [1:0] capture_slices_reg;
  reg [`JK_ROW_W-1:0] capture_rows_reg;
  reg [`JK_DESC_BUDGET_W-1:0] capture_budget_reg;
  reg [27:0] capture_window_base_reg;
  reg [28:0] capture_window_end_reg;
  reg [`JK_RING_SIZE_LOG2_W-1:0] capture_ring_reg;

  `include "jk_descriptor.vh"

  wire [`JK_DESC_WORD_W-1:0] return_length = descriptor_word(return_data, `JK_DESC_WORD_LENGTH);
  wire [`JK_DESC_WORD_W-1:0] return_format = descriptor_word(return_data, `JK_DESC_WORD_FORMAT);
  wire [`JK_DESC_WORD_W-1:0] return_budget = descriptor_word(return_data, `JK_DESC_WORD_BUDGET);
  wire [`JK_ADDR_W-1:0] return_address = descriptor_address(return_data);

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg       <= 1'b0;
      capture_channel_reg     <= {`JK_CHANNEL_W{1'b0}};
      capture_tag_reg         <= {TAG_W{1'b0}};
      capture_poison_reg      <= 1'b0;
      capture_address_reg     <= {`JK_ADDR_W{1'b0}};
      capture_length_reg      <= {`JK_DESC_LENGTH_W{1'b0}};
      capture_slices_reg      <= 2'd0;
      capture_rows_reg        <= {`JK_ROW_W{1'b0}};
      capture_budget_reg      <= {`JK_DESC_BUDGET_W{1'b0}};
      capture_window_base_reg <= 28'd0;
      capture_window_end_reg  <= 29'd0;
      capture_ring_reg        <= {`JK_RING_SIZE_LOG2_W{1'b0}};
    end else begin
      capture_valid_reg <= return_valid;
      if (return_valid) begin
        capture_channel_reg <= return_channel;
        capture_tag_reg <= return_tag;
        capture_poison_reg <= return_poison;
        capture_address_reg <= return_address;
        capture_length_reg <= return_length[`JK_DESC_LENGTH_MSB:`JK_DESC_LENGTH_LSB];
        capture_slices_reg      <= return_poison ? 2'd0 :
            return_format[`JK_DESC_SLICES_MSB:`JK_DESC_SLICES_LSB];
        capture_rows_reg <= return_format[`JK_DESC_ROWS_MSB:`JK_DESC_ROWS_LSB];
        capture_budget_reg <= return_budget[`JK_DESC_BUDGET_MSB:`JK_DESC_BUDGET_LSB];
        capture_window_base_reg <= window_base[return_channel*28+:28];
        capture_window_end_reg <= {1'b0, window_limit[return_channel*28+:28]} + 29'd1;
        capture_ring_reg <=
            ring_size_log2[return_channel*`JK_RING_SIZE_LOG2_W+:`JK_RING_SIZE_LOG2_W];
      end
    end
  end

  // Stage 2: field checks, window bounds, row split
  reg decode_valid_reg;
  reg [`JK_CHANNEL_W-1:0] decode_channel_reg;
  reg [TAG_W-1:0] decode_tag_reg;
  reg decode_fields_ok_reg;
  reg decode_low_ok_reg;
  reg [END_SPLIT:0] decode_end_low_reg;
  reg [ADDRESS_HIGH_W-1:0] decode_address_high_reg;
  reg [LENGTH_HIGH_W-1:0] decode_length_high_reg;
  reg [28:0] decode_window_end_reg;
  reg [1:0] decode_slices_reg;
  reg [`JK_ROW_W-1:0] decode_rows_big_reg;
  reg [`JK_ROW_W-1:0] decode_rows_small_reg;
  reg [2:0] decode_split_reg;
  reg [`JK_DESC_BUDGET_W-1:0] decode_budget_reg;
  reg [`JK_RING_SIZE_LOG2_W-1:0] decode_ring_reg;

  wire [3:0] capture_slice_count = 4'd1 << capture_slices_reg;
  wire [`JK_DESC_LENGTH_W-1:0] capture_length_min = HEADER_LENGTH +
      SLICE_TABLE_LENGTH * {{(`JK_DESC_LENGTH_W - 4) {1'b0}}, capture_slice_count};
  wire [`JK_ROW_W-1:0] capture_rows_short = capture_rows_reg >> capture_slices_reg;
  wire [2:0] capture_split = capture_rows_reg[2:0] & (capture_slice_count[2:0] - 3'd1);
  wire capture_fields_ok = !capture_poison_reg && (capture_address_reg[5:0] == 6'd0) &&
      SLICES_LEGAL[capture_slices_reg] && (capture_rows_reg != {`JK_ROW_W{1'b0}}) &&
      (capture_rows_reg <= ROWS_MAX) && (capture_budget_reg != {`JK_DESC_BUDGET_W{1'b0}}) &&
      (capture_length_reg >= capture_length_min);

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg        <= 1'b0;
      decode_channel_reg      <= {`JK_CHANNEL_W{1'b0}};
      decode_tag_reg          <= {TAG_W{1'b0}};
      decode_fields_ok_reg    <= 1'b0;
      decode_low_ok_reg       <= 1'b0;
      decode_end_low_reg      <= {(END_SPLIT + 1) {1'b0}};
      decode_address_high_reg <= {ADDRESS_HIGH_W{1'b0}};
      decode_length_high_reg  <= {LENGTH_HIGH_W{1'b0}};
      decode_window_end_reg   <= 29'd0;
      decode_slices_reg       <= 2'd0;
      decode_rows_big_reg     <= {`JK_ROW_W{1'b0}};
      decode_rows_small_reg   <= {`JK_ROW_W{1'b0}};
      decode_split_reg        <= 3'd0;
      decode_budget_reg       <= {`JK_DESC_BUDGET_W{1'b0}};
      decode_ring_reg         <= {`JK_RING_SIZE_LOG2_W{1'b0}};
    end else begin
      decode_valid_reg <= capture_valid_reg;
      if (capture_valid_reg) begin
        decode_channel_reg <= capture_channel_reg;
        decode_tag_reg <= capture_tag_reg;
        decode_fields_ok_reg <= capture_fields_ok;
        decode_low_ok_reg <= capture_address_reg >= {capture_window_base_reg, 12'd0};
        decode_end_low_reg <= {1'b0, capture_address_reg[END_SPLIT-1:0]} +
            {1'b0, capture_length_reg[END_SPLIT-1:0]};
        decode_address_high_reg <= capture_address_reg[`JK_ADDR_W-1:END_SPLIT];
        decode_length_high_reg <= capture_length_reg[`JK_DESC_LENGTH_W-1:END_SPLIT];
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
  reg [TAG_W-1:0] side_tag_reg[1:LAST_STAGE];
  reg [LAST_STAGE:1] side_ok_reg;
  reg [1:0] side_slices_reg[1:LAST_STAGE];
  reg [2:0] side_split_reg[1:LAST_STAGE];
  reg [`JK_RING_SIZE_LOG2_W-1:0] side_ring_reg[1:LAST_STAGE];

  // The window end is added in two halves, in stage 2 and stage 3, and
  // compared in stage 4 in whole pages of the window
  reg [28:0] end_page_reg;
  reg end_aligned_reg;
  reg [28:0] window_end_page_reg;
  wire [ADDRESS_HIGH_W:0] end_high = {1'b0, decode_address_high_reg} +
      {{(ADDRESS_HIGH_W - LENGTH_HIGH_W + 1) {1'b0}}, decode_length_high_reg} +
      {{ADDRESS_HIGH_W{1'b0}}, decode_end_low_reg[END_SPLIT]};
  wire end_fits = (end_page_reg < window_end_page_reg) ||
      (end_page_reg == window_end_page_reg && end_aligned_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      end_page_reg        <= 29'd0;
      end_aligned_reg     <= 1'b0;
      window_end_page_reg <= 29'd0;
    end else begin
      end_page_reg        <= {end_high, decode_end_low_reg[END_SPLIT-1:12]};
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
        side_tag_reg[k]     <= {TAG_W{1'b0}};
        side_slices_reg[k]  <= 2'd0;
        side_split_reg[k]   <= 3'd0;
        side_ring_reg[k]    <= {`JK_RING_SIZE_LOG2_W{1'b0}};
      end
    end else begin
      side_valid_reg[1] <= decode_valid_reg;
      side_channel_reg[1] <= decode_channel_reg;
      side_tag_reg[1] <= decode_tag_reg;
      side_ok_reg[1] <= decode_fields_ok_reg && decode_low_ok_reg;
      side_slices_reg[1] <= decode_slices_reg;
      side_split_reg[1] <= decode_split_reg;
      side_ring_reg[1] <= decode_ring_reg;
      for (k = 2; k <= LAST_STAGE; k = k + 1) begin
        side_valid_reg[k]   <= side_valid_reg[k-1];
        side_channel_reg[k] <= side_channel_reg[k-1];
        side_tag_reg[k]     <= side_tag_reg[k-1];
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
  localparam PRODUCT_W = `JK_DESC_BUDGET_W + `JK_ROW_W;
  localparam PRODUCT_LOW_W = 20;
  localparam PRODUCT_HIGH_W = PRODUCT_W - PRODUCT_LOW_W;

  function automatic [PRODUCT_W-1:0] budget_term;
    input [`JK_DESC_BUDGET_W-1:0] budget;
    input bit_set;
    input [2:0] shift;
    begin
      budget_term = bit_set ? ({{(PRODUCT_W - `JK_DESC_BUDGET_W) {1'b0}}, budget} << shift) :
          {PRODUCT_W{1'b0}};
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
    input [`JK_DESC_BUDGET_W-1:0] budget;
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
  localparam LINE_LOG2 = $clog2(`JK_LINE_BYTES);
  localparam LINES_W = PRODUCT_W - LINE_LOG2;
  localparam [`JK_REGION_BYTES_W:0] REGION_CLAMP = {1'b1, {`JK_REGION_BYTES_W{1'b0}}};
  reg [`JK_REGION_BYTES_W:0] big_region_reg;
  reg [`JK_REGION_BYTES_W:0] small_region_reg;
  reg [3:0] short_count_reg;
  wire [LINES_W-1:0] big_lines = big_product_reg[PRODUCT_W-1:LINE_LOG2] +
      {{(LINES_W - 1) {1'b0}}, |big_product_reg[LINE_LOG2-1:0]};
  wire [LINES_W-1:0] small_lines = small_product_reg[PRODUCT_W-1:LINE_LOG2] +
      {{(LINES_W - 1) {1'b0}}, |small_product_reg[LINE_LOG2-1:0]};
  wire [3:0] stage5_count = 4'd1 << side_slices_reg[3];

  // Stage 7: long and short slices scaled by their counts, with the entry,
  // again as a sum and a carry word. Stages 8 and 9 add the two in halves.
  localparam [PRODUCT_W-1:0] ENTRY_TERM = `JK_COMPLETION_BYTES;

  function automatic [PRODUCT_W-1:0] region_term;
    input [`JK_REGION_BYTES_W:0] region;
    input bit_set;
    input [1:0] shift;
    begin
      region_term = bit_set ? ({{(PRODUCT_W - `JK_REGION_BYTES_W - 1) {1'b0}}, region} << shift) :
          {PRODUCT_W{1'b0}};
    end
  endfunction

  function automatic [2*PRODUCT_W-1:0] total_words;
    input [`JK_REGION_BYTES_W:0] long_region;
    input [`JK_REGION_BYTES_W:0] short_region;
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
  reg [`JK_REGION_BYTES_W-1:0] big_keep_reg[7:8];
  reg [`JK_REGION_BYTES_W-1:0] small_keep_reg[7:8];
  wire [PRODUCT_W-1:0] total_sum = joined_sum(total_low_reg, total_high_reg);

  // Stage 9: whole reservation
  reg [36:0] total_bytes_reg;
  reg [`JK_REGION_BYTES_W-1:0] total_big_reg;
  reg [`JK_REGION_BYTES_W-1:0] total_small_reg;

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
      big_region_reg    <= {(`JK_REGION_BYTES_W + 1) {1'b0}};
      small_region_reg  <= {(`JK_REGION_BYTES_W + 1) {1'b0}};
      short_count_reg   <= 4'd0;
      total_words_reg   <= {2 * PRODUCT_W{1'b0}};
      total_low_reg     <= {(PRODUCT_LOW_W + 1) {1'b0}};
      total_high_reg    <= {2 * PRODUCT_HIGH_W{1'b0}};
      big_keep_reg[7]   <= {`JK_REGION_BYTES_W{1'b0}};
      big_keep_reg[8]   <= {`JK_REGION_BYTES_W{1'b0}};
      small_keep_reg[7] <= {`JK_REGION_BYTES_W{1'b0}};
      small_keep_reg[8] <= {`JK_REGION_BYTES_W{1'b0}};
      total_bytes_reg   <= 37'd0;
      total_big_reg     <= {`JK_REGION_BYTES_W{1'b0}};
      total_small_reg   <= {`JK_REGION_BYTES_W{1'b0}};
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
      big_region_reg <= (big_lines[LINES_W-1:`JK_REGION_BYTES_W-LINE_LOG2] != 0) ? REGION_CLAMP :
          {1'b0, big_lines[`JK_REGION_BYTES_W-LINE_LOG2-1:0], {LINE_LOG2{1'b0}}};
      small_region_reg <=
          (small_lines[LINES_W-1:`JK_REGION_BYTES_W-LINE_LOG2] != 0) ? REGION_CLAMP :
          {1'b0, small_lines[`JK_REGION_BYTES_W-LINE_LOG2-1:0], {LINE_LOG2{1'b0}}};
      short_count_reg <= stage5_count - {1'b0, side_split_reg[3]};

      // Stage 7
      total_words_reg <= total_words(
          big_region_reg, small_region_reg, side_split_reg[4], short_count_reg
      );
      big_keep_reg[7] <= big_region_reg[`JK_REGION_BYTES_W-1:0];
      small_keep_reg[7] <= small_region_reg[`JK_REGION_BYTES_W-1:0];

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
  wire [`JK_RING_SIZE_LOG2_W-1:0] total_ring_reg = side_ring_reg[LAST_STAGE];

  wire total_fits = total_bytes_reg <= (37'd1 << total_ring_reg);
  wire total_error = !(total_ok_reg && total_fits);

  // A failed check reserves the completion entry alone
  localparam [`JK_REGION_BYTES_W-1:0] ENTRY_BYTES = `JK_COMPLETION_BYTES;

  assign check_valid        = total_valid_reg;
  assign check_channel      = total_channel_reg;
  assign check_tag          = side_tag_reg[LAST_STAGE];
  assign check_error        = total_error;
  assign check_slices_log2  = total_slices_reg;
  assign check_total        = total_error ? ENTRY_BYTES : total_bytes_reg[`JK_REGION_BYTES_W-1:0];
  assign check_region_big   = total_big_reg;
  assign check_region_small = total_small_reg;

  wire unused_fields = &{
    1'b0,
    return_data[`JK_AXI_DATA_W-1:(`JK_DESC_WORD_BUDGET+1)*`JK_DESC_WORD_W],
    return_format[`JK_DESC_WORD_W-1:`JK_DESC_ROWS_MSB+1],
    return_format[`JK_DESC_ROWS_LSB-1:`JK_DESC_SLICES_MSB+1],
    total_bytes_reg[36:`JK_REGION_BYTES_W],
    total_sum[38:37],
    side_split_reg[LAST_STAGE]
  };

endmodule

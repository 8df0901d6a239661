// =============================================================================
// jk_sched_fetch.v
// Descriptor fetch and the two descriptor slots of each channel
// =============================================================================

`include "jk_defs.vh"

module jk_sched_fetch #(
    parameter NUM_CHANNELS  = 16,
    parameter GANG_LOG2_MAX = 3
) (
    input wire clk,
    input wire rst_n,

    // Channel configuration
    input wire [                         NUM_CHANNELS-1:0] channel_enable,
    input wire [                         NUM_CHANNELS-1:0] channel_stopped,
    input wire [              NUM_CHANNELS*`JK_ADDR_W-1:0] desc_base,
    input wire [                       NUM_CHANNELS*4-1:0] desc_size_log2,
    input wire [        NUM_CHANNELS*`JK_RING_INDEX_W-1:0] desc_producer,
    input wire [                         NUM_CHANNELS-1:0] desc_consumer_write,
    input wire [                                     31:0] config_write_value,
    input wire [                  `JK_MAX_CHANNELS*28-1:0] window_base,
    input wire [                  `JK_MAX_CHANNELS*28-1:0] window_limit,
    input wire [`JK_MAX_CHANNELS*`JK_RING_SIZE_LOG2_W-1:0] ring_size_log2,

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
    output wire [NUM_CHANNELS*`JK_REGION_BYTES_W-1:0] head_total,

    input  wire                          head_read_enable,
    input  wire [     `JK_CHANNEL_W-1:0] head_read_channel,
    output wire [        `JK_ADDR_W-1:0] head_read_address,
    output wire [ `JK_DESC_LENGTH_W-1:0] head_read_length,
    output wire [         `JK_ROW_W-1:0] head_read_rows,
    output wire [    `JK_DESC_TAG_W-1:0] head_read_tag,
    output wire [  `JK_RING_INDEX_W-1:0] head_read_index,
    output wire [`JK_REGION_BYTES_W-1:0] head_read_region_big,
    output wire [`JK_REGION_BYTES_W-1:0] head_read_region_small,

    input wire                     head_take,
    input wire [`JK_CHANNEL_W-1:0] head_take_channel,

    output wire [NUM_CHANNELS*`JK_RING_INDEX_W-1:0] desc_consumer,
    output wire [   NUM_CHANNELS-1:0] fetch_busy,
    output wire [   NUM_CHANNELS-1:0] desc_queued
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam OUTSTANDING_DEPTH = 8;
  localparam RAW_W = `JK_ADDR_W + `JK_DESC_LENGTH_W + `JK_ROW_W + `JK_DESC_TAG_W + `JK_RING_INDEX_W;
  localparam REGION_W = 2 * `JK_REGION_BYTES_W;
  localparam SLOT_DEPTH = 2 * `JK_MAX_CHANNELS;
  // Byte offset of a ring entry from the ring base
  localparam OFFSET_W = `JK_RING_INDEX_W + `JK_DESC_BYTES_LOG2;
  // Slot entry and fetch generation
  localparam TAG_W = 2;
  localparam ORDER_W = `JK_CHANNEL_W + TAG_W + `JK_RING_INDEX_W;
  // Head age at which a new head is ready
  localparam HEAD_AGE_W = $clog2(`JK_CREDIT_STAGES + 1);
  localparam [HEAD_AGE_W-1:0] HEAD_AGE_READY = `JK_CREDIT_STAGES;
  localparam [1:0] SLOTS_CLAIMED = 2'd2;

  integer c;

  // ---------------------------------------------------------------------------
  // Per-channel state
  // ---------------------------------------------------------------------------
  // Each channel owns two entries of the slot memories. The head slot lives
  // in entry head_entry_reg and the next slot in the other one, so promoting
  // the next descriptor only flips the entry bit.
  reg [`JK_RING_INDEX_W-1:0] consumer_reg[0:NUM_CHANNELS-1];
  reg [`JK_RING_INDEX_W-1:0] fetch_index_reg[0:NUM_CHANNELS-1];
  reg [1:0] claimed_reg[0:NUM_CHANNELS-1];
  reg [1:0] outstanding_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] stale_reg;
  reg [NUM_CHANNELS-1:0] generation_reg;
  reg [NUM_CHANNELS-1:0] head_entry_reg;
  reg [NUM_CHANNELS-1:0] head_valid_reg;
  reg [NUM_CHANNELS-1:0] head_error_reg;
  reg [HEAD_AGE_W-1:0] head_age_reg[0:NUM_CHANNELS-1];
  reg [1:0] head_slices_reg[0:NUM_CHANNELS-1];
  reg [`JK_REGION_BYTES_W-1:0] head_total_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] next_valid_reg;
  reg [NUM_CHANNELS-1:0] next_error_reg;
  reg [1:0] next_slices_reg[0:NUM_CHANNELS-1];
  reg [`JK_REGION_BYTES_W-1:0] next_total_reg[0:NUM_CHANNELS-1];

  // Both slots are emptied while the channel is disabled or stopped and at a
  // write of DESC_CONSUMER. The ring registers are CFG registers, written
  // only while the channel is disabled and idle, so they need no event here.
  wire [NUM_CHANNELS-1:0] flush = ~channel_enable | channel_stopped | desc_consumer_write;

  // ---------------------------------------------------------------------------
  // Fetch selection
  // ---------------------------------------------------------------------------
  // A channel fetches while it has a slot unclaimed and a descriptor past its
  // claims. It waits while a dropped fetch is still out, so that the fetches
  // in flight of one channel always share one generation.
  reg [NUM_CHANNELS-1:0] queued;
  reg [NUM_CHANNELS-1:0] want_fetch;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      queued[c] = desc_producer[c*`JK_RING_INDEX_W+:`JK_RING_INDEX_W] != consumer_reg[c];
      want_fetch[c] = !flush[c] && !stale_reg[c] && (claimed_reg[c] != SLOTS_CLAIMED) &&
          (desc_producer[c*`JK_RING_INDEX_W+:`JK_RING_INDEX_W] != fetch_index_reg[c]);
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

  // ---------------------------------------------------------------------------
  // Fetch pipeline
  // ---------------------------------------------------------------------------
  // Pick, claim, entry offset, then the address add. The claim is made in the
  // cycle after the pick from registered selects, and no other pick is made
  // until the claimed fetch moves on.
  wire order_s_ready;
  wire order_m_valid;
  wire [ORDER_W-1:0] order_m_data;

  reg stage_valid_reg;
  reg claim_valid_reg;
  reg [`JK_CHANNEL_W-1:0] stage_channel_reg;
  reg [`JK_RING_INDEX_W-1:0] stage_index_reg;
  reg offset_valid_reg;
  reg [`JK_CHANNEL_W-1:0] offset_channel_reg;
  reg [`JK_ADDR_W-1:0] offset_base_reg;
  reg [OFFSET_W-1:0] offset_bytes_reg;
  reg request_valid_reg;
  reg [`JK_ADDR_W-1:0] request_address_reg;
  reg [`JK_CHANNEL_W-1:0] request_channel_reg;

  wire [`JK_ADDR_W-1:0] offset_bytes = {{(`JK_ADDR_W - OFFSET_W) {1'b0}}, offset_bytes_reg};

  wire pick_fire = pick_found && order_s_ready && !stage_valid_reg;
  wire offset_advance = offset_valid_reg && (!request_valid_reg || m_read_ready);
  wire stage_advance = stage_valid_reg && !claim_valid_reg && (!offset_valid_reg || offset_advance);

  // Claimed channel's index, slot entry, generation and ring
  reg [`JK_RING_INDEX_W-1:0] claim_index;
  reg claim_entry;
  reg claim_generation;
  reg [3:0] stage_size;
  reg [`JK_ADDR_W-1:0] stage_base;
  always @(*) begin
    claim_index = {`JK_RING_INDEX_W{1'b0}};
    claim_entry = 1'b0;
    claim_generation = 1'b0;
    stage_size = 4'd0;
    stage_base = {`JK_ADDR_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (stage_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        claim_index = fetch_index_reg[c];
        claim_entry = head_entry_reg[c] ^ claimed_reg[c][0];
        claim_generation = generation_reg[c];
        stage_size = desc_size_log2[c*4+:4];
        stage_base = desc_base[c*`JK_ADDR_W+:`JK_ADDR_W];
      end
    end
  end
  wire [`JK_RING_INDEX_W-1:0] stage_entry =
      stage_index_reg & ~({`JK_RING_INDEX_W{1'b1}} << stage_size);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pick_reg       <= {`JK_CHANNEL_W{1'b0}};
      stage_valid_reg     <= 1'b0;
      claim_valid_reg     <= 1'b0;
      stage_channel_reg   <= {`JK_CHANNEL_W{1'b0}};
      stage_index_reg     <= {`JK_RING_INDEX_W{1'b0}};
      offset_valid_reg    <= 1'b0;
      offset_channel_reg  <= {`JK_CHANNEL_W{1'b0}};
      offset_base_reg     <= {`JK_ADDR_W{1'b0}};
      offset_bytes_reg    <= {OFFSET_W{1'b0}};
      request_valid_reg   <= 1'b0;
      request_address_reg <= {`JK_ADDR_W{1'b0}};
      request_channel_reg <= {`JK_CHANNEL_W{1'b0}};
    end else begin
      claim_valid_reg <= pick_fire;
      if (pick_fire) begin
        last_pick_reg     <= pick_channel;
        stage_valid_reg   <= 1'b1;
        stage_channel_reg <= pick_channel;
      end else if (stage_advance) begin
        stage_valid_reg <= 1'b0;
      end
      if (claim_valid_reg) begin
        stage_index_reg <= claim_index;
      end
      if (stage_advance) begin
        offset_valid_reg   <= 1'b1;
        offset_channel_reg <= stage_channel_reg;
        offset_base_reg    <= stage_base;
        offset_bytes_reg   <= {stage_entry, {`JK_DESC_BYTES_LOG2{1'b0}}};
      end else if (offset_advance) begin
        offset_valid_reg <= 1'b0;
      end
      if (offset_advance) begin
        request_valid_reg   <= 1'b1;
        request_address_reg <= offset_base_reg + offset_bytes;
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

  // Descriptor reads return in issue order. Each entry holds the channel,
  // the slot entry to fill, the generation and the ring index.
  wire descriptor_return = return_valid && (return_kind == `JK_READ_DESCRIPTOR);

  jk_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(OUTSTANDING_DEPTH)
  ) order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(claim_valid_reg),
      .s_ready(order_s_ready),
      .s_data ({stage_channel_reg, claim_entry, claim_generation, claim_index}),
      .m_valid(order_m_valid),
      .m_ready(descriptor_return),
      .m_data (order_m_data),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [`JK_CHANNEL_W-1:0] order_channel = order_m_data[ORDER_W-1-:`JK_CHANNEL_W];
  wire [TAG_W-1:0] order_tag = order_m_data[`JK_RING_INDEX_W+:TAG_W];
  wire [`JK_RING_INDEX_W-1:0] order_index = order_m_data[`JK_RING_INDEX_W-1:0];

  // ---------------------------------------------------------------------------
  // Descriptor checks
  // ---------------------------------------------------------------------------
  wire check_valid;
  wire [`JK_CHANNEL_W-1:0] check_channel;
  wire [TAG_W-1:0] check_tag;
  wire check_error;
  wire [1:0] check_slices_log2;
  wire [`JK_REGION_BYTES_W-1:0] check_total;
  wire [`JK_REGION_BYTES_W-1:0] check_region_big;
  wire [`JK_REGION_BYTES_W-1:0] check_region_small;

  jk_sched_check #(
      .GANG_LOG2_MAX(GANG_LOG2_MAX),
      .TAG_W        (TAG_W)
  ) check (
      .clk               (clk),
      .rst_n             (rst_n),
      .window_base       (window_base),
      .window_limit      (window_limit),
      .ring_size_log2    (ring_size_log2),
      .return_valid      (descriptor_return),
      .return_channel    (order_channel),
      .return_tag        (order_tag),
      .return_data       (return_data),
      .return_poison     (return_poison),
      .check_valid       (check_valid),
      .check_channel     (check_channel),
      .check_tag         (check_tag),
      .check_error       (check_error),
      .check_slices_log2 (check_slices_log2),
      .check_total       (check_total),
      .check_region_big  (check_region_big),
      .check_region_small(check_region_small)
  );

  wire check_entry = check_tag[1];
  wire check_generation = check_tag[0];

  // A descriptor of an older generation, or one that meets a flush, is dropped
  reg  check_stale;
  always @(*) begin
    check_stale = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (check_channel == c[`JK_CHANNEL_W-1:0]) begin
        check_stale = (check_generation != generation_reg[c]) || flush[c];
      end
    end
  end
  wire check_fill = check_valid && !check_stale;

  // ---------------------------------------------------------------------------
  // Slot memories
  // ---------------------------------------------------------------------------
  `include "jk_descriptor.vh"

  // Raw fields are written when the beat returns, into the entry claimed for
  // the fetch, which no full slot holds. A poisoned beat gives no tag,
  // because its data is undefined.
  wire [`JK_DESC_WORD_W-1:0] return_length = descriptor_word(return_data, `JK_DESC_WORD_LENGTH);
  wire [`JK_DESC_WORD_W-1:0] return_format = descriptor_word(return_data, `JK_DESC_WORD_FORMAT);
  wire [`JK_DESC_WORD_W-1:0] return_tag = descriptor_word(return_data, `JK_DESC_WORD_TAG);
  wire [`JK_ADDR_W-1:0] return_address = descriptor_address(return_data);
  wire [RAW_W-1:0] raw_write_data = {
    return_address,
    return_length[`JK_DESC_LENGTH_MSB:`JK_DESC_LENGTH_LSB],
    return_format[`JK_DESC_ROWS_MSB:`JK_DESC_ROWS_LSB],
    return_poison ? {`JK_DESC_TAG_W{1'b0}} : return_tag[`JK_DESC_TAG_MSB:`JK_DESC_TAG_LSB],
    order_index
  };

  wire [RAW_W-1:0] raw_read_data;
  wire [REGION_W-1:0] region_read_data;
  reg head_read_entry;
  always @(*) begin
    head_read_entry = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (head_read_channel == c[`JK_CHANNEL_W-1:0]) begin
        head_read_entry = head_entry_reg[c];
      end
    end
  end

  jk_ram_1r1w #(
      .WIDTH(RAW_W),
      .DEPTH(SLOT_DEPTH)
  ) raw_memory (
      .clk          (clk),
      .read_enable  (head_read_enable),
      .read_address ({head_read_entry, head_read_channel}),
      .read_data    (raw_read_data),
      .write_enable (descriptor_return),
      .write_address({order_tag[1], order_channel}),
      .write_data   (raw_write_data)
  );

  jk_ram_1r1w #(
      .WIDTH(REGION_W),
      .DEPTH(SLOT_DEPTH)
  ) region_memory (
      .clk          (clk),
      .read_enable  (head_read_enable),
      .read_address ({head_read_entry, head_read_channel}),
      .read_data    (region_read_data),
      .write_enable (check_fill),
      .write_address({check_entry, check_channel}),
      .write_data   ({check_region_big, check_region_small})
  );

  assign head_read_address = raw_read_data[RAW_W-1-:`JK_ADDR_W];
  assign head_read_length = raw_read_data[RAW_W-1-`JK_ADDR_W-:`JK_DESC_LENGTH_W];
  assign head_read_rows = raw_read_data[RAW_W-1-`JK_ADDR_W-`JK_DESC_LENGTH_W-:`JK_ROW_W];
  assign head_read_tag = raw_read_data[`JK_RING_INDEX_W+:`JK_DESC_TAG_W];
  assign head_read_index = raw_read_data[`JK_RING_INDEX_W-1:0];
  assign head_read_region_big = region_read_data[`JK_REGION_BYTES_W+:`JK_REGION_BYTES_W];
  assign head_read_region_small = region_read_data[`JK_REGION_BYTES_W-1:0];

  // ---------------------------------------------------------------------------
  // Channel state updates
  // ---------------------------------------------------------------------------
  reg [NUM_CHANNELS-1:0] take_hit;
  reg [NUM_CHANNELS-1:0] claim_hit;
  reg [NUM_CHANNELS-1:0] done_hit;
  reg [NUM_CHANNELS-1:0] fill_head;
  reg [`JK_RING_INDEX_W-1:0] consumer_next[0:NUM_CHANNELS-1];
  reg [1:0] outstanding_next[0:NUM_CHANNELS-1];
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      take_hit[c] = head_take && (head_take_channel == c[`JK_CHANNEL_W-1:0]);
      claim_hit[c] = claim_valid_reg && (stage_channel_reg == c[`JK_CHANNEL_W-1:0]);
      done_hit[c] = check_valid && (check_channel == c[`JK_CHANNEL_W-1:0]);
      // A fill goes to the head slot when it is empty after this cycle's take
      fill_head[c] = !head_valid_reg[c] || (take_hit[c] && !next_valid_reg[c]);
      consumer_next[c] = desc_consumer_write[c] ? config_write_value[`JK_RING_INDEX_W-1:0] :
          consumer_reg[c] + {{(`JK_RING_INDEX_W - 1) {1'b0}}, take_hit[c]};
      outstanding_next[c] = outstanding_reg[c] + {1'b0, claim_hit[c]} - {1'b0, done_hit[c]};
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        consumer_reg[c]    <= {`JK_RING_INDEX_W{1'b0}};
        fetch_index_reg[c] <= {`JK_RING_INDEX_W{1'b0}};
        claimed_reg[c]     <= 2'd0;
        outstanding_reg[c] <= 2'd0;
        stale_reg[c]       <= 1'b0;
        generation_reg[c]  <= 1'b0;
        head_entry_reg[c]  <= 1'b0;
        head_valid_reg[c]  <= 1'b0;
        head_error_reg[c]  <= 1'b0;
        head_age_reg[c]    <= {HEAD_AGE_W{1'b0}};
        head_slices_reg[c] <= 2'd0;
        head_total_reg[c]  <= {`JK_REGION_BYTES_W{1'b0}};
        next_valid_reg[c]  <= 1'b0;
        next_error_reg[c]  <= 1'b0;
        next_slices_reg[c] <= 2'd0;
        next_total_reg[c]  <= {`JK_REGION_BYTES_W{1'b0}};
      end else begin
        consumer_reg[c]    <= consumer_next[c];
        outstanding_reg[c] <= outstanding_next[c];

        // Generation: a flush makes every fetch in flight stale. Only a flush
        // that finds fetches of the current generation advances it, and no
        // fetch is claimed while stale ones are out, so one bit is enough.
        stale_reg[c] <= (outstanding_next[c] != 2'd0) && (stale_reg[c] || flush[c]);
        if (flush[c] && !stale_reg[c] && outstanding_next[c] != 2'd0) begin
          generation_reg[c] <= !generation_reg[c];
        end

        // Claims: slots held or being fetched, counted from the consumer index
        if (flush[c]) begin
          claimed_reg[c]     <= 2'd0;
          fetch_index_reg[c] <= consumer_next[c];
        end else begin
          claimed_reg[c] <= claimed_reg[c] + {1'b0, claim_hit[c]} - {1'b0, take_hit[c]};
          fetch_index_reg[c] <=
              fetch_index_reg[c] + {{(`JK_RING_INDEX_W - 1) {1'b0}}, claim_hit[c]};
        end

        // Head age, restarted by every new head
        if (head_valid_reg[c] && head_age_reg[c] != HEAD_AGE_READY) begin
          head_age_reg[c] <= head_age_reg[c] + {{(HEAD_AGE_W - 1) {1'b0}}, 1'b1};
        end

        // Take: the next descriptor becomes the head
        if (take_hit[c]) begin
          head_entry_reg[c]  <= !head_entry_reg[c];
          head_valid_reg[c]  <= next_valid_reg[c];
          head_error_reg[c]  <= next_error_reg[c];
          head_age_reg[c]    <= {HEAD_AGE_W{1'b0}};
          head_slices_reg[c] <= next_slices_reg[c];
          head_total_reg[c]  <= next_total_reg[c];
          next_valid_reg[c]  <= 1'b0;
        end

        // Fill from the check pipeline
        if (done_hit[c] && check_fill) begin
          if (fill_head[c]) begin
            head_valid_reg[c]  <= 1'b1;
            head_error_reg[c]  <= check_error;
            head_age_reg[c]    <= {HEAD_AGE_W{1'b0}};
            head_slices_reg[c] <= check_slices_log2;
            head_total_reg[c]  <= check_total;
          end else begin
            next_valid_reg[c]  <= 1'b1;
            next_error_reg[c]  <= check_error;
            next_slices_reg[c] <= check_slices_log2;
            next_total_reg[c]  <= check_total;
          end
        end

        if (flush[c]) begin
          head_valid_reg[c] <= 1'b0;
          next_valid_reg[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire [NUM_CHANNELS-1:0] fetch_outstanding;

  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_out
      assign head_ready[h] = head_valid_reg[h] && (head_age_reg[h] == HEAD_AGE_READY);
      assign head_error[h] = head_error_reg[h];
      assign head_slices_log2[h*2+:2] = head_slices_reg[h];
      assign head_total[h*`JK_REGION_BYTES_W+:`JK_REGION_BYTES_W] = head_total_reg[h];
      assign desc_consumer[h*`JK_RING_INDEX_W+:`JK_RING_INDEX_W] = consumer_reg[h];
      assign fetch_outstanding[h] = outstanding_reg[h] != 2'd0;
      assign fetch_busy[h] = fetch_outstanding[h] || claim_hit[h] || head_valid_reg[h] ||
          next_valid_reg[h];
      assign desc_queued[h] = queued[h];
    end
  endgenerate

  wire unused_inputs = &{
    1'b0,
    order_m_valid,
    config_write_value[31:`JK_RING_INDEX_W],
    return_format[`JK_DESC_WORD_W-1:`JK_DESC_ROWS_MSB+1],
    return_format[`JK_DESC_ROWS_LSB-1:0]
  };

endmodule

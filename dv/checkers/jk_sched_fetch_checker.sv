// =============================================================================
// jk_sched_fetch_checker.sv
// Assertions on descriptor fetch and the two slots
// =============================================================================

module jk_sched_fetch_checker #(
    parameter NUM_CHANNELS = 16
) (
    input wire                       clk,
    input wire                       unit_rst_n,
    input wire                       descriptor_return,
    input wire                       order_m_valid,
    input wire                       claim_valid,
    input wire [                3:0] claim_channel,
    input wire                       order_s_ready,
    input wire                       head_take,
    input wire [                3:0] head_take_channel,
    input wire [   NUM_CHANNELS-1:0] head_ready,
    input wire [   NUM_CHANNELS-1:0] head_valid_reg,
    input wire [   NUM_CHANNELS-1:0] next_valid_reg,
    input wire [   NUM_CHANNELS-1:0] head_entry_reg,
    input wire [   NUM_CHANNELS-1:0] flush,
    input wire [   NUM_CHANNELS-1:0] fetch_busy,
    input wire                       check_valid,
    input wire [                3:0] check_channel,
    input wire                       check_fill,
    input wire                       check_entry,
    input wire                       take_fill_head,
    input wire                       take_next_error,
    input wire [                1:0] take_next_slices,
    input wire [               31:0] take_next_total,
    input wire [ NUM_CHANNELS*2-1:0] head_slices_log2,
    input wire [NUM_CHANNELS*32-1:0] head_total,
    input wire [   NUM_CHANNELS-1:0] head_error,
    input wire                       head_read_enable,
    input wire [                3:0] head_read_channel,
    input wire [               15:0] head_read_index,
    input wire [NUM_CHANNELS*16-1:0] desc_consumer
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

  // ---------------------------------------------------------------------------
  // Order FIFO
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) descriptor_return |-> order_m_valid)
  else $error("descriptor returned with no read outstanding");
  assert property (@(posedge clk) claim_valid |-> order_s_ready)
  else $error("descriptor read claimed with the order FIFO full");

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  // Only a ready head is taken
  assert property (@(posedge clk) head_take |-> head_ready[head_take_channel])
  else $error("head slot of channel %0d taken while not ready", head_take_channel);

  // The next slot is full only behind a full head
  assert property (@(posedge clk) (next_valid_reg & ~head_valid_reg) == 0)
  else $error("next slot full with the head slot empty: %b %b", next_valid_reg, head_valid_reg);

  // A take with the next slot full makes it the head in the following cycle,
  // with its own fields, from the other entry
  reg took_next_reg;
  reg took_empty_reg;
  reg [3:0] took_channel_reg;
  reg took_entry_reg;
  reg took_error_reg;
  reg [1:0] took_slices_reg;
  reg [31:0] took_total_reg;
  reg read_check_reg;
  reg [3:0] read_channel_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      took_next_reg  <= 1'b0;
      took_empty_reg <= 1'b0;
      read_check_reg <= 1'b0;
    end else begin
      took_next_reg <= head_take && next_valid_reg[head_take_channel] && !flush[head_take_channel];
      took_empty_reg <= head_take && !next_valid_reg[head_take_channel] &&
          !(check_fill && check_channel == head_take_channel);
      read_check_reg <= head_read_enable && head_ready[head_read_channel];
    end
    took_channel_reg <= head_take_channel;
    took_entry_reg   <= head_entry_reg[head_take_channel];
    took_error_reg   <= take_next_error;
    took_slices_reg  <= take_next_slices;
    took_total_reg   <= take_next_total;
    read_channel_reg <= head_read_channel;
  end

  assert property (@(posedge clk) took_next_reg |->
      head_valid_reg[took_channel_reg] && !head_ready[took_channel_reg] &&
      head_entry_reg[took_channel_reg] != took_entry_reg &&
      head_error[took_channel_reg] == took_error_reg &&
      head_slices_log2[took_channel_reg*2+:2] == took_slices_reg &&
      head_total[took_channel_reg*32+:32] == took_total_reg)
  else $error("next slot of channel %0d not promoted after the take", took_channel_reg);

  // A take with the next slot empty leaves the head empty unless a fill lands
  assert property (@(posedge clk) took_empty_reg |->
      !head_valid_reg[took_channel_reg])
  else $error("head of channel %0d still full after its take", took_channel_reg);

  // A fill lands in the entry that the slot it fills lives in
  assert property (@(posedge clk) check_fill |->
      check_entry == (head_entry_reg[check_channel] ^
                      (head_take && head_take_channel == check_channel) ^ !take_fill_head))
  else
    $error(
        "descriptor of channel %0d filled entry %0d of the wrong slot", check_channel, check_entry
    );

  // The head read at admission holds the descriptor at the consumer index
  assert property (@(posedge clk) read_check_reg |->
      !head_ready[read_channel_reg] ||
      head_read_index == desc_consumer[read_channel_reg*16+:16])
  else
    $error(
        "head of channel %0d holds index %0d, consumer at %0d",
        read_channel_reg,
        head_read_index,
        desc_consumer[read_channel_reg*16+:16]
    );

  // ---------------------------------------------------------------------------
  // Fetches in flight, kept apart from the generation
  // ---------------------------------------------------------------------------
  // Every claimed fetch is queued here until its check ends, and a flush of
  // its channel marks it dropped. Checks end in claim order. At most eight
  // reads and the nine check stages are in flight, so 32 entries hold them.
  localparam SHADOW = 32;
  reg [4:0] shadow_write_reg;
  reg [4:0] shadow_read_reg;
  reg [3:0] shadow_channel_reg[0:SHADOW-1];
  reg [SHADOW-1:0] shadow_dropped_reg;
  reg [SHADOW-1:0] shadow_live_reg;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_write_reg   <= 5'd0;
      shadow_read_reg    <= 5'd0;
      shadow_dropped_reg <= {SHADOW{1'b0}};
      shadow_live_reg    <= {SHADOW{1'b0}};
    end else begin
      for (i = 0; i < SHADOW; i = i + 1) begin
        if (shadow_live_reg[i] && flush[shadow_channel_reg[i]]) shadow_dropped_reg[i] <= 1'b1;
      end
      if (check_valid) begin
        shadow_live_reg[shadow_read_reg] <= 1'b0;
        shadow_read_reg <= shadow_read_reg + 5'd1;
      end
      if (claim_valid) begin
        shadow_channel_reg[shadow_write_reg] <= claim_channel;
        shadow_dropped_reg[shadow_write_reg] <= flush[claim_channel];
        shadow_live_reg[shadow_write_reg] <= 1'b1;
        shadow_write_reg <= shadow_write_reg + 5'd1;
      end
    end
  end

  // No slot is filled by a fetch claimed before a flush of its channel, and
  // every other fetch fills one
  assert property (@(posedge clk) check_valid |->
      shadow_live_reg[shadow_read_reg] && shadow_channel_reg[shadow_read_reg] == check_channel &&
      check_fill == !(shadow_dropped_reg[shadow_read_reg] || flush[check_channel]))
  else
    $error(
        "descriptor of channel %0d: fill %0d, dropped by the flush model %0d",
        check_channel,
        check_fill,
        shadow_dropped_reg[shadow_read_reg]
    );

  // A channel is idle only with no fetch of its own outstanding, and holds
  // at most two descriptors, fetched or in flight
  reg [NUM_CHANNELS-1:0] shadow_busy;
  reg [NUM_CHANNELS-1:0] shadow_over;
  integer channel;
  integer outstanding;
  integer claimed;
  always @(*) begin
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      outstanding = 0;
      claimed = head_valid_reg[channel] + next_valid_reg[channel];
      for (i = 0; i < SHADOW; i = i + 1) begin
        if (shadow_live_reg[i] && shadow_channel_reg[i] == channel) begin
          outstanding = outstanding + 1;
          if (!shadow_dropped_reg[i]) claimed = claimed + 1;
        end
      end
      shadow_busy[channel] = outstanding != 0;
      shadow_over[channel] = claimed > 2;
    end
  end

  assert property (@(posedge clk) (shadow_busy & ~fetch_busy) == 0)
  else $error("channel idle with a fetch outstanding: %b", shadow_busy & ~fetch_busy);

  assert property (@(posedge clk) shadow_over == 0)
  else $error("channel with more than two descriptors held or in flight: %b", shadow_over);

endmodule

bind jk_sched_fetch jk_sched_fetch_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk              (clk),
    .unit_rst_n       (rst_n),
    .descriptor_return(descriptor_return),
    .order_m_valid    (order_m_valid),
    .claim_valid      (claim_valid_reg),
    .claim_channel    (stage_channel_reg),
    .order_s_ready    (order_s_ready),
    .head_take        (head_take),
    .head_take_channel(head_take_channel),
    .head_ready       (head_ready),
    .head_valid_reg   (head_valid_reg),
    .next_valid_reg   (next_valid_reg),
    .head_entry_reg   (head_entry_reg),
    .flush            (flush),
    .fetch_busy       (fetch_busy),
    .check_valid      (check_valid),
    .check_channel    (check_channel),
    .check_fill       (check_fill),
    .check_entry      (check_entry),
    .take_fill_head   (fill_head[check_channel]),
    .take_next_error  (next_error_reg[head_take_channel]),
    .take_next_slices (next_slices_reg[head_take_channel]),
    .take_next_total  (next_total_reg[head_take_channel]),
    .head_slices_log2 (head_slices_log2),
    .head_total       (head_total),
    .head_error       (head_error),
    .head_read_enable (head_read_enable),
    .head_read_channel(head_read_channel),
    .head_read_index  (head_read_index),
    .desc_consumer    (desc_consumer)
);

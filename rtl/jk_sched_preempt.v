// =============================================================================
// jk_sched_preempt.v
// Suspension policy, requests and suspended frames
// =============================================================================

`include "jk_defs.vh"

module jk_sched_preempt #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter SLOTS        = 16,
    parameter SLOT_W       = 4,
    parameter REMAINING_W  = 35
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [              NUM_CHANNELS-1:0] channel_enable,
    input wire [              NUM_CHANNELS-1:0] channel_preempt,
    input wire [                          31:0] preempt_threshold,
    input wire [NUM_CHANNELS*`JK_DEFICIT_W-1:0] deficit,
    input wire [              NUM_CHANNELS-1:0] deficit_positive,
    input wire [              NUM_CHANNELS-1:0] credit_hold,

    // Head-of-line reservation
    input wire                       reserve_valid,
    input wire [  `JK_CHANNEL_W-1:0] reserve_channel,
    input wire [`JK_MAX_ENGINES-1:0] reserve_mask,

    // Gang starts with the frame's own fields
    input wire                     gang_start,
    input wire [ `JK_ENGINE_W-1:0] gang_start_base,
    input wire [`JK_CHANNEL_W-1:0] gang_start_channel,
    input wire [   `JK_ADDR_W-1:0] gang_start_address,
    input wire [             31:0] gang_start_length,
    input wire [    `JK_ROW_W-1:0] gang_start_rows,
    input wire [              1:0] gang_start_slices_log2,
    input wire [             31:0] gang_start_region_start,
    input wire [             31:0] gang_start_region_big,
    input wire [             31:0] gang_start_region_small,
    input wire [              2:0] gang_start_region_split,
    input wire [       SLOT_W-1:0] gang_start_slot,

    // Gang phases
    input wire [NUM_ENGINES-1:0] gang_running,
    input wire [NUM_ENGINES-1:0] gang_error,
    input wire [NUM_ENGINES-1:0] gang_suspended,
    input wire [NUM_ENGINES-1:0] gang_ended,
    input wire [NUM_ENGINES-1:0] engine_owned,
    input wire [NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base,

    // Engine side
    output wire [            NUM_ENGINES-1:0] suspend_request,
    output wire [            NUM_ENGINES-1:0] suspend_group_valid,
    output wire [          NUM_ENGINES*8-1:0] suspend_group,
    input  wire [            NUM_ENGINES-1:0] suspend_ready,
    input  wire [NUM_ENGINES*REMAINING_W-1:0] remaining_bits,
    input  wire [            NUM_ENGINES-1:0] suspend_answer_valid,
    input  wire [            NUM_ENGINES-1:0] suspend_answer_take,
    input  wire [          NUM_ENGINES*8-1:0] suspend_answer_group,

    // Suspension state per gang base and per channel
    output wire [ NUM_ENGINES-1:0] suspend_taken,
    output wire [ NUM_ENGINES-1:0] engine_qualify,
    output wire [NUM_CHANNELS-1:0] suspend_count_increment,
    output wire [NUM_CHANNELS-1:0] channel_suspending,
    output wire [NUM_CHANNELS-1:0] channel_suspended,
    output wire [       SLOTS-1:0] slot_suspended,

    // Suspended frames as heads, and their resume and discard
    input  wire [  NUM_CHANNELS-1:0] suspended_discard,
    output wire [  NUM_CHANNELS-1:0] channel_resumable,
    output wire [NUM_CHANNELS*2-1:0] resume_slices_log2,
    input  wire                      resume_fire,
    input  wire [ `JK_CHANNEL_W-1:0] resume_channel,
    input  wire [  NUM_CHANNELS-1:0] allocation_reset,
    output wire [    `JK_ADDR_W-1:0] resume_address,
    output wire [              31:0] resume_length,
    output wire [     `JK_ROW_W-1:0] resume_rows,
    output wire [              31:0] resume_region_start,
    output wire [              31:0] resume_region_big,
    output wire [              31:0] resume_region_small,
    output wire [               2:0] resume_region_split,
    output wire [        SLOT_W-1:0] resume_slot
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer SUM_W = REMAINING_W + 3;

  // A partition's bit count must fit 32 bits, so a frame of 2^29 bytes or
  // more is never suspended
  localparam [31:0] LENGTH_LIMIT = 32'h2000_0000;

  // Remaining declared bits per engine of the gang that a boundary needs
  localparam [SUM_W-1:0] BITS_PER_ENGINE = 60000;

  // Request stages: the gang's bit sum is formed over three cycles from the
  // bit counts of the request cycle and the next, which the rule allows
  localparam integer REQUEST_STAGES = 3;

  integer                     b;
  integer                     c;
  integer                     e;
  integer                     k;

  // ---------------------------------------------------------------------------
  // Frame of each gang, kept by its base engine
  // ---------------------------------------------------------------------------
  reg     [`JK_CHANNEL_W-1:0] gang_channel_reg[0:`JK_MAX_ENGINES-1];
  reg     [   `JK_ADDR_W-1:0] gang_address_reg[0:`JK_MAX_ENGINES-1];
  reg     [             31:0] gang_length_reg [0:`JK_MAX_ENGINES-1];
  reg     [    `JK_ROW_W-1:0] gang_rows_reg   [0:`JK_MAX_ENGINES-1];
  reg     [              1:0] gang_slices_reg [0:`JK_MAX_ENGINES-1];
  reg     [             31:0] gang_start_reg  [0:`JK_MAX_ENGINES-1];
  reg     [             31:0] gang_big_reg    [0:`JK_MAX_ENGINES-1];
  reg     [             31:0] gang_small_reg  [0:`JK_MAX_ENGINES-1];
  reg     [              2:0] gang_split_reg  [0:`JK_MAX_ENGINES-1];
  reg     [       SLOT_W-1:0] gang_slot_reg   [0:`JK_MAX_ENGINES-1];

  // Kept for all eight bases, so that any engine index selects an entry
  always @(posedge clk) begin
    for (b = 0; b < `JK_MAX_ENGINES; b = b + 1) begin
      if (!rst_n || b >= NUM_ENGINES) begin
        gang_channel_reg[b] <= {`JK_CHANNEL_W{1'b0}};
        gang_address_reg[b] <= {`JK_ADDR_W{1'b0}};
        gang_length_reg[b]  <= 32'd0;
        gang_rows_reg[b]    <= {`JK_ROW_W{1'b0}};
        gang_slices_reg[b]  <= 2'd0;
        gang_start_reg[b]   <= 32'd0;
        gang_big_reg[b]     <= 32'd0;
        gang_small_reg[b]   <= 32'd0;
        gang_split_reg[b]   <= 3'd0;
        gang_slot_reg[b]    <= {SLOT_W{1'b0}};
      end else if (gang_start && gang_start_base == b[`JK_ENGINE_W-1:0]) begin
        gang_channel_reg[b] <= gang_start_channel;
        gang_address_reg[b] <= gang_start_address;
        gang_length_reg[b]  <= gang_start_length;
        gang_rows_reg[b]    <= gang_start_rows;
        gang_slices_reg[b]  <= gang_start_slices_log2;
        gang_start_reg[b]   <= gang_start_region_start;
        gang_big_reg[b]     <= gang_start_region_big;
        gang_small_reg[b]   <= gang_start_region_small;
        gang_split_reg[b]   <= gang_start_region_split;
        gang_slot_reg[b]    <= gang_start_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  reg [NUM_CHANNELS-1:0] suspending_reg;
  reg [NUM_CHANNELS-1:0] suspended_reg;
  reg [`JK_ENGINE_W-1:0] suspend_base_reg[0:NUM_CHANNELS-1];

  // Deficit below -T, registered
  reg [NUM_CHANNELS-1:0] below_reg;
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        below_reg[c] <= 1'b0;
      end else begin
        below_reg[c] <= $signed({deficit[c*`JK_DEFICIT_W+`JK_DEFICIT_W-1],
                                 deficit[c*`JK_DEFICIT_W+:`JK_DEFICIT_W]}) +
            $signed({{(`JK_DEFICIT_W - 31) {1'b0}}, preempt_threshold}) < 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Qualifying frames
  // ---------------------------------------------------------------------------
  reg [NUM_ENGINES-1:0] lapsed_reg;
  reg [NUM_ENGINES-1:0] taken_reg;

  reg [NUM_ENGINES-1:0] qualify;
  reg [`JK_MAX_ENGINES-1:0] gang_mask[0:NUM_ENGINES-1];
  reg [`JK_CHANNEL_W-1:0] channel_of;
  always @(*) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      gang_mask[b] = (8'hFF >> (4'd8 - (4'd1 << gang_slices_reg[b]))) << b;
      channel_of   = gang_channel_reg[b];
      qualify[b]   = 1'b0;
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (channel_of == c[`JK_CHANNEL_W-1:0]) begin
          qualify[b] = gang_running[b] && !gang_error[b] && channel_enable[c] &&
              channel_preempt[c] && below_reg[c] && !suspending_reg[c] && !suspended_reg[c] &&
              suspend_ready[b] && !lapsed_reg[b] && (gang_length_reg[b] < LENGTH_LIMIT);
        end
      end
    end
  end

  // Each engine of a qualifying gang, for the choice of a reserved block
  reg [NUM_ENGINES-1:0] engine_qualify_bits;
  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      engine_qualify_bits[e] = 1'b0;
      for (b = 0; b < NUM_ENGINES; b = b + 1) begin
        if (engine_gang_base[e*`JK_ENGINE_W+:`JK_ENGINE_W] == b[`JK_ENGINE_W-1:0]) begin
          engine_qualify_bits[e] = engine_owned[e] && qualify[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // The holder holds credit, and one frame per channel is requested: the one
  // whose gang has the lowest first engine
  reg holder_credit;
  always @(*) begin
    holder_credit = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (reserve_channel == c[`JK_CHANNEL_W-1:0]) begin
        holder_credit = credit_hold[c] && deficit_positive[c];
      end
    end
  end

  reg [NUM_ENGINES-1:0] candidate;
  reg [NUM_ENGINES-1:0] want;
  always @(*) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      candidate[b] = reserve_valid && holder_credit && qualify[b] &&
          (|(gang_mask[b] & reserve_mask));
    end
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      want[b] = candidate[b];
      for (k = 0; k < NUM_ENGINES; k = k + 1) begin
        if (k < b && candidate[k] && gang_channel_reg[k] == gang_channel_reg[b]) begin
          want[b] = 1'b0;
        end
      end
    end
  end

  // Remaining declared bits of every aligned block, three stages
  reg [REMAINING_W-1:0] engine_bits_reg[0:REQUEST_STAGES-1][0:7];
  reg [REMAINING_W:0] pair_bits_reg[1:REQUEST_STAGES-1][0:3];
  reg [REMAINING_W+1:0] quad_bits_reg[2:REQUEST_STAGES-1][0:1];
  reg [REMAINING_W+2:0] all_bits_reg;
  reg [NUM_ENGINES-1:0] request_stage_reg[1:REQUEST_STAGES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < REQUEST_STAGES; k = k + 1) begin
        for (e = 0; e < 8; e = e + 1) engine_bits_reg[k][e] <= {REMAINING_W{1'b0}};
      end
      for (k = 1; k < REQUEST_STAGES; k = k + 1) begin
        for (e = 0; e < 4; e = e + 1) pair_bits_reg[k][e] <= {(REMAINING_W + 1) {1'b0}};
      end
      for (e = 0; e < 2; e = e + 1) quad_bits_reg[2][e] <= {(REMAINING_W + 2) {1'b0}};
      all_bits_reg <= {(REMAINING_W + 3) {1'b0}};
    end else begin
      for (e = 0; e < 8; e = e + 1) begin
        engine_bits_reg[0][e] <= (e < NUM_ENGINES) ?
            remaining_bits[(e%NUM_ENGINES)*REMAINING_W+:REMAINING_W] : {REMAINING_W{1'b0}};
      end
      for (k = 1; k < REQUEST_STAGES; k = k + 1) begin
        for (e = 0; e < 8; e = e + 1) engine_bits_reg[k][e] <= engine_bits_reg[k-1][e];
      end
      for (e = 0; e < 4; e = e + 1) begin
        pair_bits_reg[1][e] <= {1'b0, engine_bits_reg[0][2*e]} + {1'b0, engine_bits_reg[0][2*e+1]};
        pair_bits_reg[2][e] <= pair_bits_reg[1][e];
      end
      for (e = 0; e < 2; e = e + 1) begin
        quad_bits_reg[2][e] <= {1'b0, pair_bits_reg[1][2*e]} + {1'b0, pair_bits_reg[1][2*e+1]};
      end
      all_bits_reg <= {1'b0, quad_bits_reg[2][0]} + {1'b0, quad_bits_reg[2][1]};
    end
  end

  // Gang's sum at the last stage
  reg [SUM_W-1:0] gang_bits[0:NUM_ENGINES-1];
  reg [NUM_ENGINES-1:0] bits_enough;
  localparam integer LAST = REQUEST_STAGES - 1;
  always @(*) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      case (gang_slices_reg[b])
        2'd0: gang_bits[b] = {3'd0, engine_bits_reg[LAST][b]};
        2'd1: gang_bits[b] = {2'd0, pair_bits_reg[LAST][b/2]};
        2'd2: gang_bits[b] = {1'b0, quad_bits_reg[LAST][b/4]};
        default: gang_bits[b] = all_bits_reg;
      endcase
      bits_enough[b] = gang_bits[b] > (BITS_PER_ENGINE << gang_slices_reg[b]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 1; k <= REQUEST_STAGES; k = k + 1) request_stage_reg[k] <= {NUM_ENGINES{1'b0}};
    end else begin
      request_stage_reg[1] <= want;
      for (k = 2; k <= REQUEST_STAGES; k = k + 1) begin
        request_stage_reg[k] <= request_stage_reg[k-1];
      end
    end
  end

  // The request is sent, or lapses at once, at the last stage
  wire [NUM_ENGINES-1:0] request_decide = request_stage_reg[REQUEST_STAGES];
  wire [NUM_ENGINES-1:0] request_send = request_decide & bits_enough & gang_running;
  wire [NUM_ENGINES-1:0] request_lapse = request_decide & ~request_send;

  // ---------------------------------------------------------------------------
  // Answers from the first engine
  // ---------------------------------------------------------------------------
  reg [NUM_ENGINES-1:0] request_reg;
  reg [NUM_ENGINES-1:0] group_valid_reg;
  reg [7:0] group_reg[0:NUM_ENGINES-1];

  // An answer counts only from the first engine of a gang whose channel is
  // suspending with that gang
  reg [NUM_ENGINES-1:0] answer_ours;
  always @(*) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      answer_ours[b] = 1'b0;
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (gang_channel_reg[b] == c[`JK_CHANNEL_W-1:0] && suspending_reg[c] &&
            suspend_base_reg[c] == b[`JK_ENGINE_W-1:0]) begin
          answer_ours[b] = suspend_answer_valid[b] && !taken_reg[b];
        end
      end
    end
  end
  wire [NUM_ENGINES-1:0] answer_take = answer_ours & suspend_answer_take;
  wire [NUM_ENGINES-1:0] answer_lapse = answer_ours & ~suspend_answer_take;

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        group_valid_reg[e] <= 1'b0;
        group_reg[e]       <= 8'd0;
      end else begin
        group_valid_reg[e] <= 1'b0;
        for (b = 0; b < NUM_ENGINES; b = b + 1) begin
          if (answer_take[b] && gang_mask[b][e]) begin
            group_valid_reg[e] <= 1'b1;
            group_reg[e]       <= suspend_answer_group[b*8+:8];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin
      if (!rst_n) begin
        request_reg[b] <= 1'b0;
        lapsed_reg[b]  <= 1'b0;
        taken_reg[b]   <= 1'b0;
      end else begin
        request_reg[b] <= request_send[b];
        if (gang_start && gang_start_base == b[`JK_ENGINE_W-1:0]) begin
          lapsed_reg[b] <= 1'b0;
          taken_reg[b]  <= 1'b0;
        end else begin
          if (request_lapse[b] || answer_lapse[b]) lapsed_reg[b] <= 1'b1;
          if (answer_take[b]) taken_reg[b] <= 1'b1;
          if (gang_suspended[b] || gang_ended[b]) taken_reg[b] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Suspending and suspended channels
  // ---------------------------------------------------------------------------
  reg [`JK_ADDR_W-1:0] saved_address_reg[0:NUM_CHANNELS-1];
  reg [31:0] saved_length_reg[0:NUM_CHANNELS-1];
  reg [`JK_ROW_W-1:0] saved_rows_reg[0:NUM_CHANNELS-1];
  reg [1:0] saved_slices_reg[0:NUM_CHANNELS-1];
  reg [31:0] saved_start_reg[0:NUM_CHANNELS-1];
  reg [31:0] saved_big_reg[0:NUM_CHANNELS-1];
  reg [31:0] saved_small_reg[0:NUM_CHANNELS-1];
  reg [2:0] saved_split_reg[0:NUM_CHANNELS-1];
  reg [SLOT_W-1:0] saved_slot_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] increment_reg;

  // Events of each channel from its gangs
  reg [NUM_CHANNELS-1:0] channel_request;
  reg [NUM_CHANNELS-1:0] channel_release;
  reg [NUM_CHANNELS-1:0] channel_complete;
  reg [`JK_ENGINE_W-1:0] channel_request_base[0:NUM_CHANNELS-1];
  reg [`JK_ENGINE_W-1:0] channel_complete_base[0:NUM_CHANNELS-1];
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      channel_request[c] = 1'b0;
      channel_release[c] = 1'b0;
      channel_complete[c] = 1'b0;
      channel_request_base[c] = {`JK_ENGINE_W{1'b0}};
      channel_complete_base[c] = {`JK_ENGINE_W{1'b0}};
      for (b = 0; b < NUM_ENGINES; b = b + 1) begin
        if (gang_channel_reg[b] == c[`JK_CHANNEL_W-1:0]) begin
          if (want[b]) begin
            channel_request[c] = 1'b1;
            channel_request_base[c] = b[`JK_ENGINE_W-1:0];
          end
          if (suspend_base_reg[c] == b[`JK_ENGINE_W-1:0] &&
              (request_lapse[b] || answer_lapse[b] || gang_ended[b])) begin
            channel_release[c] = 1'b1;
          end
          if (suspend_base_reg[c] == b[`JK_ENGINE_W-1:0] && gang_suspended[b]) begin
            channel_complete[c] = 1'b1;
            channel_complete_base[c] = b[`JK_ENGINE_W-1:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        suspending_reg[c]    <= 1'b0;
        suspended_reg[c]     <= 1'b0;
        suspend_base_reg[c]  <= {`JK_ENGINE_W{1'b0}};
        increment_reg[c]     <= 1'b0;
        saved_address_reg[c] <= {`JK_ADDR_W{1'b0}};
        saved_length_reg[c]  <= 32'd0;
        saved_rows_reg[c]    <= {`JK_ROW_W{1'b0}};
        saved_slices_reg[c]  <= 2'd0;
        saved_start_reg[c]   <= 32'd0;
        saved_big_reg[c]     <= 32'd0;
        saved_small_reg[c]   <= 32'd0;
        saved_split_reg[c]   <= 3'd0;
        saved_slot_reg[c]    <= {SLOT_W{1'b0}};
      end else begin
        increment_reg[c] <= channel_complete[c] && suspending_reg[c];
        if (channel_request[c] && !suspending_reg[c] && !suspended_reg[c]) begin
          suspending_reg[c]   <= 1'b1;
          suspend_base_reg[c] <= channel_request_base[c];
        end else if (suspending_reg[c] && channel_complete[c]) begin
          suspending_reg[c]    <= 1'b0;
          suspended_reg[c]     <= 1'b1;
          saved_address_reg[c] <= gang_address_reg[channel_complete_base[c]];
          saved_length_reg[c]  <= gang_length_reg[channel_complete_base[c]];
          saved_rows_reg[c]    <= gang_rows_reg[channel_complete_base[c]];
          saved_slices_reg[c]  <= gang_slices_reg[channel_complete_base[c]];
          saved_start_reg[c]   <= gang_start_reg[channel_complete_base[c]];
          saved_big_reg[c]     <= gang_big_reg[channel_complete_base[c]];
          saved_small_reg[c]   <= gang_small_reg[channel_complete_base[c]];
          saved_split_reg[c]   <= gang_split_reg[channel_complete_base[c]];
          saved_slot_reg[c]    <= gang_slot_reg[channel_complete_base[c]];
        end else if (suspending_reg[c] && channel_release[c]) begin
          suspending_reg[c] <= 1'b0;
        end
        if (suspended_reg[c] && ((resume_fire && resume_channel == c[`JK_CHANNEL_W-1:0]) ||
                                 allocation_reset[c])) begin
          suspended_reg[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] slot_suspended_bits;
  always @(*) begin
    slot_suspended_bits = {SLOTS{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (suspended_reg[c]) slot_suspended_bits[saved_slot_reg[c]] = 1'b1;
    end
  end

  // Fields of the suspended frame of the resuming channel
  localparam integer CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  wire [CHANNEL_INDEX_W-1:0] resume_index = resume_channel[CHANNEL_INDEX_W-1:0];

  assign resume_address = saved_address_reg[resume_index];
  assign resume_length = saved_length_reg[resume_index];
  assign resume_rows = saved_rows_reg[resume_index];
  assign resume_region_start = saved_start_reg[resume_index];
  assign resume_region_big = saved_big_reg[resume_index];
  assign resume_region_small = saved_small_reg[resume_index];
  assign resume_region_split = saved_split_reg[resume_index];
  assign resume_slot = saved_slot_reg[resume_index];

  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_channel
      assign resume_slices_log2[h*2+:2] = saved_slices_reg[h];
    end
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_engine
      assign suspend_group[h*8+:8] = group_reg[h];
    end
  endgenerate

  assign suspend_request = request_reg;
  assign suspend_group_valid = group_valid_reg;
  assign suspend_taken = taken_reg;
  assign engine_qualify = engine_qualify_bits;
  assign suspend_count_increment = increment_reg;
  assign channel_suspending = suspending_reg;
  assign channel_suspended = suspended_reg;
  assign channel_resumable = suspended_reg & ~suspended_discard;
  assign slot_suspended = slot_suspended_bits;

endmodule

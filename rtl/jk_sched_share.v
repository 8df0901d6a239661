// =============================================================================
// jk_sched_share.v
// Deficit accounting by weight in engine-cycles
// =============================================================================

`include "jk_defs.vh"

module jk_sched_share #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire                                 run,
    input wire [             NUM_CHANNELS-1:0] channel_enable,
    input wire [NUM_CHANNELS*`JK_WEIGHT_W-1:0] weight,

    // Backlog of each channel
    input wire [NUM_CHANNELS-1:0] fetch_busy,
    input wire [NUM_CHANNELS-1:0] desc_queued,
    input wire [NUM_CHANNELS-1:0] ring_blocked,
    input wire [NUM_CHANNELS-1:0] head_ready,
    input wire [NUM_CHANNELS-1:0] channel_stopped,
    input wire [NUM_CHANNELS-1:0] channel_resumable,

    // Charges
    input wire [ NUM_CHANNELS*4-1:0] channel_engines,
    input wire [    NUM_ENGINES-1:0] engine_owned,
    input wire                       reserve_valid,
    input wire [  `JK_CHANNEL_W-1:0] reserve_channel,
    input wire [`JK_MAX_ENGINES-1:0] reserve_mask,
    input wire                       desc_take_valid,
    input wire [  `JK_CHANNEL_W-1:0] desc_take_channel,

    // Selection
    input  wire [              NUM_CHANNELS-1:0] credit_request,
    input  wire [              NUM_CHANNELS-1:0] credit_hold,
    output wire                                  transfer_busy,
    output wire [              NUM_CHANNELS-1:0] deficit_positive,
    output wire [NUM_CHANNELS*`JK_DEFICIT_W-1:0] deficit,
    output wire [              NUM_CHANNELS-1:0] backlogged
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam DEFICIT_W = `JK_DEFICIT_W;
  localparam QUANTUM_LOG2 = `JK_QUANTUM_LOG2;
  localparam ADDEND_W = `JK_WEIGHT_W + QUANTUM_LOG2 + 2;
  localparam CHARGE_W = QUANTUM_LOG2 + 2;
  localparam AMOUNT_W = QUANTUM_LOG2 + 1;
  localparam MOVE_W = 16;
  localparam MOVE_HIGH_W = DEFICIT_W - MOVE_W;
  localparam LOW_W = 20;
  localparam HIGH_W = DEFICIT_W - LOW_W;

  localparam [DEFICIT_W-1:0] QUANTUM = {{(DEFICIT_W - 1) {1'b0}}, 1'b1} << QUANTUM_LOG2;
  localparam [MOVE_W-1:0] MOVE_FULL = {MOVE_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Prefix networks of the split sums
  // ---------------------------------------------------------------------------
  // The lower adds and the upper increments and decrements are written as
  // parallel prefix networks, because synthesis built them as ripple chains
  // from + and - and then missed the clock on them.

  // Bit i is set where every bit of value below i is set
  function automatic [HIGH_W-1:0] ones_below;
    input [HIGH_W-1:0] value;
    reg [HIGH_W-1:0] span;
    integer distance;
    integer bit_index;
    begin
      span = value;
      for (distance = 1; distance < HIGH_W; distance = distance * 2) begin
        for (bit_index = HIGH_W - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          span[bit_index] = span[bit_index] & span[bit_index-distance];
        end
      end
      ones_below = {span[HIGH_W-2:0], 1'b1};
    end
  endfunction

  // Lower sum with its carry out
  function automatic [LOW_W:0] low_add;
    input [LOW_W-1:0] left;
    input [LOW_W-1:0] right;
    reg [LOW_W-1:0] generate_span;
    reg [LOW_W-1:0] propagate_span;
    integer distance;
    integer bit_index;
    begin
      generate_span  = left & right;
      propagate_span = left ^ right;
      for (distance = 1; distance < LOW_W; distance = distance * 2) begin
        for (bit_index = LOW_W - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          generate_span[bit_index] = generate_span[bit_index] |
              (propagate_span[bit_index] & generate_span[bit_index-distance]);
          propagate_span[bit_index] = propagate_span[bit_index] &
              propagate_span[bit_index-distance];
        end
      end
      low_add = {generate_span[LOW_W-1], (left ^ right) ^ {generate_span[LOW_W-2:0], 1'b0}};
    end
  endfunction

  // A grant reaches the deficits three cycles after its decision, so the
  // next decision waits until the positive flags show it
  localparam [1:0] COOLDOWN_CYCLES = 2'd2;

  integer                       c;
  integer                       e;

  // ---------------------------------------------------------------------------
  // Backlog and reservation idle time, registered
  // ---------------------------------------------------------------------------
  reg     [   NUM_CHANNELS-1:0] backlogged_reg;
  reg     [   NUM_CHANNELS-1:0] fetching_reg;
  reg     [   NUM_CHANNELS-1:0] credit_hold_reg;
  reg     [     `JK_ENGINE_W:0] idle_count_reg;
  reg     [  `JK_CHANNEL_W-1:0] idle_channel_reg;
  reg                           idle_valid_reg;
  reg     [`JK_MAX_ENGINES-1:0] idle_mask_reg;
  reg     [     `JK_ENGINE_W:0] idle_count;

  // Idle reserved engines
  always @(*) begin
    idle_count = {(`JK_ENGINE_W + 1) {1'b0}};
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (reserve_mask[e] && !engine_owned[e]) begin
        idle_count = idle_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      backlogged_reg   <= {NUM_CHANNELS{1'b0}};
      fetching_reg     <= {NUM_CHANNELS{1'b0}};
      credit_hold_reg  <= {NUM_CHANNELS{1'b0}};
      idle_count_reg   <= {(`JK_ENGINE_W + 1) {1'b0}};
      idle_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      idle_valid_reg   <= 1'b0;
      idle_mask_reg    <= {`JK_MAX_ENGINES{1'b0}};
    end else begin
      backlogged_reg <= ({NUM_CHANNELS{run}} & channel_enable & ~channel_stopped &
          ~ring_blocked & (fetch_busy | desc_queued)) | ({NUM_CHANNELS{run}} & channel_resumable);
      fetching_reg <= {NUM_CHANNELS{run}} & channel_enable & ~channel_stopped & ~head_ready &
          (fetch_busy | desc_queued);
      credit_hold_reg <= credit_hold & (~channel_stopped | channel_resumable);
      idle_count_reg <= reserve_valid ? idle_count : {(`JK_ENGINE_W + 1) {1'b0}};
      idle_channel_reg <= reserve_channel;
      idle_valid_reg <= reserve_valid;
      idle_mask_reg <= reserve_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle charge moved on a takeover
  // ---------------------------------------------------------------------------
  // The reservation's idle charge is kept as one sum, because a wider block
  // either holds the narrower one or misses it. The move's step,
  // min(move_left_reg, 2^16 - 1), and its negation are registered with the
  // amount left, so that the addends only select them.
  reg [DEFICIT_W-1:0] idle_sum_reg;
  reg idle_seen_reg;
  reg [`JK_CHANNEL_W-1:0] idle_holder_reg;
  reg [`JK_MAX_ENGINES-1:0] idle_block_reg;
  reg [DEFICIT_W-1:0] move_left_reg;
  reg [MOVE_W-1:0] move_refund_reg;
  reg [MOVE_W:0] move_charge_reg;
  reg [NUM_CHANNELS-1:0] move_from_reg;
  reg [NUM_CHANNELS-1:0] move_to_reg;

  wire takeover = idle_valid_reg && idle_seen_reg && idle_channel_reg != idle_holder_reg;
  wire block_kept = (idle_mask_reg & idle_block_reg) == idle_block_reg;
  wire move_start = takeover && block_kept;
  wire [DEFICIT_W-1:0] idle_step = {{(DEFICIT_W - `JK_ENGINE_W - 1) {1'b0}}, idle_count_reg};
  wire idle_sum_more = |idle_sum_reg[DEFICIT_W-1:MOVE_W];

  // Idle sum as a lower add and an upper increment on its carry
  wire [LOW_W:0] idle_low_sum = low_add(idle_sum_reg[LOW_W-1:0], idle_step[LOW_W-1:0]);
  wire [HIGH_W-1:0] idle_high = idle_sum_reg[DEFICIT_W-1:LOW_W];
  wire [HIGH_W-1:0] idle_high_up = idle_high ^ ones_below(idle_high);
  wire [DEFICIT_W-1:0] idle_sum_next = {
    idle_low_sum[LOW_W] ? idle_high_up : idle_high, idle_low_sum[LOW_W-1:0]
  };
  wire [MOVE_HIGH_W-1:0] move_high = move_left_reg[DEFICIT_W-1:MOVE_W];
  wire [MOVE_W-1:0] move_low = move_left_reg[MOVE_W-1:0];
  wire move_more = |move_high;
  wire move_more_after = |move_high[MOVE_HIGH_W-1:1];

  // Next amount and step
  reg [DEFICIT_W-1:0] move_left_next;
  reg [MOVE_W-1:0] move_refund_next;
  always @(*) begin
    move_left_next   = {DEFICIT_W{1'b0}};
    move_refund_next = {MOVE_W{1'b0}};
    if (move_start) begin
      move_left_next   = idle_sum_reg;
      move_refund_next = idle_sum_more ? MOVE_FULL : idle_sum_reg[MOVE_W-1:0];
    end else if (move_more && move_low == MOVE_FULL) begin
      move_left_next   = {move_high, {MOVE_W{1'b0}}};
      move_refund_next = MOVE_FULL;
    end else if (move_more) begin
      move_left_next   = {move_high - 1'b1, move_low + 1'b1};
      move_refund_next = move_more_after ? MOVE_FULL : move_low + 1'b1;
    end
  end

  wire [MOVE_W:0] move_charge_next = -{1'b0, move_refund_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_sum_reg    <= {DEFICIT_W{1'b0}};
      idle_seen_reg   <= 1'b0;
      idle_holder_reg <= {`JK_CHANNEL_W{1'b0}};
      idle_block_reg  <= {`JK_MAX_ENGINES{1'b0}};
      move_left_reg   <= {DEFICIT_W{1'b0}};
      move_refund_reg <= {MOVE_W{1'b0}};
      move_charge_reg <= {(MOVE_W + 1) {1'b0}};
      move_from_reg   <= {NUM_CHANNELS{1'b0}};
      move_to_reg     <= {NUM_CHANNELS{1'b0}};
    end else begin
      idle_seen_reg   <= idle_valid_reg;
      idle_holder_reg <= idle_channel_reg;
      idle_block_reg  <= idle_mask_reg;
      if (!idle_valid_reg || (takeover && !block_kept)) begin
        idle_sum_reg <= idle_valid_reg ? idle_step : {DEFICIT_W{1'b0}};
      end else begin
        idle_sum_reg <= idle_sum_next;
      end

      move_left_reg   <= move_left_next;
      move_refund_reg <= move_refund_next;
      move_charge_reg <= move_charge_next;
      if (move_start) begin
        for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
          move_from_reg[c] <= idle_holder_reg == c[`JK_CHANNEL_W-1:0];
          move_to_reg[c]   <= idle_channel_reg == c[`JK_CHANNEL_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flags of each deficit
  // ---------------------------------------------------------------------------
  // Loaded with the deficit from the same next value (see Deficits below), so
  // that no reader and no cap or saturation decision loads deficit_reg.
  // near_low_reg holds the lower part only while the deficit is within 2^20
  // below zero, where a DESC charge can stop at its floor, and is 0 elsewhere.
  // quantum_low_reg holds the bits below one quantum for the DESC charge of
  // a channel of WEIGHT 0.
  reg [NUM_CHANNELS-1:0] positive_reg;
  reg [NUM_CHANNELS-1:0] over_quantum_reg;
  reg [NUM_CHANNELS-1:0] top_reg;
  reg [NUM_CHANNELS-1:0] bottom_reg;
  reg [NUM_CHANNELS-1:0] far_reg;
  reg [NUM_CHANNELS*LOW_W-1:0] near_low_reg;
  reg [NUM_CHANNELS*QUANTUM_LOG2-1:0] quantum_low_reg;

  // ---------------------------------------------------------------------------
  // Replenishment decision
  // ---------------------------------------------------------------------------
  // Both holding terms are registered in the same cycle, so that a head taken
  // for admission passes from one to the other without a gap
  reg replenish_reg;
  reg [1:0] cooldown_reg;
  wire [NUM_CHANNELS-1:0] holding = (fetching_reg | credit_hold_reg) & positive_reg;
  wire replenish_now = (|credit_request) && !(|holding) && (cooldown_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      replenish_reg <= 1'b0;
      cooldown_reg  <= 2'd0;
    end else begin
      replenish_reg <= replenish_now;
      if (replenish_now) begin
        cooldown_reg <= COOLDOWN_CYCLES;
      end else if (cooldown_reg != 2'd0) begin
        cooldown_reg <= cooldown_reg - 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESC charge above the floor
  // ---------------------------------------------------------------------------
  // Only the low bits are added, because WEIGHT x 512 is less than 2^17 and
  // a deficit below -2^(LOW_W - 1) has no room above the floor. With WEIGHT
  // 0 the floor is zero, so a deficit of at most one quantum is charged down
  // to it.
  localparam [AMOUNT_W-1:0] AMOUNT_FULL = QUANTUM[AMOUNT_W-1:0];

  function automatic [AMOUNT_W-1:0] desc_amount;
    input far;
    input positive;
    input over;
    input [LOW_W-1:0] near_low;
    input [QUANTUM_LOG2-1:0] quantum_low;
    input [`JK_WEIGHT_W-1:0] channel_weight;
    reg [LOW_W:0] room;
    begin
      room = {near_low[LOW_W-1], near_low} +
          {{(LOW_W + 1 - `JK_WEIGHT_W - QUANTUM_LOG2) {1'b0}}, channel_weight,
           {QUANTUM_LOG2{1'b0}}};
      if (near_low[LOW_W-1]) begin
        if (room[LOW_W]) begin
          desc_amount = {AMOUNT_W{1'b0}};
        end else if (|room[LOW_W-1:QUANTUM_LOG2]) begin
          desc_amount = AMOUNT_FULL;
        end else begin
          desc_amount = {1'b0, room[QUANTUM_LOG2-1:0]};
        end
      end else if (far) begin
        desc_amount = {AMOUNT_W{1'b0}};
      end else if (over || (channel_weight != {`JK_WEIGHT_W{1'b0}})) begin
        desc_amount = AMOUNT_FULL;
      end else begin
        desc_amount = {positive && (quantum_low == {QUANTUM_LOG2{1'b0}}), quantum_low};
      end
    end
  endfunction

  reg [NUM_CHANNELS*AMOUNT_W-1:0] desc_amount_reg;
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        desc_amount_reg[c*AMOUNT_W+:AMOUNT_W] <= {AMOUNT_W{1'b0}};
      end else begin
        desc_amount_reg[c*AMOUNT_W+:AMOUNT_W] <= desc_amount(
            far_reg[c],
            positive_reg[c],
            over_quantum_reg[c],
            near_low_reg[c*LOW_W+:LOW_W],
            quantum_low_reg[c*QUANTUM_LOG2+:QUANTUM_LOG2],
            weight[c*`JK_WEIGHT_W+:`JK_WEIGHT_W]
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Each cycle's change, registered
  // ---------------------------------------------------------------------------
  reg [ADDEND_W-1:0] addend_reg[0:NUM_CHANNELS-1];
  reg [CHARGE_W-1:0] charge    [0:NUM_CHANNELS-1];
  reg [ADDEND_W-1:0] grant     [0:NUM_CHANNELS-1];
  reg [ADDEND_W-1:0] moved     [0:NUM_CHANNELS-1];

  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      // Engine, idle and DESC charges
      charge[c] = {{(CHARGE_W - 4) {1'b0}}, channel_engines[c*4+:4]};
      if (idle_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        charge[c] = charge[c] + {{(CHARGE_W - `JK_ENGINE_W - 1) {1'b0}}, idle_count_reg};
      end
      if (desc_take_valid && desc_take_channel == c[`JK_CHANNEL_W-1:0]) begin
        charge[c] = charge[c] +
            {{(CHARGE_W - AMOUNT_W) {1'b0}}, desc_amount_reg[c*AMOUNT_W+:AMOUNT_W]};
      end

      // Grant
      grant[c] = {ADDEND_W{1'b0}};
      if (replenish_reg && backlogged_reg[c]) begin
        grant[c] = {2'b00, weight[c*`JK_WEIGHT_W+:`JK_WEIGHT_W], {QUANTUM_LOG2{1'b0}}};
      end

      // Move step
      moved[c] = {ADDEND_W{1'b0}};
      if (move_to_reg[c]) begin
        moved[c] = {{(ADDEND_W - MOVE_W - 1) {move_charge_reg[MOVE_W]}}, move_charge_reg};
      end else if (move_from_reg[c]) begin
        moved[c] = {{(ADDEND_W - MOVE_W) {1'b0}}, move_refund_reg};
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        addend_reg[c] <= {ADDEND_W{1'b0}};
      end else begin
        addend_reg[c] <= grant[c] + moved[c] - {{(ADDEND_W - CHARGE_W) {1'b0}}, charge[c]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------
  // The lower part is added in full. The upper part is chosen by the lower
  // add's carry between two candidates that are formed beside the add, each
  // with the cap and the saturation already applied from registered flags.
  // The flags of the next value are chosen by the same carry, so that the
  // loop holds only the lower add, the upper increment or decrement and the
  // final select.
  reg  [   DEFICIT_W-1:0] deficit_reg                     [0:NUM_CHANNELS-1];
  reg  [   DEFICIT_W-1:0] capped                          [0:NUM_CHANNELS-1];
  wire [NUM_CHANNELS-1:0] over_quantum = over_quantum_reg;

  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      capped[c] = QUANTUM + {{(DEFICIT_W - ADDEND_W) {addend_reg[c][ADDEND_W-1]}}, addend_reg[c]};
    end
  end

  // Flag bundles: upper part negative, bits below its sign all ones, all zeros
  localparam FLAG_NEGATIVE = 2;
  localparam FLAG_ONES = 1;
  localparam FLAG_ZEROS = 0;
  // Lower part nonzero, above one quantum
  localparam LOW_NONZERO = 1;
  localparam LOW_OVER = 0;

  // Flags of a next value: positive, above one quantum, at the top of the
  // range, at the bottom, negative out of the DESC floor's reach, and within
  // 2^20 below zero
  localparam NEXT_POSITIVE = 5;
  localparam NEXT_OVER = 4;
  localparam NEXT_TOP = 3;
  localparam NEXT_BOTTOM = 2;
  localparam NEXT_FAR = 1;
  localparam NEXT_NEAR = 0;

  function automatic [5:0] value_flags;
    input [2:0] high_flags;
    input [1:0] low_flags;
    input low_top;
    reg negative;
    reg upper_ones;
    reg upper_zeros;
    begin
      negative = high_flags[FLAG_NEGATIVE];
      upper_ones = high_flags[FLAG_ONES];
      upper_zeros = high_flags[FLAG_ZEROS];
      value_flags[NEXT_POSITIVE] = !negative && (!upper_zeros || low_flags[LOW_NONZERO]);
      value_flags[NEXT_OVER] = !negative && (!upper_zeros || low_flags[LOW_OVER]);
      value_flags[NEXT_TOP] = !negative && upper_ones;
      value_flags[NEXT_BOTTOM] = negative && upper_zeros;
      value_flags[NEXT_FAR] = negative && !(upper_ones && low_top);
      value_flags[NEXT_NEAR] = negative && upper_ones;
    end
  endfunction

  wire [NUM_CHANNELS*DEFICIT_W-1:0] deficit_next;
  wire [    NUM_CHANNELS*LOW_W-1:0] near_low_next;
  wire [          NUM_CHANNELS-1:0] positive_next;
  wire [          NUM_CHANNELS-1:0] over_quantum_next;
  wire [          NUM_CHANNELS-1:0] top_next;
  wire [          NUM_CHANNELS-1:0] bottom_next;
  wire [          NUM_CHANNELS-1:0] far_next;

  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_deficit
      // Lower add
      wire [ADDEND_W-1:0] addend = addend_reg[h];
      wire addend_negative = addend[ADDEND_W-1];
      wire [LOW_W-1:0] addend_low = {{(LOW_W - ADDEND_W) {addend_negative}}, addend};
      wire [LOW_W-1:0] value_low = deficit_reg[h][LOW_W-1:0];
      wire [LOW_W:0] low_sum = low_add(value_low, addend_low);
      wire carry = low_sum[LOW_W];

      // Lower sum tests, the zero test without the carries
      wire low_sum_zero = (value_low ^ addend_low) ==
          {value_low[LOW_W-2:0] | addend_low[LOW_W-2:0], 1'b0};
      wire low_sum_over = (|low_sum[LOW_W-1:QUANTUM_LOG2+1]) ||
          (low_sum[QUANTUM_LOG2] && (|low_sum[QUANTUM_LOG2-1:0]));

      // Upper part and its neighbours
      wire [HIGH_W-1:0] high = deficit_reg[h][DEFICIT_W-1:LOW_W];
      wire [HIGH_W-1:0] high_up = high ^ ones_below(high);
      wire [HIGH_W-1:0] high_down = high ^ ones_below(~high);
      wire middle_ones = &high[HIGH_W-2:1];
      wire middle_zeros = ~|high[HIGH_W-2:1];
      wire [2:0] high_flags = {high[HIGH_W-1], middle_ones && high[0], middle_zeros && !high[0]};
      wire [2:0] up_flags = {
        high[HIGH_W-1] ^ (middle_ones && high[0]), middle_ones && !high[0], middle_ones && high[0]
      };
      wire [2:0] down_flags = {
        high[HIGH_W-1] ^ (middle_zeros && !high[0]),
        middle_zeros && !high[0],
        middle_zeros && high[0]
      };

      // Cap and saturation
      wire cap = !backlogged_reg[h] && over_quantum[h];
      wire rise = top_reg[h] && !addend_negative;
      wire fall = bottom_reg[h] && addend_negative;
      wire [HIGH_W-1:0] capped_high = capped[h][DEFICIT_W-1:LOW_W];
      wire [LOW_W-1:0] capped_low = capped[h][LOW_W-1:0];
      wire capped_negative = capped[h][DEFICIT_W-1];
      wire [2:0] capped_flags = {capped_negative, capped_negative, !capped_negative};
      wire [1:0] capped_low_flags = {
        |capped_low,
        (|capped_low[LOW_W-1:QUANTUM_LOG2+1]) ||
            (capped_low[QUANTUM_LOG2] && (|capped_low[QUANTUM_LOG2-1:0]))
      };
      wire [1:0] sum_low_flags = {!low_sum_zero, low_sum_over};

      // Candidate with a carry out of the lower part
      wire [HIGH_W-1:0] carry_high =
          cap ? capped_high : (addend_negative || top_reg[h]) ? high : high_up;
      wire [LOW_W-1:0] carry_low = cap ? capped_low : rise ? {LOW_W{1'b1}} : low_sum[LOW_W-1:0];
      wire [2:0] carry_high_flags =
          cap ? capped_flags : (addend_negative || top_reg[h]) ? high_flags : up_flags;
      wire [1:0] carry_low_flags = cap ? capped_low_flags : rise ? 2'b11 : sum_low_flags;

      // Candidate without
      wire [HIGH_W-1:0] plain_high =
          cap ? capped_high : (!addend_negative || bottom_reg[h]) ? high : high_down;
      wire [LOW_W-1:0] plain_low = cap ? capped_low : fall ? {LOW_W{1'b0}} : low_sum[LOW_W-1:0];
      wire [2:0] plain_high_flags =
          cap ? capped_flags : (!addend_negative || bottom_reg[h]) ? high_flags : down_flags;
      wire [1:0] plain_low_flags = cap ? capped_low_flags : fall ? 2'b00 : sum_low_flags;

      // Final select
      wire [5:0] carry_flags = value_flags(carry_high_flags, carry_low_flags, carry_low[LOW_W-1]);
      wire [5:0] plain_flags = value_flags(plain_high_flags, plain_low_flags, plain_low[LOW_W-1]);
      wire [LOW_W-1:0] carry_near_low = carry_flags[NEXT_NEAR] ? carry_low : {LOW_W{1'b0}};
      wire [LOW_W-1:0] plain_near_low = plain_flags[NEXT_NEAR] ? plain_low : {LOW_W{1'b0}};
      wire [5:0] flags_next = carry ? carry_flags : plain_flags;

      assign deficit_next[h*DEFICIT_W+:DEFICIT_W] =
          carry ? {carry_high, carry_low} : {plain_high, plain_low};
      assign near_low_next[h*LOW_W+:LOW_W] = carry ? carry_near_low : plain_near_low;
      assign positive_next[h] = flags_next[NEXT_POSITIVE];
      assign over_quantum_next[h] = flags_next[NEXT_OVER];
      assign top_next[h] = flags_next[NEXT_TOP];
      assign bottom_next[h] = flags_next[NEXT_BOTTOM];
      assign far_next[h] = flags_next[NEXT_FAR];
    end
  endgenerate

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        deficit_reg[c] <= {DEFICIT_W{1'b0}};
      end else begin
        deficit_reg[c] <= deficit_next[c*DEFICIT_W+:DEFICIT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      positive_reg     <= {NUM_CHANNELS{1'b0}};
      over_quantum_reg <= {NUM_CHANNELS{1'b0}};
      top_reg          <= {NUM_CHANNELS{1'b0}};
      bottom_reg       <= {NUM_CHANNELS{1'b0}};
      far_reg          <= {NUM_CHANNELS{1'b0}};
      near_low_reg     <= {(NUM_CHANNELS * LOW_W) {1'b0}};
      quantum_low_reg  <= {(NUM_CHANNELS * QUANTUM_LOG2) {1'b0}};
    end else begin
      positive_reg     <= positive_next;
      over_quantum_reg <= over_quantum_next;
      top_reg          <= top_next;
      bottom_reg       <= bottom_next;
      far_reg          <= far_next;
      near_low_reg     <= near_low_next;
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        quantum_low_reg[c*QUANTUM_LOG2+:QUANTUM_LOG2] <= deficit_next[c*DEFICIT_W+:QUANTUM_LOG2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The deficits go out for the testbench only, and jk_sched leaves them
  // unconnected
  assign backlogged = backlogged_reg;
  assign transfer_busy = (reserve_valid && idle_valid_reg && reserve_channel != idle_channel_reg) ||
      takeover || (|move_left_reg);
  assign deficit_positive = positive_reg;

  genvar k;
  generate
    for (k = 0; k < NUM_CHANNELS; k = k + 1) begin : gen_out
      assign deficit[k*DEFICIT_W+:DEFICIT_W] = deficit_reg[k];
    end
  endgenerate

endmodule

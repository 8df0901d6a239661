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
  localparam HIGH_W = DEFICIT_W + 1 - LOW_W;

  localparam [DEFICIT_W-1:0] DEFICIT_MAX = {1'b0, {(DEFICIT_W - 1) {1'b1}}};
  localparam [DEFICIT_W-1:0] DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};
  localparam [DEFICIT_W-1:0] QUANTUM = {{(DEFICIT_W - 1) {1'b0}}, 1'b1} << QUANTUM_LOG2;
  localparam [MOVE_W-1:0] MOVE_FULL = {MOVE_W{1'b1}};
  localparam [MOVE_W:0] MOVE_FULL_BACK = {1'b1, {(MOVE_W - 1) {1'b0}}, 1'b1};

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
      backlogged_reg <= {NUM_CHANNELS{run}} & channel_enable & ~channel_stopped &
          ~ring_blocked & (fetch_busy | desc_queued);
      fetching_reg <= {NUM_CHANNELS{run}} & channel_enable & ~channel_stopped & ~head_ready &
          (fetch_busy | desc_queued);
      credit_hold_reg <= credit_hold & ~channel_stopped;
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
  wire [MOVE_HIGH_W-1:0] move_high = move_left_reg[DEFICIT_W-1:MOVE_W];
  wire [MOVE_W-1:0] move_low = move_left_reg[MOVE_W-1:0];
  wire move_more = |move_high;
  wire move_more_after = |move_high[MOVE_HIGH_W-1:1];

  // Next amount and step
  reg [DEFICIT_W-1:0] move_left_next;
  reg [MOVE_W-1:0] move_refund_next;
  reg [MOVE_W:0] move_charge_next;
  always @(*) begin
    move_left_next   = {DEFICIT_W{1'b0}};
    move_refund_next = {MOVE_W{1'b0}};
    move_charge_next = {(MOVE_W + 1) {1'b0}};
    if (move_start) begin
      move_left_next = idle_sum_reg;
      if (idle_sum_more) begin
        move_refund_next = MOVE_FULL;
        move_charge_next = MOVE_FULL_BACK;
      end else begin
        move_refund_next = idle_sum_reg[MOVE_W-1:0];
        move_charge_next = -{1'b0, idle_sum_reg[MOVE_W-1:0]};
      end
    end else if (move_more && move_low == MOVE_FULL) begin
      move_left_next   = {move_high, {MOVE_W{1'b0}}};
      move_refund_next = MOVE_FULL;
      move_charge_next = MOVE_FULL_BACK;
    end else if (move_more) begin
      move_left_next = {move_high - 1'b1, move_low + 1'b1};
      if (move_more_after) begin
        move_refund_next = MOVE_FULL;
        move_charge_next = MOVE_FULL_BACK;
      end else begin
        move_refund_next = move_low + 1'b1;
        move_charge_next = {1'b1, ~move_low};
      end
    end
  end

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
        idle_sum_reg <= idle_sum_reg + idle_step;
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
  // Replenishment decision
  // ---------------------------------------------------------------------------
  reg [DEFICIT_W-1:0] deficit_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] positive;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      positive[c] = !deficit_reg[c][DEFICIT_W-1] && (|deficit_reg[c][DEFICIT_W-2:0]);
    end
  end

  // Both holding terms are registered in the same cycle, so that a head taken
  // for admission passes from one to the other without a gap
  reg replenish_reg;
  reg [1:0] cooldown_reg;
  wire [NUM_CHANNELS-1:0] holding = (fetching_reg | credit_hold_reg) & positive;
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
  // a deficit below -2^(LOW_W - 1) has no room above the floor
  localparam [AMOUNT_W-1:0] AMOUNT_FULL = QUANTUM[AMOUNT_W-1:0];

  function automatic [AMOUNT_W-1:0] desc_amount;
    input [DEFICIT_W-1:0] value;
    input [`JK_WEIGHT_W-1:0] channel_weight;
    reg near;
    reg [LOW_W:0] room;
    begin
      near = &value[DEFICIT_W-1:LOW_W-1];
      room = {value[LOW_W-1], value[LOW_W-1:0]} +
          {{(LOW_W + 1 - `JK_WEIGHT_W - QUANTUM_LOG2) {1'b0}}, channel_weight,
           {QUANTUM_LOG2{1'b0}}};
      if (!value[DEFICIT_W-1]) begin
        desc_amount = AMOUNT_FULL;
      end else if (!near || room[LOW_W]) begin
        desc_amount = {AMOUNT_W{1'b0}};
      end else if (|room[LOW_W-1:QUANTUM_LOG2]) begin
        desc_amount = AMOUNT_FULL;
      end else begin
        desc_amount = {1'b0, room[QUANTUM_LOG2-1:0]};
      end
    end
  endfunction

  reg [NUM_CHANNELS*AMOUNT_W-1:0] desc_amount_reg;
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        desc_amount_reg[c*AMOUNT_W+:AMOUNT_W] <= {AMOUNT_W{1'b0}};
      end else begin
        desc_amount_reg[c*AMOUNT_W+:AMOUNT_W] <=
            desc_amount(deficit_reg[c], weight[c*`JK_WEIGHT_W+:`JK_WEIGHT_W]);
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
  // The upper part moves only by the lower add's carry and the addend's sign,
  // so it is formed as an increment and a decrement beside the lower add. A
  // ripple add of the whole width misses the clock.
  function automatic [DEFICIT_W+1:0] split_sum;
    input [DEFICIT_W-1:0] value;
    input [ADDEND_W-1:0] addend;
    reg [DEFICIT_W:0] a;
    reg [LOW_W-1:0] b;
    reg [LOW_W:0] low;
    reg [HIGH_W-1:0] high_up;
    reg [HIGH_W-1:0] high_down;
    reg [HIGH_W-1:0] high;
    begin
      a = {value[DEFICIT_W-1], value};
      b = {{(LOW_W - ADDEND_W) {addend[ADDEND_W-1]}}, addend};
      low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
      high_up = a[DEFICIT_W:LOW_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
      high_down = a[DEFICIT_W:LOW_W] - {{(HIGH_W - 1) {1'b0}}, 1'b1};
      case ({
        addend[ADDEND_W-1], low[LOW_W]
      })
        2'b01:   high = high_up;
        2'b10:   high = high_down;
        default: high = a[DEFICIT_W:LOW_W];
      endcase
      split_sum = {low[LOW_W], high, low[LOW_W-1:0]};
    end
  endfunction

  reg [DEFICIT_W+1:0] sum[0:NUM_CHANNELS-1];
  reg [DEFICIT_W-1:0] capped[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] over_quantum;
  reg [NUM_CHANNELS-1:0] over_top;
  reg [NUM_CHANNELS-1:0] over_bottom;

  // Overflow is taken from the registered deficit and the carry, because only
  // the top and bottom values of the upper part can wrap
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      sum[c] = split_sum(deficit_reg[c], addend_reg[c]);
      capped[c] = QUANTUM + {{(DEFICIT_W - ADDEND_W) {addend_reg[c][ADDEND_W-1]}}, addend_reg[c]};
      over_quantum[c] = !deficit_reg[c][DEFICIT_W-1] &&
          (deficit_reg[c][DEFICIT_W-2:0] > QUANTUM[DEFICIT_W-2:0]);
      over_top[c] = !deficit_reg[c][DEFICIT_W-1] && (&deficit_reg[c][DEFICIT_W-2:LOW_W]) &&
          !addend_reg[c][ADDEND_W-1] && sum[c][DEFICIT_W+1];
      over_bottom[c] = deficit_reg[c][DEFICIT_W-1] && !(|deficit_reg[c][DEFICIT_W-2:LOW_W]) &&
          addend_reg[c][ADDEND_W-1] && !sum[c][DEFICIT_W+1];
    end
  end

  // Cap and saturation
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        deficit_reg[c] <= {DEFICIT_W{1'b0}};
      end else if (!backlogged_reg[c] && over_quantum[c]) begin
        deficit_reg[c] <= capped[c];
      end else if (over_top[c]) begin
        deficit_reg[c] <= DEFICIT_MAX;
      end else if (over_bottom[c]) begin
        deficit_reg[c] <= DEFICIT_MIN;
      end else begin
        deficit_reg[c] <= sum[c][DEFICIT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign backlogged = backlogged_reg;
  assign transfer_busy = (reserve_valid && idle_valid_reg && reserve_channel != idle_channel_reg) ||
      takeover || (|move_left_reg);

  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_out
      assign deficit_positive[h] = positive[h];
      assign deficit[h*DEFICIT_W+:DEFICIT_W] = deficit_reg[h];
    end
  endgenerate

endmodule

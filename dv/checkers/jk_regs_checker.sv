// =============================================================================
// jk_regs_checker.sv
// Assertions on the AXI4-Lite port, interrupt and preemption
// =============================================================================

`include "jk_defs.vh"

module jk_regs_checker #(
    parameter NUM_CHANNELS = 16
) (
    input wire        clk,
    input wire        unit_rst_n,
    input wire        s_axil_awready,
    input wire        s_axil_wready,
    input wire        s_axil_arready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire [31:0] irq_status_reg,
    input wire [31:0] irq_enable_reg,
    input wire [NUM_CHANNELS-1:0] channel_enable,
    input wire [NUM_CHANNELS-1:0] channel_busy,
    input wire [NUM_CHANNELS-1:0] preempt_reg,
    input wire [NUM_CHANNELS*(`JK_ADDR_W-12)-1:0] save_base_reg,
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_limit,
    input wire [3:0] preempt_stage_reg,
    input wire [`JK_CHANNEL_W-1:0] check_channel_reg,
    input wire check_save_ok_reg,
    input wire read_fire,
    input wire read_channel_page,
    input wire [6:0] read_offset,
    input wire [`JK_CHANNEL_W-1:0] read_channel,
    input wire [NUM_CHANNELS-1:0] suspend_hit_reg,
    input wire [NUM_CHANNELS*32-1:0] suspend_count,
    input wire        irq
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

  // No transfer is accepted in reset. These two take the unit's own reset,
  // which is asserted at the edge they check from, so they are never disabled.
  assert property (@(posedge clk) disable iff (1'b0)
      !unit_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("register port ready in reset");
  // Written from the reset cycle forward, because $past of the first clock
  // would read the start state before any reset edge
  assert property (@(posedge clk) disable iff (1'b0) !unit_rst_n |=> !s_axil_bvalid && !s_axil_rvalid)
  else $error("register response valid after a reset cycle");

  // Responses are held, with stable payload, until taken
  assert property (@(posedge clk)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before ready");
  assert property (@(posedge clk)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read data dropped or changed before ready");

  // One transaction in each direction: no new address while a response waits
  assert property (@(posedge clk) s_axil_bvalid |-> !s_axil_awready)
  else $error("write address accepted with a response pending");
  assert property (@(posedge clk) s_axil_rvalid |-> !s_axil_arready)
  else $error("read address accepted with data pending");

  // Level interrupt follows status and enable one cycle later
  assert property (@(posedge clk) ##1 irq == |($past(
      irq_status_reg
  ) & $past(
      irq_enable_reg
  )))
  else $error("interrupt differs from status and enable");

  // ---------------------------------------------------------------------------
  // Preemption controls
  // ---------------------------------------------------------------------------
  localparam integer GRANULE_W = `JK_ADDR_W - 12;
  localparam [GRANULE_W:0] SAVE_SPAN = `JK_SAVE_GRANULES - 1;

  // Save area of each channel against its window
  reg [NUM_CHANNELS-1:0] save_outside;
  integer c;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      save_outside[c] = (save_base_reg[c*GRANULE_W+:GRANULE_W] <
                         window_base[c*GRANULE_W+:GRANULE_W]) ||
          ({1'b0, save_base_reg[c*GRANULE_W+:GRANULE_W]} + SAVE_SPAN >
           {1'b0, window_limit[c*GRANULE_W+:GRANULE_W]});
    end
  end

  // An enabled channel has PREEMPT only with its save area inside its window
  assert property (@(posedge clk)
      (channel_enable & preempt_reg & save_outside) == 0)
  else $error("PREEMPT on enabled channels %b with the save area outside the window",
              channel_enable & preempt_reg & save_outside);

  // SAVE_BASE changes only after a cycle in which its channel was disabled
  // and idle
  reg [NUM_CHANNELS*GRANULE_W-1:0] save_base_last_reg;
  reg [NUM_CHANNELS-1:0] save_locked_last_reg;
  reg [NUM_CHANNELS-1:0] preempt_last_reg;
  reg [NUM_CHANNELS-1:0] enable_last_reg;
  always @(posedge clk) begin
    save_base_last_reg   <= save_base_reg;
    save_locked_last_reg <= channel_enable | channel_busy;
    preempt_last_reg     <= preempt_reg;
    enable_last_reg      <= channel_enable;
  end
  reg [NUM_CHANNELS-1:0] save_moved;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      save_moved[c] = save_base_reg[c*GRANULE_W+:GRANULE_W] !=
          save_base_last_reg[c*GRANULE_W+:GRANULE_W];
    end
  end
  assert property (@(posedge clk) ##1
      (save_moved & save_locked_last_reg) == 0)
  else $error("SAVE_BASE of channels %b changed while enabled or busy",
              save_moved & save_locked_last_reg);

  // PREEMPT rises on a channel enabled throughout only after a passed
  // save-area check of that channel
  wire [NUM_CHANNELS-1:0] preempt_rise = preempt_reg & ~preempt_last_reg & channel_enable &
      enable_last_reg;
  wire [`JK_MAX_CHANNELS-1:0] check_passed = (preempt_stage_reg[3] && check_save_ok_reg) ?
      ({{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << check_channel_reg) : {`JK_MAX_CHANNELS{1'b0}};
  assert property (@(posedge clk) ##1
      (preempt_rise & ~$past(check_passed[NUM_CHANNELS-1:0])) == 0)
  else $error("PREEMPT of enabled channels %b rose without a save-area check", preempt_rise);

  // SUSPENDS steps by one in the cycle after each completed suspension and
  // otherwise holds
  reg [NUM_CHANNELS*32-1:0] suspend_count_last_reg;
  reg [NUM_CHANNELS-1:0] suspend_hit_last_reg;
  always @(posedge clk) begin
    suspend_count_last_reg <= suspend_count;
    suspend_hit_last_reg   <= suspend_hit_reg;
  end
  reg [NUM_CHANNELS-1:0] suspend_step_wrong;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      suspend_step_wrong[c] = suspend_count[c*32+:32] != suspend_count_last_reg[c*32+:32] +
          {31'd0, suspend_hit_last_reg[c]};
    end
  end
  assert property (@(posedge clk) ##1 $past(rst_n) |-> suspend_step_wrong == 0)
  else $error("SUSPENDS of channels %b stepped other than by its increments", suspend_step_wrong);

  // A read of SUSPENDS returns the channel's count
  reg [31:0] read_suspend_count;
  always @(*) begin
    read_suspend_count = 32'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (read_channel == c[`JK_CHANNEL_W-1:0]) read_suspend_count = suspend_count[c*32+:32];
    end
  end
  assert property (@(posedge clk)
      read_fire && read_channel_page && read_offset == `JK_CH_SUSPENDS |=>
      s_axil_rdata == $past(read_suspend_count))
  else $error("SUSPENDS read %h", s_axil_rdata);

endmodule

bind jk_regs jk_regs_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .channel_enable(channel_enable),
    .channel_busy  (channel_busy),
    .preempt_reg   (preempt_reg),
    .save_base_reg (save_base_reg),
    .window_base   (window_base),
    .window_limit  (window_limit),
    .preempt_stage_reg(preempt_stage_reg),
    .check_channel_reg(check_channel_reg),
    .check_save_ok_reg(check_save_ok_reg),
    .read_fire     (read_fire),
    .read_channel_page(read_channel_page),
    .read_offset(read_offset),
    .read_channel(read_channel),
    .suspend_hit_reg(suspend_hit_reg),
    .suspend_count(suspend_count),
    .irq           (irq)
);

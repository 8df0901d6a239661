// =============================================================================
// jk_regs_checker.sv
// Assertions on the AXI4-Lite port and interrupt
// =============================================================================

module jk_regs_checker (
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

endmodule

bind jk_regs jk_regs_checker assertions (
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
    .irq           (irq)
);

// =============================================================================
// tb_jk_cabac_reset.sv
// Control outputs of the netlist after reset from unknown values
// =============================================================================

`include "jk_defs.vh"

module tb_jk_cabac_reset;

  // Every register of the netlist starts unknown. The reset is held long
  // enough for the deepest reset chain, then the ports stay idle.
  localparam int RESET_CYCLES = 32;
  localparam int IDLE_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Ports
  // ===========================================================================
  wire                        s_axil_awready;
  wire                        s_axil_wready;
  wire                        s_axil_bvalid;
  wire [                 1:0] s_axil_bresp;
  wire                        s_axil_arready;
  wire                        s_axil_rvalid;
  wire [                31:0] s_axil_rdata;
  wire [                 1:0] s_axil_rresp;
  wire                        m_axi_arvalid;
  wire [    `JK_AXI_ID_W-1:0] m_axi_arid;
  wire [      `JK_ADDR_W-1:0] m_axi_araddr;
  wire [                 7:0] m_axi_arlen;
  wire [                 2:0] m_axi_arsize;
  wire [                 1:0] m_axi_arburst;
  wire [                 3:0] m_axi_arcache;
  wire [                 2:0] m_axi_arprot;
  wire                        m_axi_rready;
  wire                        m_axi_awvalid;
  wire [    `JK_AXI_ID_W-1:0] m_axi_awid;
  wire [      `JK_ADDR_W-1:0] m_axi_awaddr;
  wire [                 7:0] m_axi_awlen;
  wire [                 2:0] m_axi_awsize;
  wire [                 1:0] m_axi_awburst;
  wire [                 3:0] m_axi_awcache;
  wire [                 2:0] m_axi_awprot;
  wire                        m_axi_wvalid;
  wire [  `JK_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`JK_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire                        m_axi_wlast;
  wire                        m_axi_bready;
  wire                        irq;

  // The netlist carries its parameters, so none are given here
  jk_cabac u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ('0),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ('0),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ('0),
      .m_axi_bresp   (2'b00),
      .irq           (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  // Handshakes and the interrupt; data outputs are free while not valid
  wire [10:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  localparam string CONTROL_NAMES[11] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "irq"
  };

  int unknown_cycles = 0;
  int unknown_at_start = 0;

  initial begin
    // Registered outputs are unknown before the first edge; with none, the
    // run did not start from unknown values and the check would prove nothing
    #0.5;
    foreach (control[bit_index]) unknown_at_start += $isunknown(control[bit_index]);
    if (unknown_at_start == 0) $error("no control output is unknown before the first edge");

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      for (int bit_index = 0; bit_index < 11; bit_index++) begin
        if ($isunknown(control[10-bit_index])) begin
          $error("%s is %b after reset", CONTROL_NAMES[bit_index], control[10-bit_index]);
          unknown_cycles++;
        end
      end
    end

    if (unknown_cycles == 0) begin
      $display("%0d control outputs unknown before reset, all known in each of %0d cycles after it",
               unknown_at_start, IDLE_CYCLES);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

// =============================================================================
// jk_tb_dut.svh
// Ports and instance of jk_cabac for the testbenches
// =============================================================================

  // The including module gives clk, rst_n and the three build parameters,
  // and drives the register port (reg) and the memory responses (wire).
  // A netlist top has its parameters declared for this instance only.

  // AXI4-Lite registers
  reg                         s_axil_awvalid;
  wire                        s_axil_awready;
  reg  [  `JK_REG_ADDR_W-1:0] s_axil_awaddr;
  reg                         s_axil_wvalid;
  wire                        s_axil_wready;
  reg  [                31:0] s_axil_wdata;
  wire                        s_axil_bvalid;
  reg                         s_axil_bready;
  wire [                 1:0] s_axil_bresp;
  reg                         s_axil_arvalid;
  wire                        s_axil_arready;
  reg  [  `JK_REG_ADDR_W-1:0] s_axil_araddr;
  wire                        s_axil_rvalid;
  reg                         s_axil_rready;
  wire [                31:0] s_axil_rdata;
  wire [                 1:0] s_axil_rresp;

  // AXI4 memory
  wire                        m_axi_arvalid;
  wire                        m_axi_arready;
  wire [    `JK_AXI_ID_W-1:0] m_axi_arid;
  wire [      `JK_ADDR_W-1:0] m_axi_araddr;
  wire [                 7:0] m_axi_arlen;
  /* verilator lint_off UNUSEDSIGNAL */  // the fixed fields are checked by the bound checker
  wire [                 2:0] m_axi_arsize;
  wire [                 1:0] m_axi_arburst;
  wire [                 3:0] m_axi_arcache;
  wire [                 2:0] m_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        m_axi_rvalid;
  wire                        m_axi_rready;
  wire [    `JK_AXI_ID_W-1:0] m_axi_rid;
  wire [  `JK_AXI_DATA_W-1:0] m_axi_rdata;
  wire [                 1:0] m_axi_rresp;
  wire                        m_axi_rlast;
  wire                        m_axi_awvalid;
  wire                        m_axi_awready;
  wire [    `JK_AXI_ID_W-1:0] m_axi_awid;
  wire [      `JK_ADDR_W-1:0] m_axi_awaddr;
  wire [                 7:0] m_axi_awlen;
  /* verilator lint_off UNUSEDSIGNAL */  // the fixed fields are checked by the bound checker
  wire [                 2:0] m_axi_awsize;
  wire [                 1:0] m_axi_awburst;
  wire [                 3:0] m_axi_awcache;
  wire [                 2:0] m_axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        m_axi_wvalid;
  wire                        m_axi_wready;
  wire [  `JK_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`JK_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire                        m_axi_wlast;
  wire                        m_axi_bvalid;
  wire                        m_axi_bready;
  wire [    `JK_AXI_ID_W-1:0] m_axi_bid;
  wire [                 1:0] m_axi_bresp;
  wire                        irq;

  jk_cabac #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_WIDTH   (MAX_WIDTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

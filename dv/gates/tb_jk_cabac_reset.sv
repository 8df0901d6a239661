// =============================================================================
// tb_jk_cabac_reset.sv
// Control outputs of the netlist after reset from unknown values
// =============================================================================

`include "jk_defs.vh"

module tb_jk_cabac_reset;

`include "jk_tb_build.svh"

  // Every register of the netlist starts unknown. The reset is held long
  // enough for the deepest reset chain, then the ports stay idle.
  localparam int RESET_CYCLES = 32;
  localparam int IDLE_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Device under test, ports idle
  // ===========================================================================
`include "jk_tb_dut.svh"

  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_bready  = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b1;
  end

  assign m_axi_arready = 1'b1;
  assign m_axi_rvalid  = 1'b0;
  assign m_axi_rid     = '0;
  assign m_axi_rdata   = '0;
  assign m_axi_rresp   = 2'b00;
  assign m_axi_rlast   = 1'b0;
  assign m_axi_awready = 1'b1;
  assign m_axi_wready  = 1'b1;
  assign m_axi_bvalid  = 1'b0;
  assign m_axi_bid     = '0;
  assign m_axi_bresp   = 2'b00;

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

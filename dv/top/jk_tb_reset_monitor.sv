// =============================================================================
// jk_tb_reset_monitor.sv
// Closed ports around every reset
// =============================================================================

module jk_tb_reset_monitor #(
    // Edges after the first low sample of rst_n at which the ports are
    // closed first, and after the first high sample at which they open
    parameter int CLOSE_EDGES = 1,
    parameter int OPEN_EDGES  = 2,
    // irq is low at every edge this many edges after a low sample
    parameter int IRQ_EDGES   = 3
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite registers
    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire s_axil_wvalid,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire s_axil_rready,

    // AXI4 memory
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire m_axi_bready,

    input wire irq
);

  localparam int CHANNELS = 10;
  localparam int MAX_ERROR_LINES = 20;
  localparam int HISTORY = OPEN_EDGES > IRQ_EDGES ? OPEN_EDGES : IRQ_EDGES;
  localparam string NAMES[CHANNELS] = '{
      "register AW",
      "register W",
      "register B",
      "register AR",
      "register R",
      "memory AR",
      "memory R",
      "memory AW",
      "memory W",
      "memory B"
  };
  localparam string BLOCK_SIGNALS[CHANNELS] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready"
  };

  // Handshake of each channel, and the half of it that the block drives
  logic [CHANNELS-1:0] valid;
  logic [CHANNELS-1:0] ready;
  logic [CHANNELS-1:0] block_side;

  always_comb begin
    valid = {
      m_axi_bvalid,
      m_axi_wvalid,
      m_axi_awvalid,
      m_axi_rvalid,
      m_axi_arvalid,
      s_axil_rvalid,
      s_axil_arvalid,
      s_axil_bvalid,
      s_axil_wvalid,
      s_axil_awvalid
    };
    ready = {
      m_axi_bready,
      m_axi_wready,
      m_axi_awready,
      m_axi_rready,
      m_axi_arready,
      s_axil_rready,
      s_axil_arready,
      s_axil_bready,
      s_axil_wready,
      s_axil_awready
    };
    block_side = {
      m_axi_bready,
      m_axi_wvalid,
      m_axi_awvalid,
      m_axi_rready,
      m_axi_arvalid,
      s_axil_rvalid,
      s_axil_arready,
      s_axil_bvalid,
      s_axil_wready,
      s_axil_awready
    };
  end

  // Bit k: rst_n was sampled low k + 1 edges ago
  logic   [HISTORY-1:0] low_before = '0;
  longint               edge_count = 0;
  longint               low_first;
  longint               low_last;
  longint               closed_first;
  bit                   closed_before = 1'b0;
  bit                   reset_seen = 1'b0;
  int                   errors = 0;
  int                   resets = 0;

  initial begin
    if (CLOSE_EDGES < 1 || OPEN_EDGES < 2 || CLOSE_EDGES > OPEN_EDGES || IRQ_EDGES < 1) begin
      $fatal(1, "reset monitor: CLOSE_EDGES %0d, OPEN_EDGES %0d or IRQ_EDGES %0d out of range",
             CLOSE_EDGES, OPEN_EDGES, IRQ_EDGES);
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERROR_LINES) $error("%s", text);
    else if (errors == MAX_ERROR_LINES + 1) $error("reset monitor: further errors are counted only");
  endfunction

  always @(posedge clk) begin
    bit closed;
    edge_count++;
    closed = |low_before[OPEN_EDGES-1:CLOSE_EDGES-1];

    // Closed: the block drives every valid and ready low, so nothing passes
    if (closed) begin
      for (int k = 0; k < CHANNELS; k++) begin
        if (block_side[k] !== 1'b0) begin
          fail($sformatf(
               "cycle %0d: %s is %b while the port is closed (rst_n sampled low last at cycle %0d)",
               edge_count,
               BLOCK_SIGNALS[k],
               block_side[k],
               low_last
               ));
        end
        if (valid[k] === 1'b1 && ready[k] === 1'b1) begin
          fail($sformatf(
               "cycle %0d: %s handshake completed while the port is closed (rst_n sampled low last at cycle %0d)",
               edge_count,
               NAMES[k],
               low_last
               ));
        end
      end
    end

    // Open: the block takes read data at once
    if (!closed && reset_seen && m_axi_rready !== 1'b1) begin
      fail($sformatf("cycle %0d: m_axi_rready is %b while the port is open", edge_count,
                     m_axi_rready));
    end

    if (low_before[IRQ_EDGES-1] && irq !== 1'b0) begin
      fail($sformatf("cycle %0d: irq is %b %0d cycles after rst_n was sampled low", edge_count,
                     irq, IRQ_EDGES));
    end

    // One line a reset, once its ports open again
    if (closed && !closed_before) closed_first = edge_count;
    if (!closed && closed_before) begin
      resets++;
      $display("reset %0d: rst_n sampled low at cycles %0d to %0d, ports closed at cycles %0d to %0d",
               resets, low_first, low_last, closed_first, edge_count - 1);
    end
    closed_before = closed;

    if (!rst_n) begin
      reset_seen = 1'b1;
      if (!low_before[0] && !closed) low_first = edge_count;
      low_last = edge_count;
    end
    low_before = {low_before[HISTORY-2:0], !rst_n};
  end

endmodule

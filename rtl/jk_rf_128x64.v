// =============================================================================
// jk_rf_128x64.v
// Simulation model of the 128x64 register-file macro
// =============================================================================

// The module carries the macro's cell and pin names so that the same instance
// maps to the macro in synthesis, where this model is left out. A read of the
// address written in the same cycle returns unknown data, because the macro's
// timing model does not define it; jk_ram_1r1w forwards that case itself.

/* verilator lint_off DECLFILENAME */  // the model takes the macro's cell name
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] memory[0:127];

  // Write port with a bit mask
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read, held while not enabled
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end
  end

endmodule
/* verilator lint_on DECLFILENAME */

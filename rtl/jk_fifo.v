// =============================================================================
// jk_fifo.v
// FIFO on the RAM wrapper with a registered output
// =============================================================================

// The RAM's read register is the head of the FIFO. A pop reads the next entry
// in the same cycle, and a push into an empty FIFO is read through the
// wrapper's write forwarding, so the FIFO passes one entry per cycle.
// DEPTH must be at least 2.

module jk_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam ADDRESS_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_VALUE = DEPTH;
  localparam [ADDRESS_W-1:0] LAST_ADDRESS = LAST_INDEX[ADDRESS_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];

  // ===========================================================================
  // State
  // ===========================================================================
  reg [ADDRESS_W-1:0] write_pointer_reg;
  reg [ADDRESS_W-1:0] read_pointer_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] stored_reg;
  reg head_valid_reg;

  wire pop = head_valid_reg && m_ready;
  wire push = s_valid && s_ready;

  // Entries in the RAM that the head has not taken yet
  wire read_enable = (!head_valid_reg || pop) && ((stored_reg != {COUNT_W{1'b0}}) || push);

  // ===========================================================================
  // Storage
  // ===========================================================================
  jk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_pointer_reg),
      .read_data    (m_data),
      .write_enable (push),
      .write_address(write_pointer_reg),
      .write_data   (s_data)
  );

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {ADDRESS_W{1'b0}};
      read_pointer_reg  <= {ADDRESS_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
      stored_reg        <= {COUNT_W{1'b0}};
      head_valid_reg    <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_reg <= (write_pointer_reg == LAST_ADDRESS) ? {ADDRESS_W{1'b0}} :
            write_pointer_reg + 1'b1;
      end
      if (read_enable) begin
        read_pointer_reg <= (read_pointer_reg == LAST_ADDRESS) ? {ADDRESS_W{1'b0}} :
            read_pointer_reg + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
      case ({
        push, read_enable
      })
        2'b10:   stored_reg <= stored_reg + 1'b1;
        2'b01:   stored_reg <= stored_reg - 1'b1;
        default: stored_reg <= stored_reg;
      endcase
      if (read_enable) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  assign s_ready = (count_reg != FULL_COUNT) || m_ready;
  assign m_valid = head_valid_reg;
  assign count   = count_reg;

endmodule

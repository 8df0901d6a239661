// =============================================================================
// jk_fifo_checker.sv
// Assertions on the FIFO wrapper
// =============================================================================

module jk_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       unit_rst_n,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1)-1:0] count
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

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] EMPTY = {COUNT_W{1'b0}};

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;
  wire [COUNT_W-1:0] count_expected = $past(
      count
  ) + {{COUNT_W - 1{1'b0}}, $past(
      push
  )} - {{COUNT_W - 1{1'b0}}, $past(
      pop
  )};

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  input_held :
  assert property (s_valid && !s_ready |=> s_valid)
  else $error("jk_fifo: push withdrawn before it was taken");

  input_stable :
  assert property (s_valid && !s_ready |=> $stable(s_data))
  else $error("jk_fifo: push data changed while waiting");

  output_held :
  assert property (m_valid && !m_ready |=> m_valid)
  else $error("jk_fifo: entry withdrawn before it was taken");

  output_stable :
  assert property (m_valid && !m_ready |=> $stable(m_data))
  else $error("jk_fifo: head changed while waiting");

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  no_overflow :
  assert property (count == FULL && !pop |-> !s_ready)
  else $error("jk_fifo: ready while full");

  no_underflow :
  assert property (count == EMPTY |-> !m_valid)
  else $error("jk_fifo: entry offered while empty");

  count_bound :
  assert property (count <= FULL)
  else $error("jk_fifo: count %0d above the depth %0d", count, DEPTH);

  count_step :
  assert property (1'b1 |=> count == count_expected)
  else $error("jk_fifo: count %0d does not follow the handshakes", count);

  head_when_filled :
  assert property (count != EMPTY |-> m_valid)
  else $error("jk_fifo: entries held but none offered");

  full_throughput :
  assert property (count == FULL && m_ready |-> s_ready)
  else $error("jk_fifo: a pop did not make room for a push when full");

endmodule

bind jk_fifo jk_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_jk_fifo_checker (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .count     (count)
);

// =============================================================================
// jk_gang_checker.sv
// Assertions on neighbor routes and their queues
// =============================================================================

module jk_gang_checker #(
    parameter NUM_ENGINES = 8
) (
    input wire                      clk,
    input wire                      unit_rst_n,
    input wire [   NUM_ENGINES-1:0] engine_owned,
    input wire [ NUM_ENGINES*3-1:0] engine_gang_base,
    input wire [ NUM_ENGINES*2-1:0] engine_gang_size_log2,
    input wire [   NUM_ENGINES-1:0] s_neighbor_valid,
    input wire [   NUM_ENGINES-1:0] s_neighbor_ready,
    input wire [   NUM_ENGINES-1:0] s_neighbor_row_end,
    input wire [   NUM_ENGINES-1:0] m_neighbor_valid,
    input wire [   NUM_ENGINES-1:0] m_neighbor_ready,
    input wire [NUM_ENGINES*64-1:0] m_neighbor_data,
    input wire [ NUM_ENGINES*7-1:0] m_neighbor_column,
    input wire [   NUM_ENGINES-1:0] m_neighbor_to_line_buffer,
    input wire [ NUM_ENGINES*3-1:0] queue_count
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

  // The routes follow the owner table one cycle later, and a reset puts
  // every engine in a gang of its own for the edge after it
  `define JK_GANG_SETTLED(e) \
  (engine_owned[e] && $past(rst_n) && $past(engine_owned[e]) && \
   $past(engine_gang_base[e*3+:3]) == engine_gang_base[e*3+:3] && \
   $past(engine_gang_size_log2[e*2+:2]) == engine_gang_size_log2[e*2+:2])

  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_engine
      wire [2:0] base = engine_gang_base[e*3+:3];
      wire [3:0] size = 4'd1 << engine_gang_size_log2[e*2+:2];
      // Neighbors in the ring of the gang
      wire [2:0] previous = (e == base) ? base + size[2:0] - 3'd1 : e - 1;
      wire [2:0] next = (e + 1 == base + size) ? base : e + 1;
      wire [2:0] count = queue_count[e*3+:3];
      wire [2:0] next_count = queue_count[next*3+:3];

      routes_reset :
      assert property (@(posedge clk) !$past(rst_n) |->
                       count == 3'd0 && s_neighbor_ready[e] && m_neighbor_to_line_buffer[e])
      else $error("route or queue of engine %0d not at its reset value after a reset", e);

      // A sender's ready comes from its receiver's queue alone
      assert property (@(posedge clk)
      `JK_GANG_SETTLED(e)
      |-> s_neighbor_ready[e] == (next_count <= 3'd1))
      else $error("engine %0d sees a ready that is not its receiver's queue room", e);

      // A lone row end needs no handshake, so it must always find room
      assert property (@(posedge clk)
      `JK_GANG_SETTLED(e)
      && s_neighbor_row_end[previous] && !s_neighbor_valid[previous] |-> count < 3'd4)
      else $error("lone row end from engine %0d finds the queue of engine %0d full", previous, e);

      assert property (@(posedge clk)
      `JK_GANG_SETTLED(e)
      |-> m_neighbor_to_line_buffer[e] == (e == base))
      else $error("line buffer flag of engine %0d is wrong", e);

      // Properties arriving at an engine are held and stable until taken
      assert property (@(posedge clk)
      `JK_GANG_SETTLED(e)
      && m_neighbor_valid[e] &&
          !m_neighbor_ready[e] |=> !engine_owned[e] || (m_neighbor_valid[e] && $stable(
          m_neighbor_data[e*64+:64]
      ) && $stable(
          m_neighbor_column[e*7+:7]
      )))
      else $error("neighbor properties into engine %0d dropped or changed before ready", e);
    end
  endgenerate

  `undef JK_GANG_SETTLED

endmodule

bind jk_gang jk_gang_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) assertions (
    .clk                      (clk),
    .unit_rst_n               (rst_n),
    .engine_owned             (engine_owned),
    .engine_gang_base         (engine_gang_base),
    .engine_gang_size_log2    (engine_gang_size_log2),
    .s_neighbor_valid         (s_neighbor_valid),
    .s_neighbor_ready         (s_neighbor_ready),
    .s_neighbor_row_end       (s_neighbor_row_end),
    .m_neighbor_valid         (m_neighbor_valid),
    .m_neighbor_ready         (m_neighbor_ready),
    .m_neighbor_data          (m_neighbor_data),
    .m_neighbor_column        (m_neighbor_column),
    .m_neighbor_to_line_buffer(m_neighbor_to_line_buffer),
    .queue_count              (queue_count)
);

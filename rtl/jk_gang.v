// =============================================================================
// jk_gang.v
// Neighbor-property crossbar between the engines of each gang
// =============================================================================

`include "jk_defs.vh"

module jk_gang #(
    parameter NUM_ENGINES = 8
) (
    input wire clk,
    input wire rst_n,

    // Owner table
    input wire [             NUM_ENGINES-1:0] engine_owned,
    input wire [NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base,
    input wire [           NUM_ENGINES*2-1:0] engine_gang_size_log2,

    // Properties leaving each engine
    input  wire [             NUM_ENGINES-1:0] s_neighbor_valid,
    output wire [             NUM_ENGINES-1:0] s_neighbor_ready,
    input  wire [NUM_ENGINES*`JK_RECORD_W-1:0] s_neighbor_data,
    input  wire [NUM_ENGINES*`JK_COLUMN_W-1:0] s_neighbor_column,
    input  wire [             NUM_ENGINES-1:0] s_neighbor_row_end,

    // Properties entering each engine
    output wire [             NUM_ENGINES-1:0] m_neighbor_valid,
    input  wire [             NUM_ENGINES-1:0] m_neighbor_ready,
    output wire [NUM_ENGINES*`JK_RECORD_W-1:0] m_neighbor_data,
    output wire [NUM_ENGINES*`JK_COLUMN_W-1:0] m_neighbor_column,
    output wire [             NUM_ENGINES-1:0] m_neighbor_row_end,
    output wire [             NUM_ENGINES-1:0] m_neighbor_to_line_buffer
);

  localparam ENGINE_INDEX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;

  integer                      e;

  // ---------------------------------------------------------------------------
  // Routes, registered from the owner table
  // ---------------------------------------------------------------------------
  // A free engine is routed as a gang of one. The owner table is written at
  // admission and the gang starts several cycles later, so the one-cycle delay
  // of the routes is never seen by a live gang.
  reg     [ENGINE_INDEX_W-1:0] source_reg      [0:NUM_ENGINES-1];
  reg     [ENGINE_INDEX_W-1:0] destination_reg [0:NUM_ENGINES-1];
  reg     [   NUM_ENGINES-1:0] first_reg;

  reg     [  `JK_ENGINE_W-1:0] base;
  reg     [  `JK_ENGINE_W-1:0] last;
  reg     [  `JK_ENGINE_W-1:0] index;
  reg     [ENGINE_INDEX_W-1:0] next_source     [0:NUM_ENGINES-1];
  reg     [ENGINE_INDEX_W-1:0] next_destination[0:NUM_ENGINES-1];
  reg     [   NUM_ENGINES-1:0] next_first;

  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      index = e[`JK_ENGINE_W-1:0];
      base = engine_owned[e] ? engine_gang_base[e*`JK_ENGINE_W+:`JK_ENGINE_W] : index;
      last = base + ((3'd1 << (engine_owned[e] ? engine_gang_size_log2[e*2+:2] : 2'd0)) - 3'd1);
      next_source[e] = (index == base) ? last[ENGINE_INDEX_W-1:0] : index[ENGINE_INDEX_W-1:0] - 1'b1;
      next_destination[e] = (index == last) ? base[ENGINE_INDEX_W-1:0] :
          index[ENGINE_INDEX_W-1:0] + 1'b1;
      next_first[e] = index == base;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        source_reg[e]      <= e[ENGINE_INDEX_W-1:0];
        destination_reg[e] <= e[ENGINE_INDEX_W-1:0];
        first_reg[e]       <= 1'b1;
      end else begin
        source_reg[e]      <= next_source[e];
        destination_reg[e] <= next_destination[e];
        first_reg[e]       <= next_first[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------
  genvar h;
  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_route
      assign m_neighbor_valid[h] = s_neighbor_valid[source_reg[h]];
      assign m_neighbor_data[h*`JK_RECORD_W+:`JK_RECORD_W] =
          s_neighbor_data[source_reg[h]*`JK_RECORD_W+:`JK_RECORD_W];
      assign m_neighbor_column[h*`JK_COLUMN_W+:`JK_COLUMN_W] =
          s_neighbor_column[source_reg[h]*`JK_COLUMN_W+:`JK_COLUMN_W];
      assign m_neighbor_row_end[h] = s_neighbor_row_end[source_reg[h]];
      assign m_neighbor_to_line_buffer[h] = first_reg[h];
      assign s_neighbor_ready[h] = m_neighbor_ready[destination_reg[h]];
    end
  endgenerate

endmodule

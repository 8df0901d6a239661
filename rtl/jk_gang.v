// =============================================================================
// jk_gang.v
// Neighbor crossbar and gang-wide status between engines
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
    output wire [             NUM_ENGINES-1:0] m_neighbor_to_line_buffer,

    // Progress, gathered over the engine's gang
    input  wire [NUM_ENGINES-1:0] engine_progress,
    output wire [NUM_ENGINES-1:0] gang_progress
);

  localparam ENGINE_INDEX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam [NUM_ENGINES-1:0] ENGINE_ONE = 1;

  // One queue entry: a word flag, the row end, the column and the record
  localparam ENTRY_W = 2 + `JK_COLUMN_W + `JK_RECORD_W;
  localparam ENTRY_WORD = ENTRY_W - 1;
  localparam ENTRY_ROW_END = ENTRY_W - 2;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_COUNT_W-1:0] ROOM_LIMIT = 1;

  integer                      e;

  // ---------------------------------------------------------------------------
  // Routes, registered from the owner table
  // ---------------------------------------------------------------------------
  // A free engine is routed as a gang of one. The owner table is written at
  // admission and the gang starts several cycles later, so the one-cycle delay
  // of the routes is never seen by a live gang. Each route is held one-hot.
  reg     [   NUM_ENGINES-1:0] source_reg      [0:NUM_ENGINES-1];
  reg     [   NUM_ENGINES-1:0] destination_reg [0:NUM_ENGINES-1];
  reg     [   NUM_ENGINES-1:0] first_reg;
  reg     [   NUM_ENGINES-1:0] member_reg      [0:NUM_ENGINES-1];

  reg     [  `JK_ENGINE_W-1:0] base;
  reg     [  `JK_ENGINE_W-1:0] last;
  reg     [  `JK_ENGINE_W-1:0] index;
  reg     [ENGINE_INDEX_W-1:0] next_source     [0:NUM_ENGINES-1];
  reg     [ENGINE_INDEX_W-1:0] next_destination[0:NUM_ENGINES-1];
  reg     [   NUM_ENGINES-1:0] next_first;
  reg     [   NUM_ENGINES-1:0] next_member     [0:NUM_ENGINES-1];
  reg     [               1:0] size_log2;
  reg     [   NUM_ENGINES-1:0] size_mask;

  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      index = e[`JK_ENGINE_W-1:0];
      base = engine_owned[e] ? engine_gang_base[e*`JK_ENGINE_W+:`JK_ENGINE_W] : index;
      last = base + ((3'd1 << (engine_owned[e] ? engine_gang_size_log2[e*2+:2] : 2'd0)) - 3'd1);
      next_source[e] = (index == base) ? last[ENGINE_INDEX_W-1:0] : index[ENGINE_INDEX_W-1:0] - 1'b1;
      next_destination[e] = (index == last) ? base[ENGINE_INDEX_W-1:0] :
          index[ENGINE_INDEX_W-1:0] + 1'b1;
      next_first[e] = index == base;
      // The size is taken modulo 2^NUM_ENGINES, so a gang of every engine
      // gets the whole mask
      size_log2 = engine_owned[e] ? engine_gang_size_log2[e*2+:2] : 2'd0;
      size_mask = (ENGINE_ONE << (4'd1 << size_log2)) - ENGINE_ONE;
      next_member[e] = size_mask << base;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        source_reg[e]      <= ENGINE_ONE << e;
        destination_reg[e] <= ENGINE_ONE << e;
        first_reg[e]       <= 1'b1;
        member_reg[e]      <= ENGINE_ONE << e;
      end else begin
        source_reg[e]      <= ENGINE_ONE << next_source[e];
        destination_reg[e] <= ENGINE_ONE << next_destination[e];
        first_reg[e]       <= next_first[e];
        member_reg[e]      <= next_member[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue in front of each engine
  // ---------------------------------------------------------------------------
  // Words and lone row ends pass through one queue per receiving engine, so
  // that neither the properties nor the ready cross the engine array in one
  // cycle. The ready seen by a sender comes from the queue's registered count
  // alone. A lone row end takes no handshake and is queued behind the words
  // it follows. It only comes after every released word has been taken, so
  // at most two words and that row end are ever held.
  wire [NUM_ENGINES*QUEUE_COUNT_W-1:0] queue_count;
  wire [              NUM_ENGINES-1:0] queue_room;

  genvar h;
  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_route
      wire    [ NUM_ENGINES-1:0] source = source_reg[h];
      wire                       valid_in = |(s_neighbor_valid & source);
      wire                       row_end_in = |(s_neighbor_row_end & source);
      wire                       word_in = valid_in && queue_room[h];
      wire                       row_end_alone = row_end_in && !valid_in;

      reg     [`JK_COLUMN_W-1:0] column_in;
      reg     [`JK_RECORD_W-1:0] data_in;
      integer                    sender;
      always @(*) begin
        column_in = {`JK_COLUMN_W{1'b0}};
        data_in   = {`JK_RECORD_W{1'b0}};
        for (sender = 0; sender < NUM_ENGINES; sender = sender + 1) begin
          column_in = column_in |
              ({`JK_COLUMN_W{source[sender]}} & s_neighbor_column[sender*`JK_COLUMN_W+:`JK_COLUMN_W]);
          data_in = data_in |
              ({`JK_RECORD_W{source[sender]}} & s_neighbor_data[sender*`JK_RECORD_W+:`JK_RECORD_W]);
        end
      end

      wire [ENTRY_W-1:0] entry_in = {valid_in, row_end_in, column_in, data_in};

      // A queue whose sender changes is emptied
      wire route_change = ((ENGINE_ONE << next_source[h]) != source_reg[h]);

      wire head_valid;
      wire [ENTRY_W-1:0] head;
      wire head_word = head[ENTRY_WORD];

      // The queue's own ready is never low when a word or a row end is let in
      /* verilator lint_off PINCONNECTEMPTY */
      jk_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(QUEUE_DEPTH)
      ) queue (
          .clk    (clk),
          .rst_n  (rst_n && !route_change),
          .s_valid(word_in || row_end_alone),
          .s_ready(),
          .s_data (entry_in),
          .m_valid(head_valid),
          .m_ready(!head_word || m_neighbor_ready[h]),
          .m_data (head),
          .count  (queue_count[h*QUEUE_COUNT_W+:QUEUE_COUNT_W])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign queue_room[h] = (queue_count[h*QUEUE_COUNT_W+:QUEUE_COUNT_W] <= ROOM_LIMIT);

      assign m_neighbor_valid[h] = head_valid && head_word;
      assign m_neighbor_data[h*`JK_RECORD_W+:`JK_RECORD_W] = head[`JK_RECORD_W-1:0];
      assign m_neighbor_column[h*`JK_COLUMN_W+:`JK_COLUMN_W] = head[`JK_RECORD_W+:`JK_COLUMN_W];
      assign m_neighbor_row_end[h] = head_valid && head[ENTRY_ROW_END];
      assign m_neighbor_to_line_buffer[h] = first_reg[h];
      assign s_neighbor_ready[h] = |(queue_room & destination_reg[h]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Gang-wide progress
  // ---------------------------------------------------------------------------
  // The input is an engine register, and the result is registered here, so
  // the path does not cross the engine array in one cycle
  reg [NUM_ENGINES-1:0] progress_reg;

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        progress_reg[e] <= 1'b0;
      end else begin
        progress_reg[e] <= |(engine_progress & member_reg[e]);
      end
    end
  end

  assign gang_progress = progress_reg;

endmodule

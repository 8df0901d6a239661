// =============================================================================
// jk_se_neighbor.v
// Neighbor staging, neighbor FIFO, line buffer and wavefront
// =============================================================================

`include "jk_defs.vh"

module jk_se_neighbor #(
    parameter MAX_WIDTH = 8192
) (
    input wire clk,
    input wire rst_n,

    // Slice control
    input wire                 frame_start,
    input wire                 slice_start,
    input wire                 keep,
    input wire                 partition_done,
    input wire                 halt,
    input wire [`JK_ROW_W-1:0] slice_first_row,
    input wire [`JK_ROW_W-1:0] slice_rows,
    // A MAX_WIDTH below 4096 leaves the top column bits zero and unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          7:0] frame_columns,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`JK_ROW_W-1:0] frame_rows,

    // Commits from the assembler
    input wire                    commit_valid,
    input wire [   `JK_ROW_W-1:0] commit_row,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`JK_COLUMN_W-1:0] commit_column,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    assembler_done,

    // Partition 0
    input  wire        s_below_valid,
    output wire        s_below_ready,
    input  wire [63:0] s_below_data,
    output wire        m_above_valid,
    input  wire        m_above_ready,
    output wire [63:0] m_above_data,

    // Properties to the next engine
    output wire                    m_neighbor_valid,
    input  wire                    m_neighbor_ready,
    output wire [            63:0] m_neighbor_data,
    output wire [`JK_COLUMN_W-1:0] m_neighbor_column,
    output wire                    m_neighbor_row_end,

    // Properties from the previous engine
    input  wire                    s_neighbor_valid,
    output wire                    s_neighbor_ready,
    input  wire [            63:0] s_neighbor_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`JK_COLUMN_W-1:0] s_neighbor_column,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    s_neighbor_row_end,
    input  wire                    s_neighbor_to_line_buffer,

    // Line buffer of the save area. A MAX_WIDTH of 4096 or less leaves the
    // top index bits unused.
    input  wire        line_read_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 6:0] line_read_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [63:0] line_read_data,
    input  wire        line_write_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 6:0] line_write_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [63:0] line_write_data,
    input  wire        line_row_loaded,
    output wire        line_row_end,

    output wire done,
    output wire progress
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // One line buffer word per CTU column, rounded up for widths off the grid
  localparam LINE_WORDS = (MAX_WIDTH + `JK_CTU_SIZE - 1) / `JK_CTU_SIZE;
  localparam LINE_ADDRESS_W = (LINE_WORDS > 1) ? $clog2(LINE_WORDS) : 1;
  localparam COLUMN_W = $clog2(LINE_WORDS + 1);
  localparam STAGING_DEPTH = 8;
  localparam INPUT_DEPTH = 4;
  localparam RELEASE_W = 4;

  // ===========================================================================
  // Column width conversions
  // ===========================================================================
  wire [COLUMN_W-1:0] columns = frame_columns[COLUMN_W-1:0];
  wire [COLUMN_W-1:0] commit_column_short;
  wire [`JK_COLUMN_W-1:0] out_column_wide;
  // Columns stay below 128, so the top bit of a 128-word counter is not sent
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COLUMN_W-1:0] out_column_reg_value;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (COLUMN_W < `JK_COLUMN_W) begin : g_narrow
      assign commit_column_short = commit_column[COLUMN_W-1:0];
      assign out_column_wide = {{(`JK_COLUMN_W - COLUMN_W) {1'b0}}, out_column_reg_value};
    end else if (COLUMN_W == `JK_COLUMN_W) begin : g_same
      assign commit_column_short = commit_column;
      assign out_column_wide = out_column_reg_value;
    end else begin : g_wide
      assign commit_column_short = {{(COLUMN_W - `JK_COLUMN_W) {1'b0}}, commit_column};
      assign out_column_wide = out_column_reg_value[`JK_COLUMN_W-1:0];
    end
  endgenerate

  // ===========================================================================
  // Staging of this engine's bottom rows, released in commit order
  // ===========================================================================
  wire staging_valid;
  wire staging_ready;
  wire [63:0] staging_data;
  wire staging_in_ready;
  wire [$clog2(STAGING_DEPTH+1)-1:0] staging_count;

  reg [RELEASE_W-1:0] release_reg, release_next;
  reg [COLUMN_W-1:0] out_column_reg, out_column_next;
  reg row_end_pending_reg, row_end_pending_next;
  reg row_end_pulse_reg, row_end_pulse_next;
  reg flush_reg, flush_next;

  assign out_column_reg_value = out_column_reg;

  wire send_valid = staging_valid && (release_reg != {RELEASE_W{1'b0}});
  wire send = send_valid && m_neighbor_ready;
  wire out_last_column = (out_column_reg == (columns - 1'b1));
  wire commit_in_last_row = (commit_row == (frame_rows - 7'd1));
  wire commit_last_column = (commit_column_short == (columns - 1'b1));
  wire release_add = commit_valid && !commit_in_last_row;

  assign staging_ready = send || flush_reg;

  jk_fifo #(
      .WIDTH(64),
      .DEPTH(STAGING_DEPTH)
  ) staging_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_below_valid),
      .s_ready(staging_in_ready),
      .s_data (s_below_data),
      .m_valid(staging_valid),
      .m_ready(staging_ready),
      .m_data (staging_data),
      .count  (staging_count)
  );

  always @* begin
    release_next = release_reg + {{(RELEASE_W - 1) {1'b0}}, release_add} -
        {{(RELEASE_W - 1) {1'b0}}, send};
    out_column_next = out_column_reg;
    if (send) begin
      out_column_next = out_last_column ? {COLUMN_W{1'b0}} : out_column_reg + 1'b1;
    end

    // The frame's last row has no properties, only its row end
    row_end_pulse_next   = 1'b0;
    row_end_pending_next = row_end_pending_reg;
    if (commit_valid && commit_in_last_row && commit_last_column) begin
      row_end_pending_next = 1'b1;
    end else if (row_end_pending_reg && (release_reg == {RELEASE_W{1'b0}})) begin
      row_end_pending_next = 1'b0;
      row_end_pulse_next   = 1'b1;
    end

    // Words left behind after the last commit are never released
    flush_next = (assembler_done || halt) && (release_next == {RELEASE_W{1'b0}}) && !commit_valid;

    if (slice_start) begin
      release_next = {RELEASE_W{1'b0}};
      out_column_next = {COLUMN_W{1'b0}};
      row_end_pending_next = 1'b0;
      flush_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg         <= {RELEASE_W{1'b0}};
      out_column_reg      <= {COLUMN_W{1'b0}};
      row_end_pending_reg <= 1'b0;
      row_end_pulse_reg   <= 1'b0;
      flush_reg           <= 1'b1;
    end else begin
      release_reg         <= release_next;
      out_column_reg      <= out_column_next;
      row_end_pending_reg <= row_end_pending_next;
      row_end_pulse_reg   <= row_end_pulse_next;
      flush_reg           <= flush_next;
    end
  end

  assign s_below_ready = staging_in_ready;
  assign m_neighbor_valid = send_valid;
  assign m_neighbor_data = staging_data;
  assign m_neighbor_column = out_column_wide;
  assign m_neighbor_row_end = send_valid ? out_last_column : row_end_pulse_reg;

  // ===========================================================================
  // Input from the previous engine: small FIFO or the line buffer
  // ===========================================================================
  wire line_mode = s_neighbor_to_line_buffer;
  wire input_valid;
  wire input_in_ready;
  wire [63:0] input_data;
  wire input_pop;
  wire drain = !keep;

  wire word_accept = s_neighbor_valid && s_neighbor_ready;
  wire row_end_accept = s_neighbor_row_end && (!s_neighbor_valid || s_neighbor_ready);

  // The wavefront counts arrivals, so the input FIFO's occupancy goes unused
  /* verilator lint_off PINCONNECTEMPTY */
  jk_fifo #(
      .WIDTH(64),
      .DEPTH(INPUT_DEPTH)
  ) input_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_neighbor_valid && !line_mode),
      .s_ready(input_in_ready),
      .s_data (s_neighbor_data),
      .m_valid(input_valid),
      .m_ready(input_pop),
      .m_data (input_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A draining engine pops every entry, so its input keeps moving
  assign s_neighbor_ready = line_mode || input_in_ready;

  // Progress of the row above, counted on arrival
  reg [`JK_ROW_W-1:0] rows_ended_reg, rows_ended_next;
  reg [COLUMN_W-1:0] received_reg, received_next;

  always @* begin
    rows_ended_next = rows_ended_reg;
    received_next   = received_reg;
    if (row_end_accept || line_row_loaded) begin
      rows_ended_next = rows_ended_reg + 7'd1;
      received_next   = {COLUMN_W{1'b0}};
    end else if (word_accept) begin
      received_next = received_reg + 1'b1;
    end
    if (frame_start) begin
      rows_ended_next = {`JK_ROW_W{1'b0}};
      received_next   = {COLUMN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_ended_reg <= {`JK_ROW_W{1'b0}};
      received_reg   <= {COLUMN_W{1'b0}};
    end else begin
      rows_ended_reg <= rows_ended_next;
      received_reg   <= received_next;
    end
  end

  // Line buffer, written at the column of each arriving word
  wire buffer_read_enable;
  wire [63:0] buffer_read_data;
  wire [LINE_ADDRESS_W-1:0] buffer_read_address;
  wire buffer_write_enable;
  wire [LINE_ADDRESS_W-1:0] buffer_write_address;
  wire [63:0] buffer_write_data;

  jk_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(LINE_WORDS)
  ) line_buffer (
      .clk          (clk),
      .read_enable  (buffer_read_enable),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data),
      .write_enable (buffer_write_enable),
      .write_address(buffer_write_address),
      .write_data   (buffer_write_data)
  );

  // ===========================================================================
  // Save and restore of the line buffer
  // ===========================================================================
  // The ports are used while the wavefront neither reads nor writes the
  // buffer, and take it over for the cycle
  wire neighbor_write = word_accept && line_mode;

  assign buffer_write_enable = line_write_enable || neighbor_write;
  assign buffer_write_address = line_write_enable ? line_write_index[LINE_ADDRESS_W-1:0] :
      s_neighbor_column[LINE_ADDRESS_W-1:0];
  assign buffer_write_data = line_write_enable ? line_write_data : s_neighbor_data;

  reg save_pending_reg;
  reg [63:0] save_data_reg;
  reg row_end_written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      save_pending_reg    <= 1'b0;
      row_end_written_reg <= 1'b0;
    end else begin
      save_pending_reg    <= line_read_enable;
      row_end_written_reg <= row_end_accept && line_mode;
    end
  end

  always @(posedge clk) begin
    if (save_pending_reg) begin
      save_data_reg <= buffer_read_data;
    end
  end

  assign line_read_data = save_data_reg;
  assign line_row_end   = row_end_written_reg;

  // ===========================================================================
  // Wavefront and the above properties of partition 0
  // ===========================================================================
  // Row k of the slice that has a row above reads input row k
  reg [`JK_ROW_W-1:0] reader_row_reg, reader_row_next;
  reg [COLUMN_W-1:0] reader_column_reg, reader_column_next;
  reg [`JK_ROW_W-1:0] reader_rows_reg, reader_rows_next;
  reg above_valid_reg, above_valid_next;
  reg [63:0] above_data_reg, above_data_next;
  reg read_pending_reg, read_pending_next;
  reg reader_on_reg, reader_on_next;

  // CTU (r, x) needs (r - 1, x + 1) committed, or row r - 1 ended
  wire wavefront_open = (rows_ended_reg > reader_row_reg) ||
      ((rows_ended_reg == reader_row_reg) && (received_reg > reader_column_reg + 1'b1));
  wire reader_active = reader_on_reg && keep && !partition_done &&
      (reader_row_reg < reader_rows_reg);
  wire source_ready = line_mode || input_valid;
  wire fetch = reader_active && !above_valid_reg && !read_pending_reg && wavefront_open &&
      source_ready;
  wire above_pop = above_valid_reg && m_above_ready;
  wire reader_last_column = (reader_column_reg == (columns - 1'b1));

  assign buffer_read_enable = (fetch && line_mode) || line_read_enable;
  assign buffer_read_address = line_read_enable ? line_read_index[LINE_ADDRESS_W-1:0] :
      reader_column_reg[LINE_ADDRESS_W-1:0];
  assign input_pop = (fetch && !line_mode) || drain || (reader_on_reg && partition_done);

  always @* begin
    reader_row_next = reader_row_reg;
    reader_column_next = reader_column_reg;
    reader_rows_next = reader_rows_reg;
    above_valid_next = above_valid_reg;
    above_data_next = above_data_reg;
    read_pending_next = 1'b0;
    reader_on_next = reader_on_reg;

    if (fetch && line_mode) begin
      read_pending_next = 1'b1;
    end
    if (fetch && !line_mode) begin
      above_valid_next = 1'b1;
      above_data_next  = input_data;
    end
    if (read_pending_reg) begin
      above_valid_next = 1'b1;
      above_data_next  = buffer_read_data;
    end
    if (above_pop) begin
      above_valid_next = 1'b0;
      if (reader_last_column) begin
        reader_column_next = {COLUMN_W{1'b0}};
        reader_row_next = reader_row_reg + 7'd1;
      end else begin
        reader_column_next = reader_column_reg + 1'b1;
      end
    end

    if (slice_start) begin
      reader_on_next = 1'b1;
      reader_row_next = {`JK_ROW_W{1'b0}};
      reader_column_next = {COLUMN_W{1'b0}};
      reader_rows_next = slice_rows - {6'd0, (slice_first_row == {`JK_ROW_W{1'b0}})};
    end
    if (frame_start) begin
      reader_on_next   = 1'b0;
      above_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reader_on_reg     <= 1'b0;
      reader_row_reg    <= {`JK_ROW_W{1'b0}};
      reader_column_reg <= {COLUMN_W{1'b0}};
      reader_rows_reg   <= {`JK_ROW_W{1'b0}};
      above_valid_reg   <= 1'b0;
      read_pending_reg  <= 1'b0;
    end else begin
      reader_on_reg     <= reader_on_next;
      reader_row_reg    <= reader_row_next;
      reader_column_reg <= reader_column_next;
      reader_rows_reg   <= reader_rows_next;
      above_valid_reg   <= above_valid_next;
      read_pending_reg  <= read_pending_next;
    end
  end

  always @(posedge clk) begin
    above_data_reg <= above_data_next;
  end

  assign m_above_valid = above_valid_reg;
  assign m_above_data = above_data_reg;

  // ===========================================================================
  // Status
  // ===========================================================================
  assign done = flush_reg && (staging_count == 0) && !row_end_pending_reg && !row_end_pulse_reg &&
      (release_reg == {RELEASE_W{1'b0}});
  assign progress = word_accept || row_end_accept || send || above_pop ||
      (s_below_valid && staging_in_ready);

endmodule

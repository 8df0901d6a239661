// =============================================================================
// tb_jk_se_neighbor.sv
// Line buffer save and restore ports of the neighbor unit
// =============================================================================

`include "jk_defs.vh"

module tb_jk_se_neighbor;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
`ifdef JK_TB_MAX_WIDTH
  localparam int MaxWidth = `JK_TB_MAX_WIDTH;
`else
  localparam int MaxWidth = 8192;
`endif
  localparam int LineWords = (MaxWidth + `JK_CTU_SIZE - 1) / `JK_CTU_SIZE;
  localparam longint WatchdogCycles = 400000;
  localparam int FetchCycles = 2000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                    frame_start = 1'b0;
  logic                    slice_start = 1'b0;
  logic                    keep = 1'b0;
  logic                    partition_done = 1'b0;
  logic                    halt = 1'b0;
  logic [   `JK_ROW_W-1:0] slice_first_row = '0;
  logic [   `JK_ROW_W-1:0] slice_rows = '0;
  logic [             7:0] frame_columns = '0;
  logic [   `JK_ROW_W-1:0] frame_rows = 7'd64;
  logic                    commit_valid = 1'b0;
  logic [   `JK_ROW_W-1:0] commit_row = '0;
  logic [`JK_COLUMN_W-1:0] commit_column = '0;
  logic                    assembler_done = 1'b0;
  logic                    s_below_valid = 1'b0;
  logic                    s_below_ready;
  logic [            63:0] s_below_data = '0;
  logic                    m_above_valid;
  logic                    m_above_ready = 1'b0;
  logic [            63:0] m_above_data;
  logic                    m_neighbor_valid;
  logic [            63:0] m_neighbor_data;
  logic [`JK_COLUMN_W-1:0] m_neighbor_column;
  logic                    m_neighbor_row_end;
  logic                    s_neighbor_valid = 1'b0;
  logic                    s_neighbor_ready;
  logic [            63:0] s_neighbor_data = '0;
  logic [`JK_COLUMN_W-1:0] s_neighbor_column = '0;
  logic                    s_neighbor_row_end = 1'b0;
  logic                    s_neighbor_to_line_buffer = 1'b1;
  logic                    line_read_enable = 1'b0;
  logic [             6:0] line_read_index = '0;
  logic [            63:0] line_read_data;
  logic                    line_write_enable = 1'b0;
  logic [             6:0] line_write_index = '0;
  logic [            63:0] line_write_data = '0;
  logic                    line_row_loaded = 1'b0;
  logic                    line_row_end;
  logic                    done;
  logic                    progress;

  jk_se_neighbor #(
      .MAX_WIDTH(MaxWidth)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_start              (frame_start),
      .slice_start              (slice_start),
      .keep                     (keep),
      .partition_done           (partition_done),
      .halt                     (halt),
      .slice_first_row          (slice_first_row),
      .slice_rows               (slice_rows),
      .frame_columns            (frame_columns),
      .frame_rows               (frame_rows),
      .commit_valid             (commit_valid),
      .commit_row               (commit_row),
      .commit_column            (commit_column),
      .assembler_done           (assembler_done),
      .s_below_valid            (s_below_valid),
      .s_below_ready            (s_below_ready),
      .s_below_data             (s_below_data),
      .m_above_valid            (m_above_valid),
      .m_above_ready            (m_above_ready),
      .m_above_data             (m_above_data),
      .m_neighbor_valid         (m_neighbor_valid),
      .m_neighbor_ready         (1'b1),
      .m_neighbor_data          (m_neighbor_data),
      .m_neighbor_column        (m_neighbor_column),
      .m_neighbor_row_end       (m_neighbor_row_end),
      .s_neighbor_valid         (s_neighbor_valid),
      .s_neighbor_ready         (s_neighbor_ready),
      .s_neighbor_data          (s_neighbor_data),
      .s_neighbor_column        (s_neighbor_column),
      .s_neighbor_row_end       (s_neighbor_row_end),
      .s_neighbor_to_line_buffer(s_neighbor_to_line_buffer),
      .line_read_enable         (line_read_enable),
      .line_read_index          (line_read_index),
      .line_read_data           (line_read_data),
      .line_write_enable        (line_write_enable),
      .line_write_index         (line_write_index),
      .line_write_data          (line_write_data),
      .line_row_loaded          (line_row_loaded),
      .line_row_end             (line_row_end),
      .done                     (done),
      .progress                 (progress)
  );

  // ===========================================================================
  // Random numbers, the same in every simulator
  // ===========================================================================
  logic [31:0] random_state = 32'h4A4B_4C42;

  function automatic logic [31:0] next_random();
    logic [31:0] x;
    x = random_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    random_state = x;
    return x;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % limit);
  endfunction

  function automatic logic [63:0] random_word();
    return {next_random(), next_random()};
  endfunction

  // ===========================================================================
  // Cycle count and the row end monitor
  // ===========================================================================
  int     errors = 0;
  longint cycle = 0;
  longint row_end_due[$];
  int     row_ends_seen = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_se_neighbor: watchdog after %0d cycles", cycle);
  end

  // The pulse comes in the cycle after the row's last word is written, and
  // at no other time
  always @(negedge clk) begin
    if (rst_n) begin
      logic expected;
      expected = row_end_due.size() != 0 && row_end_due[0] == cycle;
      if (line_row_end !== expected) begin
        $error("tb_jk_se_neighbor: line_row_end %b at cycle %0d, expected %b", line_row_end,
               cycle, expected);
        errors++;
      end
      if (row_end_due.size() != 0 && row_end_due[0] <= cycle) void'(row_end_due.pop_front());
      if (line_row_end === 1'b1) row_ends_seen++;
    end
  end

  // ===========================================================================
  // Line buffer contents as the testbench wrote them
  // ===========================================================================
  logic [63:0] line_model[LineWords];

  // Columns 0 to count - 1 in a random order
  task automatic shuffled_columns(int count, output int order[$]);
    order.delete();
    for (int column = 0; column < count; column++) order.push_back(column);
    for (int i = count - 1; i > 0; i--) begin
      int j;
      int swap;
      j = random_below(i + 1);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
  endtask

  task automatic start_frame(int columns);
    @(negedge clk);
    frame_columns = 8'(columns);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
  endtask

  // One row of the previous engine, words with random gaps, the row end with
  // the last word. In line mode the pulse is due the cycle after it.
  task automatic send_row(int columns, logic to_line_buffer, int gaps);
    s_neighbor_to_line_buffer = to_line_buffer;
    for (int column = 0; column < columns; column++) begin
      @(negedge clk);
      s_neighbor_valid = 1'b0;
      s_neighbor_row_end = 1'b0;
      while (random_below(100) < gaps) @(negedge clk);
      s_neighbor_valid   = 1'b1;
      s_neighbor_data    = random_word();
      s_neighbor_column  = `JK_COLUMN_W'(column);
      s_neighbor_row_end = column == columns - 1;
      if (to_line_buffer) begin
        line_model[column] = s_neighbor_data;
        if (column == columns - 1) row_end_due.push_back(cycle + 1);
      end
      if (s_neighbor_ready !== 1'b1) begin
        $error("tb_jk_se_neighbor: input not ready at column %0d", column);
        errors++;
      end
    end
    @(negedge clk);
    s_neighbor_valid   = 1'b0;
    s_neighbor_row_end = 1'b0;
    s_neighbor_to_line_buffer = 1'b1;
  endtask

  // Words through the read port, in a random order with gaps, each checked
  // two cycles after its read. The first read may go in the cycle of the
  // row end pulse.
  task automatic read_out(int columns, int gaps, logic at_row_end);
    int     order   [$];
    int     pending [$];
    longint due     [$];
    int     next;
    int     checked;
    shuffled_columns(columns, order);
    if (at_row_end) begin
      // The row's last word first, in the cycle of the pulse
      for (int i = 0; i < columns; i++) begin
        if (order[i] == columns - 1) begin
          order[i] = order[0];
          order[0] = columns - 1;
        end
      end
      while (line_row_end !== 1'b1) @(negedge clk);
    end else begin
      @(negedge clk);
    end
    next = 0;
    checked = 0;
    while (checked < columns) begin
      if (due.size() != 0 && due[0] == cycle) begin
        if (line_read_data !== line_model[pending[0]]) begin
          $error("tb_jk_se_neighbor: line word %0d read as %h, expected %h", pending[0],
                 line_read_data, line_model[pending[0]]);
          errors++;
        end
        void'(pending.pop_front());
        void'(due.pop_front());
        checked++;
      end
      line_read_enable = 1'b0;
      if (next < columns && (next == 0 || random_below(100) >= gaps)) begin
        line_read_enable = 1'b1;
        line_read_index  = 7'(order[next]);
        pending.push_back(order[next]);
        due.push_back(cycle + 2);
        next++;
      end
      @(negedge clk);
    end
    line_read_enable = 1'b0;
  endtask

  // Words through the write port, in a random order with gaps
  task automatic load_line(int columns, int gaps);
    int order[$];
    shuffled_columns(columns, order);
    foreach (order[i]) begin
      @(negedge clk);
      line_write_enable = 1'b0;
      while (random_below(100) < gaps) @(negedge clk);
      line_write_enable = 1'b1;
      line_write_index  = 7'(order[i]);
      line_write_data   = random_word();
      line_model[order[i]] = line_write_data;
    end
    @(negedge clk);
    line_write_enable = 1'b0;
  endtask

  task automatic pulse_row_loaded();
    @(negedge clk);
    line_row_loaded = 1'b1;
    @(negedge clk);
    line_row_loaded = 1'b0;
  endtask

  task automatic start_slice(int first_row, int rows);
    @(negedge clk);
    slice_first_row = `JK_ROW_W'(first_row);
    slice_rows = `JK_ROW_W'(rows);
    keep = 1'b1;
    slice_start = 1'b1;
    @(negedge clk);
    slice_start = 1'b0;
  endtask

  // The above words of one row, taken with random backpressure
  task automatic take_row(int columns, int ready_percent, string what);
    int     column;
    longint start;
    column = 0;
    start  = cycle;
    while (column < columns) begin
      @(negedge clk);
      if (cycle - start > FetchCycles) begin
        $fatal(1, "tb_jk_se_neighbor: %s: column %0d not fetched in %0d cycles", what, column,
               FetchCycles);
      end
      // A word shown with the ready set here is taken at the next edge
      m_above_ready = random_below(100) < ready_percent;
      if (m_above_valid === 1'b1 && m_above_ready) begin
        if (m_above_data !== line_model[column]) begin
          $error("tb_jk_se_neighbor: %s: above word %0d is %h, expected %h", what, column,
                 m_above_data, line_model[column]);
          errors++;
        end
        column++;
      end
    end
    @(negedge clk);
    m_above_ready = 1'b0;
  endtask

  // The reader must not fetch before the row above has ended
  task automatic expect_no_fetch(int cycles, string what);
    repeat (cycles) begin
      @(negedge clk);
      if (m_above_valid !== 1'b0) begin
        $error("tb_jk_se_neighbor: %s: above word before the row above ended", what);
        errors++;
      end
    end
  endtask

  task automatic end_slice();
    @(negedge clk);
    keep = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int columns;
    int expected_row_ends;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    expected_row_ends = 0;

    // Read-out of received rows: a full-width row, then rows of random
    // width, read back to back from the pulse on or with gaps
    for (int i = 0; i < 6; i++) begin
      columns = (i == 0) ? LineWords : 1 + random_below(LineWords);
      start_frame(columns);
      send_row(columns, 1'b1, i % 2 == 0 ? 0 : 40);
      expected_row_ends++;
      read_out(columns, i % 3 == 0 ? 0 : 30, i % 2 == 0);
      repeat (random_below(4)) @(negedge clk);
    end

    // A row through the small FIFO of a later engine gives no pulse and
    // leaves the line buffer as it was
    start_frame(LineWords);
    send_row(LineWords, 1'b0, 20);
    repeat (8) @(negedge clk);
    read_out(LineWords, 20, 1'b0);

    // A loaded row as the top neighbors of the slice's first row: the
    // reader waits for the loaded row to count as ended, before and after
    // the slice start, and then reads the next row of the previous engine
    for (int i = 0; i < 4; i++) begin
      columns = (i == 0) ? LineWords : 1 + random_below(LineWords);
      start_frame(columns);
      load_line(columns, i % 2 == 0 ? 0 : 50);
      if (i % 2 == 0) begin
        pulse_row_loaded();
        start_slice(1 + random_below(60), 2);
      end else begin
        start_slice(1 + random_below(60), 2);
        expect_no_fetch(30, "loaded row not yet counted");
        pulse_row_loaded();
      end
      take_row(columns, i == 0 ? 100 : 60, "loaded row");
      expect_no_fetch(20, "second row not yet sent");
      send_row(columns, 1'b1, 30);
      expected_row_ends++;
      take_row(columns, 70, "row after the loaded row");
      end_slice();
    end

    // A loaded row read back through the read port
    start_frame(LineWords);
    load_line(LineWords, 10);
    read_out(LineWords, 0, 1'b0);

    repeat (4) @(negedge clk);
    if (row_ends_seen != expected_row_ends) begin
      $error("tb_jk_se_neighbor: %0d row end pulses, expected %0d", row_ends_seen,
             expected_row_ends);
      errors++;
    end
    $display("tb_jk_se_neighbor: %0d line words, %0d row end pulses", LineWords, row_ends_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_jk_se_neighbor: %0d errors", errors);
    end
    $finish;
  end

endmodule

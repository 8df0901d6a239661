// =============================================================================
// jk_se_checker.sv
// Assertions on the slice engine
// =============================================================================

`include "jk_defs.vh"

module jk_se_checker (
    input wire clk,
    input wire unit_rst_n,

    input wire start_valid,
    input wire slice_start,
    input wire [`JK_ROW_W-1:0] slice_first_row,
    input wire [3:0] slice_row_step,
    input wire [13:0] slice_ctus,
    input wire [7:0] frame_columns,
    input wire [`JK_ROW_W-1:0] frame_rows,
    input wire [31:0] region_bytes,

    input wire stop_valid,
    input wire [`JK_ROW_W-1:0] stop_row,
    input wire [`JK_COLUMN_W-1:0] stop_column,
    input wire [2:0] stop_rank,
    input wire halt,

    input wire [`JK_PARTITIONS-1:0] part_ctu_done_valid,
    input wire [`JK_PARTITIONS*`JK_ROW_W-1:0] part_ctu_done_row,
    input wire [`JK_PARTITIONS*`JK_COLUMN_W-1:0] part_ctu_done_column,
    input wire commit_valid,
    input wire [`JK_ROW_W-1:0] commit_row,
    input wire [`JK_COLUMN_W-1:0] commit_column,
    input wire ctu_start_allowed,

    input wire tree_cu_valid,
    input wire tree_cu_ready,
    input wire [`JK_CU_DESC_W-1:0] tree_cu_data,
    input wire cu_push,
    input wire prediction_queue_ready,
    input wire transform_queue_ready,

    input wire above_valid,
    input wire above_ready,
    input wire [63:0] above_data,
    input wire below_valid,
    input wire below_ready,
    input wire [63:0] below_data,

    input wire m_lane_valid,
    input wire m_lane_ready,
    input wire [`JK_RECORD_W-1:0] m_lane_data,
    input wire m_lane_end,
    input wire m_lane_save,
    input wire m_lane_seek,
    input wire [31:0] base_bytes,

    input wire first_engine,
    input wire [1:0] slices_log2,
    input wire suspend_request,
    input wire suspend_answer_valid,
    input wire suspend_answer_take,
    input wire [7:0] suspend_answer_group,
    input wire suspend_done,
    input wire boundary_valid,
    input wire lane_end_hold,
    input wire line_row_loaded,

    input wire m_neighbor_valid,
    input wire m_neighbor_ready,
    input wire [63:0] m_neighbor_data,
    input wire [`JK_COLUMN_W-1:0] m_neighbor_column,
    input wire m_neighbor_row_end,
    input wire s_neighbor_valid,
    input wire s_neighbor_ready,
    input wire [63:0] s_neighbor_data,
    input wire [`JK_COLUMN_W-1:0] s_neighbor_column,
    input wire s_neighbor_row_end,

    input wire error_valid,
    input wire [`JK_STATUS_W-1:0] error_status,
    input wire [`JK_ROW_W-1:0] error_row,
    input wire [`JK_COLUMN_W-1:0] error_column,
    input wire [2:0] error_rank,
    input wire slice_done,
    input wire busy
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

  localparam PARTITIONS = `JK_PARTITIONS;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  lane_held :
  assert property (m_lane_valid && !m_lane_ready |=> m_lane_valid && $stable(m_lane_data))
  else $error("jk_se: lane record withdrawn or changed while waiting");

  lane_end_alone :
  assert property (m_lane_end |-> !m_lane_valid)
  else $error("jk_se: lane end with a record still offered");

  neighbor_out_held :
  assert property (m_neighbor_valid && !m_neighbor_ready |=> m_neighbor_valid && $stable(
      {m_neighbor_data, m_neighbor_column, m_neighbor_row_end}
  ))
  else $error("jk_se: neighbor word withdrawn or changed while waiting");

  above_held :
  assert property (above_valid && !above_ready && !start_valid |=> above_valid && $stable(
      above_data
  ))
  else $error("jk_se: above word withdrawn or changed while waiting");

  below_held :
  assert property (below_valid && !below_ready |=> below_valid && $stable(below_data))
  else $error("jk_se: bottom row withdrawn or changed while waiting");

  cu_held :
  assert property (tree_cu_valid && !tree_cu_ready |=> tree_cu_valid && $stable(tree_cu_data))
  else $error("jk_se: CU descriptor withdrawn or changed while waiting");

  // Partition 0 pushes to both CU FIFOs in one cycle, only with room in both
  cu_both :
  assert property (cu_push |-> prediction_queue_ready && transform_queue_ready && tree_cu_valid)
  else $error("jk_se: CU descriptor pushed without room in both FIFOs");

  cu_taken :
  assert property (tree_cu_valid && tree_cu_ready |-> cu_push)
  else $error("jk_se: CU descriptor taken by one FIFO only");

  // ===========================================================================
  // CTU order of every partition, and of the commits
  // ===========================================================================
  reg [`JK_ROW_W-1:0] done_row[PARTITIONS];
  reg [`JK_COLUMN_W-1:0] done_column[PARTITIONS];
  reg [13:0] done_count[PARTITIONS];
  reg [`JK_ROW_W-1:0] next_row;
  reg [`JK_COLUMN_W-1:0] next_column;
  reg [13:0] committed;
  reg [13:0] commits_out;
  reg slice_on;

  function automatic logic last_column(input logic [`JK_COLUMN_W-1:0] column);
    return {1'b0, column} == frame_columns - 8'd1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        done_row[p] <= slice_first_row;
        done_column[p] <= '0;
        done_count[p] <= '0;
      end
      next_row <= slice_first_row;
      next_column <= '0;
      committed <= '0;
      commits_out <= '0;
      slice_on <= rst_n && slice_start;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        if (part_ctu_done_valid[p]) begin
          done_count[p] <= done_count[p] + 14'd1;
          if (last_column(done_column[p])) begin
            done_column[p] <= '0;
            done_row[p] <= done_row[p] + 7'(slice_row_step);
          end else begin
            done_column[p] <= done_column[p] + 7'd1;
          end
        end
      end
      if (commit_valid) begin
        committed <= committed + 14'd1;
        if (commit_row != frame_rows - 7'd1) commits_out <= commits_out + 14'd1;
        if (last_column(next_column)) begin
          next_column <= '0;
          next_row <= next_row + 7'(slice_row_step);
        end else begin
          next_column <= next_column + 7'd1;
        end
      end
      if (start_valid) slice_on <= 1'b0;
    end
  end

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_partition
    ctu_done_order :
    assert property (slice_on && part_ctu_done_valid[p] |->
                     part_ctu_done_row[p*`JK_ROW_W+:`JK_ROW_W] == done_row[p] &&
                     part_ctu_done_column[p*`JK_COLUMN_W+:`JK_COLUMN_W] == done_column[p])
    else
      $error(
          "jk_se: partition %0d finished (%0d, %0d), expected (%0d, %0d)",
          p,
          part_ctu_done_row[p*`JK_ROW_W+:`JK_ROW_W],
          part_ctu_done_column[p*`JK_COLUMN_W+:`JK_COLUMN_W],
          done_row[p],
          done_column[p]
      );

    ctu_done_bound :
    assert property (slice_on && part_ctu_done_valid[p] |-> done_count[p] < slice_ctus)
    else $error("jk_se: partition %0d finished more CTUs than the slice holds", p);

    // A commit follows every partition's report of that CTU
    commit_after_done :
    assert property (slice_on && commit_valid |-> done_count[p] >= committed + 14'd1)
    else $error("jk_se: CTU %0d committed before partition %0d finished it", committed, p);
  end

  commit_order :
  assert property (slice_on && commit_valid |-> commit_row == next_row &&
                   commit_column == next_column)
  else
    $error(
        "jk_se: committed (%0d, %0d), expected (%0d, %0d)",
        commit_row,
        commit_column,
        next_row,
        next_column
    );

  commit_before_stop :
  assert property (slice_on && commit_valid && $past(
      stop_valid
  ) |-> {commit_row, commit_column} < $past(
      {stop_row, stop_column}
  ))
  else
    $error("jk_se: CTU (%0d, %0d) committed at or past the stop point", commit_row, commit_column);

  commit_bound :
  assert property (slice_on && commit_valid |-> committed < slice_ctus)
  else $error("jk_se: more commits than CTUs in the slice");

  // ===========================================================================
  // Run-ahead: partition 0 at most four CTUs past the last commit
  // ===========================================================================
  // The commit pulse trails the commit by a cycle, and partition 0 may look
  // in the cycle of its own report
  wire [13:0] lead = done_count[0] + 14'(part_ctu_done_valid[0]) - committed - 14'(commit_valid);

  run_ahead :
  assert property (slice_on |-> lead <= 14'd4)
  else $error("jk_se: partition 0 finished %0d CTUs past the last commit", lead);

  run_ahead_signal :
  assert property (slice_on && lead >= 14'd4 |-> !ctu_start_allowed)
  else $error("jk_se: next CTU allowed with four CTUs uncommitted");

  // ===========================================================================
  // Wavefront: the above word of (r, x) only once (r - 1, x + 1) has arrived
  // or row r - 1 has ended
  // ===========================================================================
  reg [15:0] words_in;
  reg [`JK_ROW_W-1:0] ends_in;
  reg [`JK_ROW_W-1:0] above_row;
  reg [`JK_COLUMN_W-1:0] above_column;
  reg [15:0] above_count;

  always @(posedge clk) begin
    if (!rst_n || start_valid) begin
      words_in <= '0;
      ends_in <= '0;
      above_row <= '0;
      above_column <= '0;
      above_count <= '0;
    end else begin
      if (s_neighbor_valid && s_neighbor_ready) words_in <= words_in + 16'd1;
      if (s_neighbor_row_end && (!s_neighbor_valid || s_neighbor_ready)) ends_in <= ends_in + 7'd1;
      // A resume's line-buffer block is a whole row above the first one
      if (line_row_loaded) begin
        words_in <= words_in + 16'(frame_columns);
        ends_in  <= ends_in + 7'd1;
      end
      if (above_valid && above_ready) begin
        above_count <= above_count + 16'd1;
        if (last_column(above_column)) begin
          above_column <= '0;
          above_row <= above_row + 7'd1;
        end else begin
          above_column <= above_column + 7'd1;
        end
      end
    end
  end

  wavefront :
  assert property (slice_on && above_valid && above_ready |->
                   (ends_in > above_row) || (words_in >= above_count + 16'd2))
  else $error("jk_se: above word %0d taken before the wavefront opened", above_count);

  // ===========================================================================
  // Errors, stop point and output bounds
  // ===========================================================================
  wire [16:0] stop_key = {stop_row, stop_column, stop_rank};
  wire [16:0] error_key = {error_row, error_column, error_rank};

  // A reset clears the stop point and the engine error, so the edge after a
  // reset checks them cleared instead of moved
  stop_reset_clear :
  assert property (!$past(rst_n) |-> !stop_valid)
  else $error("jk_se: stop point set after a reset");

  error_reset_clear :
  assert property (!$past(rst_n) |-> !error_valid)
  else $error("jk_se: engine error set after a reset");

  stop_only_earlier :
  assert property (disable iff (!$sampled(rst_n) || $sampled(start_valid)) $past(
      rst_n
  ) && $past(
      stop_valid
  ) && !$past(
      start_valid
  ) |-> stop_valid && stop_key <= $past(
      stop_key
  ))
  else $error("jk_se: stop point moved later");

  halt_stops_all :
  assert property (halt && !start_valid |=> stop_valid && stop_key == 17'd0)
  else $error("jk_se: halt without a stop at the first CTU");

  error_only_earlier :
  assert property (disable iff (!$sampled(rst_n) || $sampled(start_valid)) $past(
      rst_n
  ) && $past(
      error_valid
  ) && !$past(
      start_valid
  ) && error_status != `JK_STATUS_WATCHDOG |-> error_valid && error_key <= $past(
      error_key
  ))
  else $error("jk_se: engine error moved later");

  reg [31:0] lane_bytes;
  reg [13:0] words_out;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      lane_bytes <= '0;
      words_out  <= '0;
    end else begin
      if (m_lane_valid && m_lane_ready && !m_lane_save && !m_lane_seek) begin
        lane_bytes <= lane_bytes + 32'd8;
      end
      if (m_neighbor_valid && m_neighbor_ready) words_out <= words_out + 14'd1;
    end
  end

  lane_in_region :
  assert property (slice_on |-> base_bytes + lane_bytes <= region_bytes)
  else $error("jk_se: %0d record bytes passed into a region of %0d", lane_bytes, region_bytes);

  neighbor_committed :
  assert property (slice_on && m_neighbor_valid |-> words_out < commits_out)
  else $error("jk_se: neighbor word %0d offered before its CTU committed", words_out);

  // ===========================================================================
  // Suspension
  // ===========================================================================
  // Every request to the first engine is answered within four cycles, and
  // an answer only follows a request
  answer_bound :
  assert property (disable iff (!$sampled(rst_n) || $sampled(start_valid))
                   suspend_request && first_engine |-> ##[0:4] suspend_answer_valid)
  else $error("jk_se: suspension request not answered within four cycles");

  answer_reset_clear :
  assert property (!$past(rst_n) |-> !suspend_answer_valid)
  else $error("jk_se: suspension answer at the edge after a reset");

  answer_after_request :
  assert property (suspend_answer_valid && $past(rst_n) |-> $past(suspend_request) && first_engine)
  else $error("jk_se: suspension answer without a request");

  answer_pulse :
  assert property (suspend_answer_valid |=> !suspend_answer_valid)
  else $error("jk_se: suspension answer held");

  // A boundary is taken only with two row groups after it
  wire [7:0] group_rows_rounded = {1'b0, frame_rows} + (8'd1 << slices_log2) - 8'd1;
  wire [7:0] group_count = group_rows_rounded >> slices_log2;

  answer_take_limit :
  assert property (suspend_answer_valid && suspend_answer_take |->
                   {1'b0, suspend_answer_group} + 9'd3 <= {1'b0, group_count})
  else $error("jk_se: boundary taken at group %0d of %0d", suspend_answer_group, group_count);

  save_and_seek :
  assert property (m_lane_valid |-> !(m_lane_save && m_lane_seek))
  else $error("jk_se: lane word both save and seek");

  // Records and save words: every record before the first save word
  reg saving;
  always @(posedge clk) begin
    if (!rst_n || start_valid) begin
      saving <= 1'b0;
    end else if (m_lane_valid && m_lane_save) begin
      saving <= 1'b1;
    end
  end

  record_before_save :
  assert property (saving && m_lane_valid |-> m_lane_save)
  else $error("jk_se: record issued after a save word");

  save_needs_boundary :
  assert property (m_lane_valid && m_lane_save |-> lane_end_hold)
  else $error("jk_se: save word without a suspension");

  done_reset_clear :
  assert property (!$past(rst_n) |-> !suspend_done)
  else $error("jk_se: suspension done at the edge after a reset");

  done_after_end :
  assert property (suspend_done && $past(rst_n) |-> $past(m_lane_end) && saving)
  else $error("jk_se: suspension done before the lane ended");

  suspend_done_pulse :
  assert property (suspend_done |=> !suspend_done)
  else $error("jk_se: suspension done held");

  done_quiet :
  assert property (slice_done |-> !m_lane_valid && !busy && !m_neighbor_valid)
  else $error("jk_se: slice done with output still offered");

endmodule

bind jk_se jk_se_checker jk_se_checker_instance (
    .clk                   (clk),
    .unit_rst_n            (rst_n),
    .start_valid           (start_valid),
    .slice_start           (slice_start),
    .slice_first_row       (slice_first_row),
    .slice_row_step        (slice_row_step),
    .slice_ctus            (slice_ctus),
    .frame_columns         (frame_columns),
    .frame_rows            (frame_rows),
    .region_bytes          (region_bytes),
    .stop_valid            (stop_valid),
    .stop_row              (stop_row),
    .stop_column           (stop_column),
    .stop_rank             (stop_rank),
    .halt                  (halt),
    .part_ctu_done_valid   (part_ctu_done_valid),
    .part_ctu_done_row     (part_ctu_done_row),
    .part_ctu_done_column  (part_ctu_done_column),
    .commit_valid          (commit_valid),
    .commit_row            (commit_row),
    .commit_column         (commit_column),
    .ctu_start_allowed     (ctu_start_allowed),
    .tree_cu_valid         (tree_cu_valid),
    .tree_cu_ready         (tree_cu_ready),
    .tree_cu_data          (tree_cu_data),
    .cu_push               (cu_push),
    .prediction_queue_ready(prediction_queue_ready),
    .transform_queue_ready (transform_queue_ready),
    .above_valid           (above_valid),
    .above_ready           (above_ready),
    .above_data            (above_data),
    .below_valid           (below_valid),
    .below_ready           (below_ready),
    .below_data            (below_data),
    .m_lane_valid          (m_lane_valid),
    .m_lane_ready          (m_lane_ready),
    .m_lane_data           (m_lane_data),
    .m_lane_end            (m_lane_end),
    .m_lane_save           (m_lane_save),
    .m_lane_seek           (m_lane_seek),
    .base_bytes            (resuming ? resume_bytes : 32'd0),
    .first_engine          (first_engine_reg),
    .slices_log2           (slices_log2_reg),
    .suspend_request       (suspend_request),
    .suspend_answer_valid  (suspend_answer_valid),
    .suspend_answer_take   (suspend_answer_take),
    .suspend_answer_group  (suspend_answer_group),
    .suspend_done          (suspend_done),
    .boundary_valid        (boundary_valid),
    .lane_end_hold         (lane_end_hold),
    .line_row_loaded       (line_row_loaded),
    .m_neighbor_valid      (m_neighbor_valid),
    .m_neighbor_ready      (m_neighbor_ready),
    .m_neighbor_data       (m_neighbor_data),
    .m_neighbor_column     (m_neighbor_column),
    .m_neighbor_row_end    (m_neighbor_row_end),
    .s_neighbor_valid      (s_neighbor_valid),
    .s_neighbor_ready      (s_neighbor_ready),
    .s_neighbor_data       (s_neighbor_data),
    .s_neighbor_column     (s_neighbor_column),
    .s_neighbor_row_end    (s_neighbor_row_end),
    .error_valid           (error_valid),
    .error_status          (error_status),
    .error_row             (error_row),
    .error_column          (error_column),
    .error_rank            (error_rank),
    .slice_done            (slice_done),
    .busy                  (busy)
);

// =============================================================================
// jk_se_assembler.v
// CTU record assembly, region budget and commit
// =============================================================================

`include "jk_defs.vh"

module jk_se_assembler (
    input wire clk,
    input wire rst_n,

    // Slice control
    input wire                 slice_start,
    input wire                 slice_skip,
    input wire [`JK_ROW_W-1:0] slice_first_row,
    input wire [          3:0] slice_row_step,
    input wire [         13:0] slice_ctus,
    input wire [          7:0] frame_columns,
    input wire [         31:0] region_bytes,
    input wire [         31:0] base_bytes,
    input wire [         13:0] base_ctus,
    input wire                 lane_end_hold,
    input wire                 lane_end_saved,

    // Stop point
    input wire                    stop_valid,
    input wire [   `JK_ROW_W-1:0] stop_row,
    input wire [`JK_COLUMN_W-1:0] stop_column,
    input wire                    halt,

    // CTUs finished by each partition
    input wire [`JK_PARTITIONS-1:0] ctu_done,

    // Records of partition 1
    input  wire                    s_prediction_valid,
    output wire                    s_prediction_ready,
    input  wire [`JK_RECORD_W-1:0] s_prediction_data,
    input  wire                    s_prediction_end,

    // Records of partition 4
    input  wire                    s_level_valid,
    output wire                    s_level_ready,
    input  wire [`JK_RECORD_W-1:0] s_level_data,
    input  wire                    s_level_end,

    // Record lane
    output wire                    m_lane_valid,
    input  wire                    m_lane_ready,
    output wire [`JK_RECORD_W-1:0] m_lane_data,
    output wire                    m_lane_end,

    // BUDGET error
    output wire                    budget_valid,
    output wire [   `JK_ROW_W-1:0] budget_row,
    output wire [`JK_COLUMN_W-1:0] budget_column,

    // Commit
    output wire                    commit_valid,
    output wire [   `JK_ROW_W-1:0] commit_row,
    output wire [`JK_COLUMN_W-1:0] commit_column,
    output wire [   `JK_ROW_W-1:0] current_row,
    output wire [`JK_COLUMN_W-1:0] current_column,
    output wire                    ctu_start_allowed,
    output wire [            31:0] committed_bytes,
    output wire [            15:0] committed_ctus,
    output wire                    done,
    output wire                    progress
);

  // ===========================================================================
  // Encodings
  // ===========================================================================
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_PREDICTION = 3'd1;
  localparam [STATE_W-1:0] STATE_LEVEL = 3'd2;
  localparam [STATE_W-1:0] STATE_COMMIT = 3'd3;
  localparam [STATE_W-1:0] STATE_DISCARD = 3'd4;
  localparam [STATE_W-1:0] STATE_END = 3'd5;

  // Partition 0 may start CTU n only once CTU n - 4 has committed
  localparam [3:0] RUN_AHEAD = 4'd4;
  localparam AHEAD_W = 4;
  localparam [31:0] RECORD_BYTES = 32'd8;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [STATE_W-1:0] state_reg, state_next;

  reg [13:0] ctu_index_reg, ctu_index_next;
  reg [`JK_ROW_W-1:0] ctu_row_reg, ctu_row_next;
  reg [`JK_COLUMN_W-1:0] ctu_column_reg, ctu_column_next;
  reg [`JK_PARTITIONS*AHEAD_W-1:0] ahead_reg, ahead_next;

  reg [31:0] passed_bytes_reg, passed_bytes_next;
  reg [31:0] remaining_reg, remaining_next;
  reg room_reg, room_next;
  reg taken_reg;
  reg [31:0] last_bytes_reg, last_bytes_next;
  reg [13:0] last_ctus_reg, last_ctus_next;
  reg [31:0] row_bytes_reg, row_bytes_next;
  reg [13:0] row_ctus_reg, row_ctus_next;
  reg [31:0] committed_bytes_reg;
  reg [13:0] committed_ctus_reg;
  reg [13:0] ctu_base_reg, ctu_base_next;

  reg lane_valid_reg, lane_valid_next;
  reg [`JK_RECORD_W-1:0] lane_data_reg, lane_data_next;
  reg lane_end_reg, lane_end_next;
  reg lane_end_sent_reg, lane_end_sent_next;

  reg budget_valid_reg, budget_valid_next;
  reg commit_valid_reg, commit_valid_next;
  reg [`JK_ROW_W-1:0] commit_row_reg, commit_row_next;
  reg [`JK_COLUMN_W-1:0] commit_column_reg, commit_column_next;

  // ===========================================================================
  // Conditions
  // ===========================================================================
  wire lane_free = !lane_valid_reg || m_lane_ready;
  // The byte counts take each record a cycle late, off the lane handshake
  // path, and the room for the next record is kept in a flop. Counts are
  // multiples of 8, so 16 and 24 bytes show in the top bits.
  wire region_has_room = room_reg;
  wire two_left = |remaining_reg[31:4];
  wire three_left = (|remaining_reg[31:5]) || (remaining_reg[4] && remaining_reg[3]);
  wire room_after_take = taken_reg ? three_left : two_left;
  wire stop_reached = halt ||
      (stop_valid && !({ctu_row_reg, ctu_column_reg} < {stop_row, stop_column}));
  wire last_column = ({1'b0, ctu_column_reg} == (frame_columns - 8'd1));
  wire last_ctu = (ctu_index_reg == (slice_ctus - 14'd1));

  reg all_finished;
  integer p;
  always @* begin
    all_finished = 1'b1;
    for (p = 0; p < `JK_PARTITIONS; p = p + 1) begin
      if (ahead_reg[p*AHEAD_W+:AHEAD_W] == {AHEAD_W{1'b0}}) begin
        all_finished = 1'b0;
      end
    end
  end

  wire commit_now = (state_reg == STATE_COMMIT) && !stop_reached && all_finished;

  // Record source of the current section
  wire source_valid = (state_reg == STATE_PREDICTION) ? s_prediction_valid :
      (state_reg == STATE_LEVEL) ? s_level_valid : 1'b0;
  wire source_end = (state_reg == STATE_PREDICTION) ? s_prediction_end : s_level_end;
  wire [`JK_RECORD_W-1:0] source_data =
      (state_reg == STATE_PREDICTION) ? s_prediction_data : s_level_data;
  wire in_section = (state_reg == STATE_PREDICTION) || (state_reg == STATE_LEVEL);
  wire take_end = in_section && !stop_reached && source_valid && source_end;
  wire take_record = in_section && !stop_reached && source_valid && !source_end &&
      region_has_room && lane_free;
  wire take_over = in_section && !stop_reached && source_valid && !source_end && !region_has_room;
  wire take = take_end || take_record || take_over;
  wire discarding = (state_reg == STATE_DISCARD) || (state_reg == STATE_END);
  wire [31:0] region_left = region_bytes - base_bytes;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always @* begin
    state_next = state_reg;
    ctu_index_next = ctu_index_reg;
    ctu_row_next = ctu_row_reg;
    ctu_column_next = ctu_column_reg;
    passed_bytes_next = passed_bytes_reg;
    remaining_next = remaining_reg;
    room_next = room_reg;
    last_bytes_next = last_bytes_reg;
    last_ctus_next = last_ctus_reg;
    ctu_base_next = ctu_base_reg;
    row_bytes_next = row_bytes_reg;
    row_ctus_next = row_ctus_reg;
    lane_valid_next = lane_valid_reg && !m_lane_ready;
    lane_data_next = lane_data_reg;
    lane_end_next = 1'b0;
    lane_end_sent_next = lane_end_sent_reg;
    budget_valid_next = 1'b0;
    commit_valid_next = 1'b0;
    commit_row_next = commit_row_reg;
    commit_column_next = commit_column_reg;

    if (taken_reg) begin
      passed_bytes_next = passed_bytes_reg + RECORD_BYTES;
      remaining_next = remaining_reg - RECORD_BYTES;
    end

    case (state_reg)
      STATE_PREDICTION, STATE_LEVEL: begin
        if (stop_reached) begin
          state_next = STATE_DISCARD;
        end else if (take_end) begin
          state_next = (state_reg == STATE_PREDICTION) ? STATE_LEVEL : STATE_COMMIT;
        end else if (take_record) begin
          lane_valid_next = 1'b1;
          lane_data_next = source_data;
          room_next = room_after_take;
        end else if (take_over) begin
          // The record would pass the region: BUDGET at this CTU
          budget_valid_next = 1'b1;
          state_next = STATE_DISCARD;
        end
      end

      STATE_COMMIT: begin
        if (stop_reached) begin
          state_next = STATE_DISCARD;
        end else if (commit_now) begin
          commit_valid_next = 1'b1;
          commit_row_next = ctu_row_reg;
          commit_column_next = ctu_column_reg;
          ctu_index_next = ctu_index_reg + 14'd1;
          last_bytes_next = passed_bytes_reg;
          last_ctus_next = ctu_base_reg + ctu_index_reg + 14'd1;
          if (last_column) begin
            ctu_column_next = {`JK_COLUMN_W{1'b0}};
            ctu_row_next = ctu_row_reg + {3'd0, slice_row_step};
            row_bytes_next = passed_bytes_reg;
            row_ctus_next = ctu_base_reg + ctu_index_reg + 14'd1;
          end else begin
            ctu_column_next = ctu_column_reg + 7'd1;
          end
          state_next = last_ctu ? STATE_END : STATE_PREDICTION;
        end
      end

      STATE_DISCARD, STATE_END: begin
        // A suspension ends the lane after its save words
        if (!lane_valid_reg && !lane_end_sent_reg && !lane_end_hold) begin
          lane_end_next = 1'b1;
          lane_end_sent_next = 1'b1;
        end
        // The save sequence ended the lane in place of the records
        if (lane_end_saved) begin
          lane_end_sent_next = 1'b1;
        end
      end

      default: begin
      end
    endcase

    if (slice_start || slice_skip) begin
      state_next = slice_start ? STATE_PREDICTION : STATE_END;
      ctu_index_next = 14'd0;
      ctu_row_next = slice_first_row;
      ctu_column_next = {`JK_COLUMN_W{1'b0}};
      // A resumed slice continues from its committed counts
      passed_bytes_next = base_bytes;
      remaining_next = region_left;
      room_next = |region_left[31:3];
      last_bytes_next = base_bytes;
      last_ctus_next = base_ctus;
      row_bytes_next = base_bytes;
      row_ctus_next = base_ctus;
      ctu_base_next = base_ctus;
      lane_end_sent_next = 1'b0;
    end
  end

  // CTUs each partition has finished beyond the last commit
  always @* begin
    for (p = 0; p < `JK_PARTITIONS; p = p + 1) begin
      ahead_next[p*AHEAD_W+:AHEAD_W] = ahead_reg[p*AHEAD_W+:AHEAD_W] +
          {{(AHEAD_W - 1) {1'b0}}, ctu_done[p]} - {{(AHEAD_W - 1) {1'b0}}, commit_now};
    end
    if (slice_start || slice_skip) begin
      ahead_next = {(`JK_PARTITIONS * AHEAD_W) {1'b0}};
    end
  end

  // Partition 0 may look at this in the cycle its CTU report arrives, so the
  // report is counted at once; a commit in the same cycle counts a cycle later
  wire [AHEAD_W-1:0] ahead_tree = ahead_reg[AHEAD_W-1:0];
  wire start_allowed = ctu_done[0] ? (ahead_tree < RUN_AHEAD - 4'd1) : (ahead_tree < RUN_AHEAD);

  // ===========================================================================
  // State
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      ahead_reg         <= {(`JK_PARTITIONS * AHEAD_W) {1'b0}};
      lane_valid_reg    <= 1'b0;
      lane_end_reg      <= 1'b0;
      lane_end_sent_reg <= 1'b1;
      budget_valid_reg  <= 1'b0;
      commit_valid_reg  <= 1'b0;
      ctu_index_reg     <= 14'd0;
      ctu_row_reg       <= {`JK_ROW_W{1'b0}};
      ctu_column_reg    <= {`JK_COLUMN_W{1'b0}};
      passed_bytes_reg  <= 32'd0;
      remaining_reg     <= 32'd0;
      room_reg          <= 1'b0;
      taken_reg         <= 1'b0;
      last_bytes_reg    <= 32'd0;
      last_ctus_reg     <= 14'd0;
      row_bytes_reg     <= 32'd0;
      row_ctus_reg      <= 14'd0;
      ctu_base_reg      <= 14'd0;
    end else begin
      state_reg         <= state_next;
      ahead_reg         <= ahead_next;
      lane_valid_reg    <= lane_valid_next;
      lane_end_reg      <= lane_end_next;
      lane_end_sent_reg <= lane_end_sent_next;
      budget_valid_reg  <= budget_valid_next;
      commit_valid_reg  <= commit_valid_next;
      ctu_index_reg     <= ctu_index_next;
      ctu_row_reg       <= ctu_row_next;
      ctu_column_reg    <= ctu_column_next;
      passed_bytes_reg  <= passed_bytes_next;
      remaining_reg     <= remaining_next;
      room_reg          <= room_next;
      taken_reg         <= take_record && !slice_start && !slice_skip;
      last_bytes_reg    <= last_bytes_next;
      last_ctus_reg     <= last_ctus_next;
      row_bytes_reg     <= row_bytes_next;
      row_ctus_reg      <= row_ctus_next;
      ctu_base_reg      <= ctu_base_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_row_reg    <= {`JK_ROW_W{1'b0}};
      commit_column_reg <= {`JK_COLUMN_W{1'b0}};
    end else begin
      commit_row_reg    <= commit_row_next;
      commit_column_reg <= commit_column_next;
    end
  end

  always @(posedge clk) begin
    lane_data_reg <= lane_data_next;
  end

  // Counts before the frame's error: rows above the error row count whole,
  // so an engine already past that row reports its counts at the row start
  always @(posedge clk) begin
    if (!rst_n) begin
      committed_bytes_reg <= 32'd0;
      committed_ctus_reg  <= 14'd0;
    end else if (stop_valid && (stop_row < ctu_row_reg)) begin
      committed_bytes_reg <= row_bytes_reg;
      committed_ctus_reg  <= row_ctus_reg;
    end else begin
      committed_bytes_reg <= last_bytes_reg;
      committed_ctus_reg  <= last_ctus_reg;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign s_prediction_ready = ((state_reg == STATE_PREDICTION) && take) || discarding;
  assign s_level_ready = ((state_reg == STATE_LEVEL) && take) || discarding;

  assign m_lane_valid = lane_valid_reg;
  assign m_lane_data = lane_data_reg;
  assign m_lane_end = lane_end_reg;

  assign budget_valid = budget_valid_reg;
  assign budget_row = ctu_row_reg;
  assign budget_column = ctu_column_reg;

  assign commit_valid = commit_valid_reg;
  assign commit_row = commit_row_reg;
  assign commit_column = commit_column_reg;
  assign current_row = ctu_row_reg;
  assign current_column = ctu_column_reg;
  assign ctu_start_allowed = start_allowed;
  assign committed_bytes = committed_bytes_reg;
  assign committed_ctus = {2'd0, committed_ctus_reg};
  assign done = discarding && (lane_end_sent_reg || lane_end_hold) && !lane_valid_reg;
  assign progress = take || (lane_valid_reg && m_lane_ready) || commit_now;

endmodule

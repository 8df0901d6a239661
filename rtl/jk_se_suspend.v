// =============================================================================
// jk_se_suspend.v
// Suspension boundary and save sequencer
// =============================================================================

`include "jk_defs.vh"

module jk_se_suspend (
    input wire clk,
    input wire rst_n,

    // Slice
    input wire                 start_valid,
    input wire [         27:0] start_save_granule,
    input wire                 first_engine,
    input wire [          2:0] slice_index,
    input wire [          1:0] slices_log2,
    input wire                 slice_start,
    input wire [`JK_ROW_W-1:0] slice_first_row,
    input wire [`JK_ROW_W-1:0] frame_rows,
    input wire [          7:0] frame_columns,
    input wire [         10:0] frame_width8,
    input wire                 running,
    input wire                 tree_ctu_begin,

    // Scheduler
    input  wire       suspend_request,
    input  wire       suspend_group_valid,
    input  wire [7:0] suspend_group,
    output wire       suspend_ready,
    output wire       suspend_answer_valid,
    output wire       suspend_answer_take,
    output wire [7:0] suspend_answer_group,
    output wire       suspend_done,

    // Boundary to the control
    output wire                 start_hold,
    output wire                 boundary_valid,
    output wire [`JK_ROW_W-1:0] boundary_row,
    output wire                 lane_end_hold,
    input  wire                 save_start,
    input  wire                 save_stop,
    output wire                 save_finished,
    output wire                 save_settle,

    // Slice state at the boundary
    input wire [                 31:0] committed_bytes,
    input wire [                 15:0] committed_ctus,
    input wire [ `JK_PARTITIONS*9-1:0] decoder_range,
    input wire [ `JK_PARTITIONS*9-1:0] decoder_offset,
    input wire [`JK_PARTITIONS*32-1:0] stream_bit_count,

    // Context bank save port
    output wire        save_read_enable,
    output wire [ 7:0] save_read_index,
    input  wire [29:0] save_read_data,

    // Line buffer
    output wire        line_read_enable,
    output wire [ 6:0] line_read_index,
    input  wire [63:0] line_read_data,
    input  wire        line_row_end,

    // Save words
    output wire        m_save_valid,
    input  wire        m_save_ready,
    output wire [63:0] m_save_data,
    output wire [36:0] m_save_address,
    output wire        m_save_end
);

  // ===========================================================================
  // Encodings
  // ===========================================================================
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_CONTEXT = 3'd1;
  localparam [PHASE_W-1:0] PHASE_STATE = 3'd2;
  localparam [PHASE_W-1:0] PHASE_LINE = 3'd3;
  localparam [PHASE_W-1:0] PHASE_DRAIN = 3'd4;
  localparam [PHASE_W-1:0] PHASE_END = 3'd5;
  localparam [PHASE_W-1:0] PHASE_DONE = 3'd6;

  // Save area offsets in 8-byte words
  localparam [36:0] STATE_WORD_OFFSET = `JK_SAVE_STATE_OFFSET / 8;
  localparam [36:0] LINE_WORD_OFFSET = `JK_SAVE_LINE_OFFSET / 8;
  localparam [2:0] STATE_WORDS_LAST = 3'd7;

  // Cycles that partition 0 is held after a request, until the boundary
  // has reached its stop compare
  localparam [1:0] HOLD_CYCLES = 2'd3;

  localparam WORD_W = 64 + 37;
  localparam QUEUE_DEPTH = 4;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // ===========================================================================
  // CTUs begun by partition 0
  // ===========================================================================
  reg [`JK_ROW_W-1:0] next_row_reg;
  reg [`JK_COLUMN_W-1:0] next_column_reg;
  reg [`JK_ROW_W-1:0] begun_row_reg;
  reg begun_reg;

  wire [3:0] row_step = 4'd1 << slices_log2;
  wire next_last_column = ({1'b0, next_column_reg} == (frame_columns - 8'd1));

  always @(posedge clk) begin
    if (!rst_n) begin
      next_row_reg    <= {`JK_ROW_W{1'b0}};
      next_column_reg <= {`JK_COLUMN_W{1'b0}};
      begun_row_reg   <= {`JK_ROW_W{1'b0}};
      begun_reg       <= 1'b0;
    end else if (start_valid || slice_start) begin
      next_row_reg    <= slice_first_row;
      next_column_reg <= {`JK_COLUMN_W{1'b0}};
      begun_reg       <= 1'b0;
    end else if (tree_ctu_begin) begin
      begun_row_reg <= next_row_reg;
      begun_reg     <= 1'b1;
      if (next_last_column) begin
        next_row_reg    <= next_row_reg + {3'd0, row_step};
        next_column_reg <= {`JK_COLUMN_W{1'b0}};
      end else begin
        next_column_reg <= next_column_reg + 7'd1;
      end
    end
  end

  // ===========================================================================
  // Answer in the first engine
  // ===========================================================================
  // The group of the row and the frame's group count, both by shifts
  wire [`JK_ROW_W-1:0] begun_group = begun_row_reg >> slices_log2;
  wire [`JK_ROW_W:0] rows_rounded = {1'b0, frame_rows} + {4'd0, row_step} - 8'd1;
  wire [`JK_ROW_W:0] groups = rows_rounded >> slices_log2;
  wire [`JK_ROW_W:0] group_limit = {1'b0, begun_group} + 8'd3;
  wire request_take = begun_reg && (group_limit <= groups);

  reg answer_valid_reg;
  reg answer_take_reg;
  reg [7:0] answer_group_reg;
  reg [1:0] hold_reg;
  reg asked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_reg <= 1'b0;
      answer_take_reg  <= 1'b0;
      answer_group_reg <= 8'd0;
      hold_reg         <= 2'd0;
      asked_reg        <= 1'b0;
    end else begin
      answer_valid_reg <= 1'b0;
      hold_reg <= (hold_reg != 2'd0) ? hold_reg - 2'd1 : 2'd0;
      if (suspend_request && first_engine && !asked_reg) begin
        answer_valid_reg <= 1'b1;
        answer_take_reg  <= request_take;
        answer_group_reg <= {1'b0, begun_group};
        hold_reg         <= HOLD_CYCLES;
        asked_reg        <= 1'b1;
      end
      if (start_valid) begin
        hold_reg  <= 2'd0;
        asked_reg <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Boundary
  // ===========================================================================
  reg armed_reg;
  reg [7:0] group_reg;
  reg [`JK_ROW_W-1:0] boundary_row_reg;
  reg saving_reg;

  // Row (j + 1) S + s of this slice
  wire [7:0] taken_group = suspend_group_valid ? suspend_group : answer_group_reg;
  wire [7:0] group_after = taken_group + 8'd1;
  // Rows stop at 127, so the top bit of the sum is zero
  wire [7:0] row_after = (group_after << slices_log2) + {5'd0, slice_index};
  wire unused_row_top = row_after[7];
  wire arm = suspend_group_valid || (answer_valid_reg && answer_take_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg        <= 1'b0;
      group_reg        <= 8'd0;
      boundary_row_reg <= {`JK_ROW_W{1'b0}};
    end else if (start_valid) begin
      armed_reg <= 1'b0;
    end else if (save_stop && !saving_reg) begin
      // An error before the save drops the suspension
      armed_reg <= 1'b0;
    end else if (arm && !armed_reg) begin
      armed_reg        <= 1'b1;
      group_reg        <= taken_group;
      boundary_row_reg <= row_after[`JK_ROW_W-1:0];
    end
  end

  // ===========================================================================
  // Rows of the previous engine written into the line buffer
  // ===========================================================================
  // Row kS - 1 ends with pulse k, counted from the first group of the slice
  reg [7:0] line_rows_reg;
  wire [`JK_ROW_W-1:0] first_group = slice_first_row >> slices_log2;
  wire line_complete = line_rows_reg > group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_rows_reg <= 8'd0;
    end else if (start_valid) begin
      line_rows_reg <= 8'd0;
    end else if (slice_start) begin
      line_rows_reg <= {1'b0, first_group};
    end else if (line_row_end) begin
      line_rows_reg <= line_rows_reg + 8'd1;
    end
  end

  // ===========================================================================
  // Save sequence
  // ===========================================================================
  reg [PHASE_W-1:0] phase_reg, phase_next;
  reg [8:0] index_reg, index_next;
  reg stopping_reg, stopping_next;
  reg end_reg, end_next;
  reg done_reg, done_next;

  // Reads in the pipe: stage 0 is the read cycle, stage 1 the one after
  reg [1:0] pipe_valid_reg;
  reg [1:0] pipe_word_reg;
  reg [1:0] pipe_line_reg;
  reg [6:0] pipe_word_index_reg[0:1];
  reg [31:0] low_word_reg;

  wire queue_in_ready;
  wire queue_valid;
  wire [WORD_W-1:0] queue_data;
  wire [COUNT_W-1:0] queue_count;

  reg [36:0] area_word;
  always @(posedge clk) begin
    if (start_valid) begin
      area_word <= {start_save_granule, 9'd0};
    end
  end

  // Room for one more word, counting the reads that will complete one
  wire [2:0] words_in_pipe = {2'd0, pipe_valid_reg[0] && pipe_word_reg[0]} +
      {2'd0, pipe_valid_reg[1] && pipe_word_reg[1]};
  wire room = ({1'b0, queue_count} + {1'b0, words_in_pipe}) < QUEUE_DEPTH;

  wire line_last = ({1'b0, index_reg[6:0]} == (frame_columns - 8'd1));
  wire context_read = (phase_reg == PHASE_CONTEXT) && !stopping_reg && room;
  wire line_read = (phase_reg == PHASE_LINE) && !stopping_reg && room && line_complete;
  wire state_push = (phase_reg == PHASE_STATE) && !stopping_reg && queue_in_ready &&
      (pipe_valid_reg == 2'b00);

  // State block words, two to a lane word
  reg [63:0] state_word;
  integer p;
  always @* begin
    state_word = 64'd0;
    case (index_reg[2:0])
      3'd0: state_word = {group_reg, 7'd0, 1'b0, committed_ctus, committed_bytes};
      3'd6, 3'd7: state_word = 64'd0;
      default: begin
        for (p = 0; p < `JK_PARTITIONS; p = p + 1) begin
          if (index_reg[2:0] == p[2:0] + 3'd1) begin
            state_word = {
              7'd0, decoder_offset[9*p+:9], 7'd0, decoder_range[9*p+:9], stream_bit_count[32*p+:32]
            };
          end
        end
      end
    endcase
  end

  always @* begin
    phase_next = phase_reg;
    index_next = index_reg;
    stopping_next = stopping_reg || save_stop;
    end_next = 1'b0;
    done_next = 1'b0;

    case (phase_reg)
      PHASE_IDLE: begin
        if (save_start) begin
          phase_next = PHASE_CONTEXT;
          index_next = 9'd0;
          stopping_next = save_stop;
        end
      end

      PHASE_CONTEXT: begin
        if (context_read) begin
          index_next = index_reg + 9'd1;
          if (index_reg[7:0] == 8'd255) begin
            phase_next = PHASE_STATE;
            index_next = 9'd0;
          end
        end
      end

      PHASE_STATE: begin
        if (state_push) begin
          index_next = index_reg + 9'd1;
          if (index_reg[2:0] == STATE_WORDS_LAST) begin
            phase_next = first_engine ? PHASE_LINE : PHASE_DRAIN;
            index_next = 9'd0;
          end
        end
      end

      PHASE_LINE: begin
        if (line_read) begin
          index_next = index_reg + 9'd1;
          if (line_last) begin
            phase_next = PHASE_DRAIN;
          end
        end
      end

      PHASE_DRAIN: begin
        if ((pipe_valid_reg == 2'b00) && !queue_valid) begin
          phase_next = PHASE_END;
          end_next   = 1'b1;
        end
      end

      PHASE_END: begin
        phase_next = PHASE_DONE;
        done_next  = 1'b1;
      end

      default: begin
      end
    endcase

    // A frame stop ends the save where it stands
    if (stopping_reg && ((phase_reg == PHASE_CONTEXT) || (phase_reg == PHASE_STATE) ||
                         (phase_reg == PHASE_LINE))) begin
      phase_next = PHASE_DRAIN;
    end

    if (start_valid) begin
      phase_next = PHASE_IDLE;
      stopping_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= PHASE_IDLE;
      index_reg      <= 9'd0;
      stopping_reg   <= 1'b0;
      end_reg        <= 1'b0;
      done_reg       <= 1'b0;
      pipe_valid_reg <= 2'b00;
      saving_reg     <= 1'b0;
    end else begin
      phase_reg      <= phase_next;
      index_reg      <= index_next;
      stopping_reg   <= stopping_next;
      end_reg        <= end_next;
      done_reg       <= done_next && !stopping_reg;
      pipe_valid_reg <= {pipe_valid_reg[0], context_read || line_read};
      if (start_valid) begin
        saving_reg <= 1'b0;
      end else if (save_start) begin
        saving_reg <= 1'b1;
      end
    end
  end

  // Read pipe: the banks and the line buffer answer two cycles after the read
  always @(posedge clk) begin
    pipe_word_reg          <= {pipe_word_reg[0], line_read || (context_read && index_reg[0])};
    pipe_line_reg          <= {pipe_line_reg[0], line_read};
    pipe_word_index_reg[0] <= line_read ? index_reg[6:0] : index_reg[7:1];
    pipe_word_index_reg[1] <= pipe_word_index_reg[0];
    if (pipe_valid_reg[1] && !pipe_word_reg[1]) begin
      low_word_reg <= {1'b0, save_read_data[29:15], 1'b0, save_read_data[14:0]};
    end
  end

  // Bytes of the line past the frame width are written as zero
  reg [63:0] line_masked;
  integer b;
  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      line_masked[8*b+:8] = ({1'b0, pipe_word_index_reg[1], b[2:0]} < frame_width8) ?
          line_read_data[8*b+:8] : 8'd0;
    end
  end

  wire [31:0] high_word = {1'b0, save_read_data[29:15], 1'b0, save_read_data[14:0]};
  wire pipe_push = pipe_valid_reg[1] && pipe_word_reg[1] && !stopping_reg;
  wire [36:0] context_address = area_word + {27'd0, slice_index, pipe_word_index_reg[1]};
  wire [36:0] line_address = area_word + LINE_WORD_OFFSET + {30'd0, pipe_word_index_reg[1]};
  wire [36:0] state_address = area_word + STATE_WORD_OFFSET + {31'd0, slice_index, index_reg[2:0]};

  wire queue_push = pipe_push || state_push;
  wire [WORD_W-1:0] queue_word = pipe_push ?
      (pipe_line_reg[1] ? {line_address, line_masked} :
       {context_address, high_word, low_word_reg}) : {state_address, state_word};

  // Every word pushed was given room above
  /* verilator lint_off PINCONNECTEMPTY */
  jk_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) save_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_in_ready),
      .s_data (queue_word),
      .m_valid(queue_valid),
      .m_ready(m_save_ready),
      .m_data (queue_data),
      .count  (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign suspend_ready        = first_engine && running && begun_reg && !asked_reg;
  assign suspend_answer_valid = answer_valid_reg;
  assign suspend_answer_take  = answer_take_reg;
  assign suspend_answer_group = answer_group_reg;
  assign suspend_done         = done_reg;

  assign start_hold           = (suspend_request && first_engine) || (hold_reg != 2'd0);
  assign boundary_valid       = armed_reg;
  assign boundary_row         = boundary_row_reg;
  assign lane_end_hold        = armed_reg || saving_reg;
  assign save_finished        = (phase_reg == PHASE_DONE);
  assign save_settle          = saving_reg && (phase_reg != PHASE_DONE);

  assign save_read_enable     = context_read;
  assign save_read_index      = index_reg[7:0];
  assign line_read_enable     = line_read;
  assign line_read_index      = index_reg[6:0];

  assign m_save_valid         = queue_valid;
  assign m_save_data          = queue_data[63:0];
  assign m_save_address       = queue_data[WORD_W-1:64];
  assign m_save_end           = end_reg;

endmodule

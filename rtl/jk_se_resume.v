// =============================================================================
// jk_se_resume.v
// Restore sequencer of a resumed slice
// =============================================================================

`include "jk_defs.vh"

module jk_se_resume #(
    parameter NUM_ENGINES = 8
) (
    input wire clk,
    input wire rst_n,

    // Slice
    input  wire                     start_valid,
    input  wire [             27:0] start_save_granule,
    input  wire [`JK_CHANNEL_W-1:0] start_channel,
    input  wire [  NUM_ENGINES-1:0] engine_select,
    input  wire                     first_engine,
    input  wire [              2:0] slice_index,
    input  wire [              7:0] frame_columns,
    input  wire                     restore_start,
    input  wire                     restore_stop,
    output wire                     restore_done,
    output wire                     restore_ended,
    output wire                     restore_error,
    output wire                     restore_quiet,

    // Save area reads through the context read requester
    output wire                     m_read_valid,
    input  wire                     m_read_ready,
    output wire [   `JK_ADDR_W-1:0] m_read_address,
    output wire                     m_read_beats,
    output wire [`JK_CHANNEL_W-1:0] m_read_channel,
    output wire [  NUM_ENGINES-1:0] m_read_mask,

    // Read return bus
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire                       return_mine,
    input wire [ `JK_AXI_DATA_W-1:0] return_data,
    input wire                       return_poison,

    // Context banks
    output wire        restore_write_enable,
    output wire [ 7:0] restore_write_index,
    output wire [29:0] restore_write_data,

    // Line buffer
    output wire        line_write_enable,
    output wire [ 6:0] line_write_index,
    output wire [63:0] line_write_data,
    output wire        line_row_loaded,

    // Decoders and streams
    output wire                         decoder_restore_valid,
    output wire [ `JK_PARTITIONS*9-1:0] decoder_restore_range,
    output wire [ `JK_PARTITIONS*9-1:0] decoder_restore_offset,
    output wire                         stream_restore_valid,
    output wire [`JK_PARTITIONS*32-1:0] stream_restore_bit_count,

    // Slice position from the state block
    output wire [ 7:0] resume_group,
    output wire [31:0] resume_bytes,
    output wire [15:0] resume_ctus,

    // Seek word on the record lane
    output wire        m_seek_valid,
    input  wire        m_seek_ready,
    output wire [63:0] m_seek_data
);

  // ===========================================================================
  // Encodings
  // ===========================================================================
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_READ = 3'd1;
  localparam [PHASE_W-1:0] PHASE_DECODERS = 3'd2;
  localparam [PHASE_W-1:0] PHASE_STREAMS = 3'd3;
  localparam [PHASE_W-1:0] PHASE_SEEK = 3'd4;
  localparam [PHASE_W-1:0] PHASE_DONE = 3'd5;
  localparam [PHASE_W-1:0] PHASE_FAILED = 3'd6;

  // Save area offsets in 64-byte lines
  localparam [33:0] STATE_LINE_OFFSET = `JK_SAVE_STATE_OFFSET / 64;
  localparam [33:0] LINE_LINE_OFFSET = `JK_SAVE_LINE_OFFSET / 64;

  // Reads: 16 lines of the context block, 1 of the state block, then up to
  // 16 of the line-buffer block; two beats each
  localparam [5:0] CONTEXT_READS = 6'd16;
  localparam [6:0] CONTEXT_BEATS = 7'd32;
  localparam [6:0] STATE_BEATS_END = 7'd34;
  localparam [1:0] BEATS_PER_READ = 2'd2;

  localparam QUEUE_DEPTH = 16;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // ===========================================================================
  // Settings of the resume
  // ===========================================================================
  reg [33:0] area_line;
  reg [`JK_CHANNEL_W-1:0] channel_reg;

  always @(posedge clk) begin
    if (start_valid) begin
      area_line   <= {start_save_granule, 6'd0};
      channel_reg <= start_channel;
    end
  end

  // Line-buffer block: ceil(columns / 8) reads, first engine only
  wire [5:0] line_reads = first_engine ? ({1'b0, frame_columns[7:3]} +
      {5'd0, |frame_columns[2:0]}) : 6'd0;
  wire [5:0] total_reads = CONTEXT_READS + 6'd1 + line_reads;
  wire [6:0] total_beats = {total_reads, 1'b0};

  // ===========================================================================
  // Read issue
  // ===========================================================================
  reg [PHASE_W-1:0] phase_reg, phase_next;
  reg [5:0] issued_reg;
  reg [6:0] received_reg;
  reg [6:0] consumed_reg;
  reg [COUNT_W:0] outstanding_reg;
  reg failed_reg;
  reg stopping_reg;

  wire queue_in_ready;
  wire queue_valid;
  wire [`JK_AXI_DATA_W-1:0] queue_data;
  wire [COUNT_W-1:0] queue_count;
  wire beat_pop;
  wire beat_drop;

  // Returns have no back-pressure, so a read is issued only with room for
  // both its beats
  wire [COUNT_W+1:0] committed_room = {1'b0, outstanding_reg} + {2'd0, queue_count} +
      {{COUNT_W{1'b0}}, BEATS_PER_READ};
  wire reading = (phase_reg == PHASE_READ) && !failed_reg && !stopping_reg;
  wire issue = reading && (issued_reg != total_reads) && (committed_room <= QUEUE_DEPTH);
  wire read_taken = issue && m_read_ready;

  wire [33:0] read_line = (issued_reg < CONTEXT_READS) ?
      area_line + {27'd0, slice_index, issued_reg[3:0]} :
      (issued_reg == CONTEXT_READS) ? area_line + STATE_LINE_OFFSET + {31'd0, slice_index} :
      area_line + LINE_LINE_OFFSET + {28'd0, issued_reg - CONTEXT_READS - 6'd1};

  wire beat = return_valid && return_mine && (return_kind == `JK_READ_CONTEXT) &&
      (phase_reg != PHASE_IDLE) && (received_reg != total_beats);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg      <= 6'd0;
      received_reg    <= 7'd0;
      outstanding_reg <= {(COUNT_W + 1) {1'b0}};
      failed_reg      <= 1'b0;
    end else if (start_valid) begin
      issued_reg      <= 6'd0;
      received_reg    <= 7'd0;
      outstanding_reg <= {(COUNT_W + 1) {1'b0}};
      failed_reg      <= 1'b0;
    end else begin
      if (read_taken) begin
        issued_reg <= issued_reg + 6'd1;
      end
      if (beat) begin
        received_reg <= received_reg + 7'd1;
      end
      outstanding_reg <= outstanding_reg + (read_taken ? {{(COUNT_W - 1) {1'b0}}, BEATS_PER_READ} :
          {(COUNT_W + 1) {1'b0}}) - {{COUNT_W{1'b0}}, beat};
      if (beat && return_poison) begin
        failed_reg <= 1'b1;
      end
    end
  end

  // Beats wait here until the banks and the line buffer take their words
  /* verilator lint_off PINCONNECTEMPTY */
  jk_fifo #(
      .WIDTH(`JK_AXI_DATA_W),
      .DEPTH(QUEUE_DEPTH)
  ) beat_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat && !return_poison && !failed_reg),
      .s_ready(queue_in_ready),
      .s_data (return_data),
      .m_valid(queue_valid),
      .m_ready(beat_pop || beat_drop),
      .m_data (queue_data),
      .count  (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The credit above keeps room for every beat
  wire unused_queue_ready = queue_in_ready;

  // ===========================================================================
  // Beat unpacking
  // ===========================================================================
  // A context beat holds eight words and a line beat four; the state block
  // is taken whole from its two beats
  reg [2:0] word_reg;
  reg [31:0] state_words_reg[0:11];

  wire in_context = consumed_reg < CONTEXT_BEATS;
  wire in_state = !in_context && (consumed_reg < STATE_BEATS_END);
  wire [6:0] line_beat_count = consumed_reg - STATE_BEATS_END;
  wire [4:0] line_beat = line_beat_count[4:0];
  wire unused_beat_top = &{1'b0, line_beat_count[6:5]};
  wire [6:0] line_word = {line_beat, word_reg[1:0]};
  wire line_word_used = {1'b0, line_word} < frame_columns;

  wire unpacking = queue_valid && (phase_reg == PHASE_READ);
  wire context_write = unpacking && in_context;
  wire line_write = unpacking && !in_context && !in_state && line_word_used;
  assign beat_pop = unpacking && (in_state || (in_context && (word_reg == 3'd7)) ||
      (!in_context && !in_state && ((word_reg[1:0] == 2'd3) || !line_word_used)));

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg     <= 3'd0;
      consumed_reg <= 7'd0;
    end else if (start_valid) begin
      word_reg     <= 3'd0;
      consumed_reg <= 7'd0;
    end else if (beat_pop) begin
      word_reg     <= 3'd0;
      consumed_reg <= consumed_reg + 7'd1;
    end else if (unpacking) begin
      word_reg <= word_reg + 3'd1;
    end
  end

  integer w;
  always @(posedge clk) begin
    if (unpacking && in_state) begin
      for (w = 0; w < 8; w = w + 1) begin
        if ({consumed_reg[0], w[2:0]} < 4'd12) begin
          state_words_reg[{consumed_reg[0], w[2:0]}] <= queue_data[32*w+:32];
        end
      end
    end
  end

  wire [31:0] context_word = queue_data[32*word_reg+:32];
  wire unused_context_zeros = &{1'b0, context_word[31], context_word[15]};

  // ===========================================================================
  // Sequence
  // ===========================================================================
  wire all_written = (received_reg == total_beats) && (consumed_reg == total_beats);
  wire all_returned = (received_reg == {issued_reg, 1'b0});

  always @(posedge clk) begin
    if (!rst_n) begin
      stopping_reg <= 1'b0;
    end else if (start_valid) begin
      stopping_reg <= 1'b0;
    end else if (restore_stop && (phase_reg != PHASE_IDLE)) begin
      stopping_reg <= 1'b1;
    end
  end

  always @* begin
    phase_next = phase_reg;
    case (phase_reg)
      PHASE_IDLE: begin
        if (restore_start) phase_next = PHASE_READ;
      end
      PHASE_READ: begin
        if ((failed_reg || stopping_reg) && all_returned) begin
          phase_next = PHASE_FAILED;
        end else if (all_written && !failed_reg && !stopping_reg) begin
          phase_next = PHASE_DECODERS;
        end
      end
      PHASE_DECODERS: phase_next = PHASE_STREAMS;
      PHASE_STREAMS:  phase_next = PHASE_SEEK;
      PHASE_SEEK: begin
        if (m_seek_ready) phase_next = PHASE_DONE;
      end
      default: begin
      end
    endcase
    if (start_valid) begin
      phase_next = PHASE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
    end else begin
      phase_reg <= phase_next;
    end
  end

  // Beats taken before a failed read or a stop are dropped, so that none
  // reaches the next resume
  assign beat_drop = (phase_reg == PHASE_FAILED) && queue_valid;

  // ===========================================================================
  // Decoder and stream state from the state block
  // ===========================================================================
  genvar g;
  generate
    for (g = 0; g < `JK_PARTITIONS; g = g + 1) begin : g_partition
      assign stream_restore_bit_count[32*g+:32] = state_words_reg[2+2*g];
      assign decoder_restore_range[9*g+:9] = state_words_reg[3+2*g][8:0];
      assign decoder_restore_offset[9*g+:9] = state_words_reg[3+2*g][24:16];
    end
  endgenerate

  // Fields of the state block that the resume does not use
  wire unused_state = &{1'b0, state_words_reg[1][23:16], state_words_reg[3][15:9],
      state_words_reg[3][31:25]};

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign restore_done = (phase_reg == PHASE_DONE);
  assign restore_ended = (phase_reg == PHASE_FAILED);
  assign restore_error = (phase_reg == PHASE_FAILED) && failed_reg;
  assign restore_quiet = all_returned && !queue_valid;

  assign m_read_valid = issue;
  assign m_read_address = {read_line, 6'd0};
  assign m_read_beats = 1'b1;
  assign m_read_channel = channel_reg;
  assign m_read_mask = engine_select;

  assign restore_write_enable = context_write;
  assign restore_write_index = {consumed_reg[4:0], word_reg};
  assign restore_write_data = {context_word[30:16], context_word[14:0]};

  assign line_write_enable = line_write;
  assign line_write_index = line_word;
  assign line_write_data = queue_data[64*word_reg[1:0]+:64];

  // The loaded row counts as the row above the first one of the slice
  assign line_row_loaded = (phase_reg == PHASE_DECODERS) && first_engine;

  assign decoder_restore_valid = (phase_reg == PHASE_DECODERS);
  assign stream_restore_valid = (phase_reg == PHASE_STREAMS);

  assign resume_group = state_words_reg[1][31:24];
  assign resume_bytes = state_words_reg[0];
  assign resume_ctus = state_words_reg[1][15:0];

  assign m_seek_valid = (phase_reg == PHASE_SEEK);
  assign m_seek_data = {32'd0, state_words_reg[0]};

endmodule

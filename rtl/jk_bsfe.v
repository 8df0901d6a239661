// =============================================================================
// jk_bsfe.v
// Frame header checks and five substream prefetch streams
// =============================================================================

`include "jk_defs.vh"

module jk_bsfe #(
    parameter MAX_WIDTH = 8192
) (
    input  wire         clk,
    input  wire         rst_n,
    // Slice start from the descriptor
    input  wire         start,
    /* verilator lint_off UNUSEDSIGNAL */  // bits 5:0 are zero, the descriptor check enforces it
    input  wire [ 39:0] frame_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] frame_length,
    input  wire [  3:0] channel,
    input  wire [  2:0] slice_index,
    input  wire [  1:0] slices_log2,
    input  wire [  6:0] rows,
    input  wire         first,
    /* verilator lint_off SYMRSVDWORD */  // name fixed by the slice engine contract
    input  wire         abort,
    /* verilator lint_on SYMRSVDWORD */
    // Header results
    output wire         header_done,
    output wire         header_error,
    output wire [ 15:0] width,
    output wire [ 15:0] height,
    output wire [ 39:0] image_address,
    output wire         reads_idle,
    // Header read requester
    output wire         m_header_read_valid,
    input  wire         m_header_read_ready,
    output wire [ 39:0] m_header_read_address,
    output wire         m_header_read_beats,
    output wire [  3:0] m_header_read_channel,
    // Stream read requesters, stream p in field p
    output wire [  4:0] m_stream_read_valid,
    input  wire [  4:0] m_stream_read_ready,
    output wire [199:0] m_stream_read_address,
    output wire [  4:0] m_stream_read_beats,
    output wire [ 19:0] m_stream_read_channel,
    // Read return bus
    input  wire         return_valid,
    input  wire [  2:0] return_kind,
    input  wire         return_mine,
    input  wire [255:0] return_data,
    input  wire         return_poison,
    input  wire         return_poison_window,
    // Bits ports, partition p in field p
    output wire [159:0] bits_window,
    output wire [ 29:0] bits_valid,
    output wire [159:0] bits_past_end,
    output wire [159:0] bits_poison_window,
    output wire [159:0] bits_poison_read,
    output wire [  4:0] bits_length_zero,
    output wire [  4:0] bits_at_end,
    input  wire [ 29:0] bits_consume,
    // Stream positions and resume, stream p in field p
    input  wire         stream_resume,
    input  wire         stream_restore_valid,
    input  wire [159:0] stream_restore_bit_count,
    output wire [159:0] stream_bit_count,
    output wire [ 34:0] stream_remaining_bits
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam STREAMS = `JK_PARTITIONS;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_SUM = 3'd2;
  localparam [2:0] STATE_CARRY = 3'd3;
  localparam [2:0] STATE_COMPARE = 3'd4;
  localparam [2:0] STATE_REPORT = 3'd5;
  localparam [2:0] STATE_DONE = 3'd6;

  localparam [3:0] SLICE_BEATS = 4'd4;
  localparam ENTRIES_PER_BEAT = 4;
  localparam [15:0] WIDTH_LIMIT = `JK_MAX_FRAME_WIDTH;
  localparam [31:0] MAX_WIDTH_VALUE = MAX_WIDTH;
  localparam [15:0] WIDTH_BUILD_LIMIT = MAX_WIDTH_VALUE[15:0];
  localparam [15:0] HEIGHT_LIMIT = `JK_MAX_HEIGHT;
  localparam [15:0] SIZE_MINIMUM = 16'd8;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [  2:0] state_reg;
  reg [ 39:6] frame_line_reg;
  reg [ 31:0] frame_length_reg;
  reg [  3:0] channel_reg;
  reg [  2:0] slice_index_reg;
  reg [  1:0] slices_log2_reg;
  reg [  6:0] rows_reg;
  reg         first_reg;

  // Requests: the header line, then the slice's one or two table beats, or
  // for the gang's first slice every line of the table
  reg [  2:0] request_index_reg;
  reg         request_valid_reg;
  reg [ 39:0] request_address_reg;
  reg         request_beats_reg;
  reg [ 39:6] request_line_reg;
  reg [  3:0] in_flight_reg;
  reg [  3:0] beat_count_reg;

  // Header fields and table entries of this slice
  reg [ 31:0] magic_reg;
  reg [ 31:0] format_reg;
  reg [ 31:0] size_reg;
  reg [ 31:0] image_low_reg;
  reg [ 31:0] image_high_reg;
  reg         reserved_nonzero_reg;
  reg         poison_seen_reg;
  reg [ 63:0] entry_reg                [0:STREAMS-1];

  // Check pipeline
  reg         header_bad_reg;
  reg         idle_slice_reg;
  reg         check_error_reg;
  reg [ 39:5] table_address_reg;
  reg [ 39:5] table_next_reg;
  reg [ 16:0] entry_end_low_reg        [0:STREAMS-1];
  reg [ 16:0] entry_address_low_reg    [0:STREAMS-1];
  reg [ 32:0] entry_end_reg            [0:STREAMS-1];
  reg [ 39:6] entry_line_reg           [0:STREAMS-1];
  reg [ 27:0] entry_beats_reg          [0:STREAMS-1];
  reg [  4:0] entry_nonempty_reg;
  reg [  4:0] entry_placement_bad_reg;
  reg         header_done_reg;
  reg         header_error_reg;

  // Table scan of the first slice
  reg         scan_valid_reg;
  reg         scan_end_valid_reg;
  reg         table_bad_reg;

  // Resume: the streams of nonzero length wait for their bit counts
  reg         resume_reg;
  reg         restore_wait_reg;
  reg         restart_reg;
  reg [ 31:0] restore_count_reg        [0:STREAMS-1];

  // Remaining bits, summed in two steps
  reg [ 36:0] remaining_first_reg;
  reg [ 35:0] remaining_second_reg;
  reg [ 34:0] remaining_reg;

  // ===========================================================================
  // Returned beats, registered once at the port
  // ===========================================================================
  reg         return_valid_reg;
  reg [  2:0] return_kind_reg;
  reg         return_mine_reg;
  reg [255:0] return_data_reg;
  reg         return_poison_reg;
  reg         return_poison_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      return_valid_reg <= 1'b0;
    end else begin
      return_valid_reg <= return_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      return_kind_reg          <= 3'd0;
      return_mine_reg          <= 1'b0;
      return_poison_reg        <= 1'b0;
      return_poison_window_reg <= 1'b0;
    end else begin
      return_kind_reg          <= return_kind;
      return_mine_reg          <= return_mine;
      return_poison_reg        <= return_poison;
      return_poison_window_reg <= return_poison_window;
    end
  end

  always @(posedge clk) begin
    return_data_reg <= return_data;
  end

  // ===========================================================================
  // Request addresses
  // ===========================================================================
  // The slice's 40 table bytes start at 64 + 40 s, in beat 2 + s + s / 4 at
  // byte 8 x (s mod 4), so two consecutive beats always hold them.
  wire [3:0] table_beat = 4'd2 + {1'b0, slice_index_reg} + {3'b000, slice_index_reg[2]};
  wire table_pair = !table_beat[0];
  wire [39:0] frame_line = {frame_line_reg, 6'd0};

  // Table addresses settle in the first two cycles of the read, before any
  // table request can be formed
  always @(posedge clk) begin
    table_address_reg <= frame_line[39:5] + {31'd0, table_beat};
    table_next_reg    <= table_address_reg + 35'd1;
  end

  // The first slice goes on to read every line that holds table bytes, up to
  // line 5. For two or four slices the table ends in the first beat of its
  // last line, which is then read alone.
  reg [2:0] first_last;
  reg       first_last_single;
  reg [3:0] header_beats;
  always @(*) begin
    case (slices_log2_reg)
      2'd0: begin
        first_last        = 3'd1;
        first_last_single = 1'b0;
        header_beats      = 4'd4;
      end
      2'd1: begin
        first_last        = 3'd2;
        first_last_single = 1'b1;
        header_beats      = 4'd5;
      end
      2'd2: begin
        first_last        = 3'd3;
        first_last_single = 1'b1;
        header_beats      = 4'd7;
      end
      default: begin
        first_last        = 3'd5;
        first_last_single = 1'b0;
        header_beats      = 4'd12;
      end
    endcase
    if (!first_reg) begin
      header_beats = SLICE_BEATS;
    end
  end

  wire [2:0] request_last = first_reg ? first_last : (table_pair ? 3'd1 : 3'd2);
  wire request_pair = (request_index_reg == 3'd0) ||
      (first_reg ? ((request_index_reg != first_last) || !first_last_single) : table_pair);

  wire request_accept = request_valid_reg && m_header_read_ready;
  wire [3:0] accepted_beats = request_beats_reg ? 4'd2 : 4'd1;
  wire request_issue = (state_reg == STATE_READ) && !abort &&
      (!request_valid_reg || request_accept) && (request_index_reg <= request_last);

  // ===========================================================================
  // Returned beats
  // ===========================================================================
  wire header_return = return_valid_reg && return_mine_reg && (return_kind_reg == `JK_READ_HEADER);
  wire header_capture = header_return && (state_reg == STATE_READ);
  wire last_beat = beat_count_reg == header_beats - 4'd1;

  // The slice's own entries are in its two table beats, which are beats 2
  // and 3 of its reads unless it reads the whole table
  wire [3:0] own_beat = first_reg ? table_beat : 4'd2;
  wire own_first_beat = beat_count_reg == own_beat;
  wire own_second_beat = beat_count_reg == own_beat + 4'd1;
  wire [2:0] entry_word[0:STREAMS-1];

  genvar word;
  generate
    for (word = 0; word < STREAMS; word = word + 1) begin : g_entry_word
      localparam [2:0] OFFSET = word;
      assign entry_word[word] = {1'b0, slice_index_reg[1:0]} + OFFSET;
    end
  endgenerate

  // ===========================================================================
  // Checks
  // ===========================================================================
  wire [15:0] width_field = size_reg[15:0];
  wire [15:0] height_field = size_reg[31:16];
  wire [ 6:0] rows_field = format_reg[22:16];
  wire [10:0] rows_from_height = {1'b0, height_field[15:6]} + {10'd0, |height_field[5:0]};

  reg  [ 9:0] table_end;
  always @(*) begin
    case (slices_log2_reg)
      2'd0:    table_end = 10'd104;
      2'd1:    table_end = 10'd144;
      2'd2:    table_end = 10'd224;
      default: table_end = 10'd384;
    endcase
  end

  wire width_bad = (width_field[2:0] != 3'd0) || (width_field < SIZE_MINIMUM) ||
      (width_field > WIDTH_LIMIT) || (width_field > WIDTH_BUILD_LIMIT);
  wire height_bad = (height_field[2:0] != 3'd0) || (height_field < SIZE_MINIMUM) ||
      (height_field > HEIGHT_LIMIT);
  wire format_bad = (format_reg[7:0] != `JK_HEADER_VERSION) ||
      (format_reg[9:8] != slices_log2_reg) || (format_reg[15:10] != 6'd0) ||
      (rows_field != rows_reg) || (format_reg[31:23] != 9'd0) ||
      ({4'd0, rows_field} != rows_from_height);
  wire image_bad = (image_low_reg[5:0] != 6'd0) || (image_high_reg[31:8] != 24'd0);
  wire header_bad = poison_seen_reg || (magic_reg != `JK_HEADER_MAGIC) || format_bad ||
      width_bad || height_bad || image_bad || reserved_nonzero_reg;

  reg [4:0] entry_too_long;
  integer check_index;
  always @(*) begin
    for (check_index = 0; check_index < STREAMS; check_index = check_index + 1) begin
      entry_too_long[check_index] = entry_end_reg[check_index] > {1'b0, frame_length_reg};
    end
  end

  wire entries_bad = |(entry_nonempty_reg & (entry_placement_bad_reg | entry_too_long));
  wire idle_slice_bad = idle_slice_reg && (|entry_nonempty_reg);

  // Streams start with header_done, so their ports are live when it rises
  wire check_error = header_bad_reg || entries_bad || idle_slice_bad || table_bad_reg;
  wire stream_start = (state_reg == STATE_REPORT) && !abort && !check_error_reg;

  // ===========================================================================
  // Sequence and requests
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      request_index_reg <= 3'd0;
      request_valid_reg <= 1'b0;
      beat_count_reg    <= 4'd0;
      header_done_reg   <= 1'b0;
      header_error_reg  <= 1'b0;
      poison_seen_reg   <= 1'b0;
    end else begin
      if (request_accept) begin
        request_valid_reg <= 1'b0;
      end
      if (abort) begin
        state_reg <= STATE_IDLE;
      end else begin
        case (state_reg)
          STATE_IDLE: begin
            if (start) begin
              state_reg         <= STATE_READ;
              request_index_reg <= 3'd0;
              beat_count_reg    <= 4'd0;
              header_done_reg   <= 1'b0;
              header_error_reg  <= 1'b0;
              poison_seen_reg   <= 1'b0;
            end
          end
          STATE_READ: begin
            if (request_issue) begin
              request_valid_reg <= 1'b1;
              request_index_reg <= request_index_reg + 3'd1;
              request_beats_reg <= request_pair;
              request_address_reg <= (request_index_reg == 3'd0) ? frame_line :
                  first_reg ? {request_line_reg, 6'd0} :
                  (request_index_reg == 3'd1) ? {table_address_reg, 5'd0} :
                  {table_next_reg, 5'd0};
            end
            if (header_capture) begin
              beat_count_reg  <= beat_count_reg + 4'd1;
              poison_seen_reg <= poison_seen_reg || return_poison_reg;
              if (last_beat) begin
                state_reg <= STATE_SUM;
              end
            end
          end
          STATE_SUM: begin
            state_reg <= STATE_CARRY;
          end
          STATE_CARRY: begin
            state_reg <= STATE_COMPARE;
          end
          STATE_COMPARE: begin
            state_reg <= STATE_REPORT;
          end
          STATE_REPORT: begin
            state_reg        <= STATE_DONE;
            header_done_reg  <= 1'b1;
            header_error_reg <= check_error_reg;
          end
          default: begin
            if (start) begin
              state_reg         <= STATE_READ;
              request_index_reg <= 3'd0;
              beat_count_reg    <= 4'd0;
              header_done_reg   <= 1'b0;
              header_error_reg  <= 1'b0;
              poison_seen_reg   <= 1'b0;
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 4'd0;
    end else begin
      in_flight_reg <= in_flight_reg + (request_accept ? accepted_beats : 4'd0) -
          (header_return ? 4'd1 : 4'd0);
    end
  end

  // Line of the first slice's next table read, set as the header line issues
  always @(posedge clk) begin
    if (request_issue) begin
      request_line_reg <= ((request_index_reg == 3'd0) ? frame_line_reg : request_line_reg) + 34'd1;
    end
  end

  wire frame_capture = start && ((state_reg == STATE_IDLE) || (state_reg == STATE_DONE));

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_reg     <= 4'd0;
      slice_index_reg <= 3'd0;
      slices_log2_reg <= 2'd0;
      rows_reg        <= 7'd0;
      first_reg       <= 1'b0;
    end else if (frame_capture) begin
      channel_reg     <= channel;
      slice_index_reg <= slice_index;
      slices_log2_reg <= slices_log2;
      rows_reg        <= rows;
      first_reg       <= first;
    end
  end

  always @(posedge clk) begin
    if (frame_capture) begin
      frame_line_reg   <= frame_address[39:6];
      frame_length_reg <= frame_length;
    end
  end

  // ===========================================================================
  // Beat capture
  // ===========================================================================
  integer entry_index;
  always @(posedge clk) begin
    if (header_capture) begin
      case (beat_count_reg)
        4'd0: begin
          magic_reg            <= return_data_reg[31:0];
          format_reg           <= return_data_reg[63:32];
          size_reg             <= return_data_reg[95:64];
          image_low_reg        <= return_data_reg[127:96];
          image_high_reg       <= return_data_reg[159:128];
          reserved_nonzero_reg <= |return_data_reg[255:160];
        end
        4'd1: begin
          reserved_nonzero_reg <= reserved_nonzero_reg || (|return_data_reg);
        end
        default: begin
          for (entry_index = 0; entry_index < STREAMS; entry_index = entry_index + 1) begin
            if (entry_word[entry_index][2] ? own_second_beat : own_first_beat) begin
              entry_reg[entry_index] <= return_data_reg[{entry_word[entry_index][1:0], 6'd0}+:64];
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Check pipeline
  // ===========================================================================
  // Offset + L, the substream address and the beats to read, low halves first
  integer sum_index;
  always @(posedge clk) begin
    if (state_reg == STATE_SUM) begin
      for (sum_index = 0; sum_index < STREAMS; sum_index = sum_index + 1) begin
        entry_end_low_reg[sum_index] <= {1'b0, entry_reg[sum_index][15:0]} +
            {1'b0, entry_reg[sum_index][47:32]};
        entry_address_low_reg[sum_index] <= {1'b0, frame_line_reg[21:6]} +
            {1'b0, entry_reg[sum_index][21:6]};
      end
    end
    if (state_reg == STATE_CARRY) begin
      for (sum_index = 0; sum_index < STREAMS; sum_index = sum_index + 1) begin
        entry_end_reg[sum_index] <= {
          {1'b0, entry_reg[sum_index][31:16]} + {1'b0, entry_reg[sum_index][63:48]} +
              {16'd0, entry_end_low_reg[sum_index][16]},
          entry_end_low_reg[sum_index][15:0]
        };
        entry_line_reg[sum_index] <= {
          frame_line_reg[39:22] + {8'd0, entry_reg[sum_index][31:22]} +
              {17'd0, entry_address_low_reg[sum_index][16]},
          entry_address_low_reg[sum_index][15:0]
        };
        entry_beats_reg[sum_index] <= {1'b0, entry_reg[sum_index][63:37]} +
            {27'd0, |entry_reg[sum_index][36:32]};
      end
    end
  end

  // Check flags
  integer flag_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      header_bad_reg          <= 1'b0;
      idle_slice_reg          <= 1'b0;
      entry_nonempty_reg      <= {STREAMS{1'b0}};
      entry_placement_bad_reg <= {STREAMS{1'b0}};
    end else if (state_reg == STATE_SUM) begin
      header_bad_reg <= header_bad;
      idle_slice_reg <= {4'd0, slice_index_reg} >= rows_field;
      for (flag_index = 0; flag_index < STREAMS; flag_index = flag_index + 1) begin
        entry_nonempty_reg[flag_index] <= entry_reg[flag_index][63:32] != 32'd0;
        entry_placement_bad_reg[flag_index] <= (entry_reg[flag_index][5:0] != 6'd0) ||
            (entry_reg[flag_index][31:0] < {22'd0, table_end});
      end
    end
  end

  // ===========================================================================
  // Table scan of the first slice
  // ===========================================================================
  // The gang's first slice checks the entries of every slice, so that a frame
  // whose later slice fails its table check ends before its image is read.
  // Each table beat holds four entries. The slice and partition of its first
  // entry step by four entries a beat.
  reg [3:0] scan_slice_reg;
  reg [2:0] scan_partition_reg;
  wire table_capture = header_capture && first_reg && (beat_count_reg >= 4'd2);
  wire [3:0] slice_count = 4'd1 << slices_log2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_slice_reg     <= 4'd0;
      scan_partition_reg <= 3'd0;
    end else if (frame_capture) begin
      scan_slice_reg     <= 4'd0;
      scan_partition_reg <= 3'd0;
    end else if (table_capture) begin
      if (scan_partition_reg == 3'd0) begin
        scan_partition_reg <= 3'd4;
      end else begin
        scan_slice_reg     <= scan_slice_reg + 4'd1;
        scan_partition_reg <= scan_partition_reg - 3'd1;
      end
    end
  end

  // Entry checks in three steps: the low half of offset + L with the flags,
  // the high half, then the compare with the frame length
  wire [ENTRIES_PER_BEAT-1:0] scan_entry_bad;

  genvar scan;
  generate
    for (scan = 0; scan < ENTRIES_PER_BEAT; scan = scan + 1) begin : g_scan
      localparam [3:0] STEP = scan;
      wire [ 3:0] partition_sum = {1'b0, scan_partition_reg} + STEP;
      wire [ 3:0] slice = scan_slice_reg + {3'd0, partition_sum >= 4'd5};
      wire [31:0] offset = return_data_reg[64*scan+:32];
      wire [31:0] length = return_data_reg[64*scan+32+:32];
      wire        in_table = slice < slice_count;
      wire        idle = {3'd0, slice} >= rows_field;
      wire        misplaced = (offset[5:0] != 6'd0) || (offset < {22'd0, table_end});

      reg         used_reg;
      reg         placement_bad_reg;
      reg  [16:0] end_low_reg;
      reg  [15:0] offset_high_reg;
      reg  [15:0] length_high_reg;
      reg         end_used_reg;
      reg         end_placement_bad_reg;
      reg  [32:0] end_reg;

      always @(posedge clk) begin
        if (table_capture) begin
          used_reg          <= in_table && (length != 32'd0);
          placement_bad_reg <= idle || misplaced;
          end_low_reg       <= {1'b0, offset[15:0]} + {1'b0, length[15:0]};
          offset_high_reg   <= offset[31:16];
          length_high_reg   <= length[31:16];
        end
        if (scan_valid_reg) begin
          end_used_reg <= used_reg;
          end_placement_bad_reg <= placement_bad_reg;
          end_reg <= {
            {1'b0, offset_high_reg} + {1'b0, length_high_reg} + {16'd0, end_low_reg[16]},
            end_low_reg[15:0]
          };
        end
      end

      assign scan_entry_bad[scan] = end_used_reg &&
          (end_placement_bad_reg || (end_reg > {1'b0, frame_length_reg}));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_reg     <= 1'b0;
      scan_end_valid_reg <= 1'b0;
      table_bad_reg      <= 1'b0;
    end else if (frame_capture) begin
      scan_valid_reg     <= 1'b0;
      scan_end_valid_reg <= 1'b0;
      table_bad_reg      <= 1'b0;
    end else begin
      scan_valid_reg     <= table_capture;
      scan_end_valid_reg <= scan_valid_reg;
      if (scan_end_valid_reg && (|scan_entry_bad)) begin
        table_bad_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_error_reg <= 1'b0;
    end else if (state_reg == STATE_COMPARE) begin
      check_error_reg <= check_error;
    end
  end

  // ===========================================================================
  // Resume
  // ===========================================================================
  // On a resume the header and table are read and checked as at a start.
  // Streams of length zero then start as usual, and the others wait for the
  // restore, which starts each of them a cycle later at its bit count.
  wire restore_take = stream_restore_valid && restore_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resume_reg       <= 1'b0;
      restore_wait_reg <= 1'b0;
      restart_reg      <= 1'b0;
    end else begin
      if (start) begin
        resume_reg <= stream_resume;
      end
      if (start || abort || restore_take) begin
        restore_wait_reg <= 1'b0;
      end else if (stream_start && resume_reg) begin
        restore_wait_reg <= 1'b1;
      end
      restart_reg <= restore_take && !start && !abort;
    end
  end

  integer restore_index;
  always @(posedge clk) begin
    if (restore_take) begin
      for (restore_index = 0; restore_index < STREAMS; restore_index = restore_index + 1) begin
        restore_count_reg[restore_index] <= stream_restore_bit_count[32*restore_index+:32];
      end
    end
  end

  // ===========================================================================
  // Streams
  // ===========================================================================
  wire [STREAMS-1:0] stream_idle;
  wire [STREAMS*35-1:0] stream_remaining;

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      localparam [2:0] KIND = `JK_READ_STREAM_0 + stream;
      wire stream_return = return_valid_reg && return_mine_reg && (return_kind_reg == KIND);
      wire stream_first = stream_start && (!resume_reg || !entry_nonempty_reg[stream]);
      wire stream_restart = restart_reg && entry_nonempty_reg[stream] && !abort && !start;

      jk_bsfe_stream u_stream (
          .clk                 (clk),
          .rst_n               (rst_n),
          .start               (stream_first || stream_restart),
          .clear               (abort || start),
          .start_line          (entry_line_reg[stream]),
          .start_length        (entry_reg[stream][63:32]),
          .start_beats         (entry_beats_reg[stream]),
          .start_channel       (channel_reg),
          .start_count         (stream_restart ? restore_count_reg[stream] : 32'd0),
          .reads_idle          (stream_idle[stream]),
          .m_read_valid        (m_stream_read_valid[stream]),
          .m_read_ready        (m_stream_read_ready[stream]),
          .m_read_address      (m_stream_read_address[40*stream+:40]),
          .m_read_beats        (m_stream_read_beats[stream]),
          .m_read_channel      (m_stream_read_channel[4*stream+:4]),
          .return_valid        (stream_return),
          .return_data         (return_data_reg),
          .return_poison       (return_poison_reg),
          .return_poison_window(return_poison_window_reg),
          .bits_window         (bits_window[32*stream+:32]),
          .bits_valid          (bits_valid[6*stream+:6]),
          .bits_past_end       (bits_past_end[32*stream+:32]),
          .bits_poison_window  (bits_poison_window[32*stream+:32]),
          .bits_poison_read    (bits_poison_read[32*stream+:32]),
          .bits_length_zero    (bits_length_zero[stream]),
          .bits_at_end         (bits_at_end[stream]),
          .bits_consume        (bits_consume[6*stream+:6]),
          .bit_count           (stream_bit_count[32*stream+:32]),
          .remaining_bits      (stream_remaining[35*stream+:35])
      );
    end
  endgenerate

  // The sum saturates, and only a partition of 2^29 bytes or more reaches it
  wire [37:0] remaining_sum = {1'b0, remaining_first_reg} + {2'b00, remaining_second_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      remaining_first_reg  <= 37'd0;
      remaining_second_reg <= 36'd0;
      remaining_reg        <= 35'd0;
    end else begin
      remaining_first_reg <= {2'b00, stream_remaining[0+:35]} + {2'b00, stream_remaining[35+:35]} +
          {2'b00, stream_remaining[70+:35]};
      remaining_second_reg <= {1'b0, stream_remaining[105+:35]} + {1'b0, stream_remaining[140+:35]};
      remaining_reg <= (remaining_sum[37:35] != 3'd0) ? {35{1'b1}} : remaining_sum[34:0];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign stream_remaining_bits = remaining_reg;
  assign header_done = header_done_reg;
  assign header_error = header_error_reg;
  assign width = width_field;
  assign height = height_field;
  assign image_address = {image_high_reg[7:0], image_low_reg};
  assign reads_idle = !request_valid_reg && (in_flight_reg == 4'd0) && (&stream_idle);

  assign m_header_read_valid = request_valid_reg;
  assign m_header_read_address = request_address_reg;
  assign m_header_read_beats = request_beats_reg;
  assign m_header_read_channel = channel_reg;

endmodule

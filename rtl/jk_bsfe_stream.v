// =============================================================================
// jk_bsfe_stream.v
// Prefetch buffer and bit window of one substream
// =============================================================================

`include "jk_defs.vh"

module jk_bsfe_stream (
    input  wire         clk,
    input  wire         rst_n,
    // Control
    input  wire         start,
    input  wire         clear,
    input  wire [ 39:6] start_line,
    input  wire [ 31:0] start_length,
    input  wire [  3:0] start_channel,
    output wire         reads_idle,
    // Read requests
    output wire         m_read_valid,
    input  wire         m_read_ready,
    output wire [ 39:0] m_read_address,
    output wire         m_read_beats,
    output wire [  3:0] m_read_channel,
    // Returned beats of this stream
    input  wire         return_valid,
    input  wire [255:0] return_data,
    input  wire         return_poison,
    input  wire         return_poison_window,
    // Bits
    output wire [ 31:0] bits_window,
    output wire [  5:0] bits_valid,
    output wire [ 31:0] bits_past_end,
    output wire [ 31:0] bits_poison_window,
    output wire [ 31:0] bits_poison_read,
    output wire         bits_length_zero,
    output wire         bits_at_end,
    input  wire [  5:0] bits_consume
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam BEAT_W = 8 * `JK_BEAT_BYTES;
  localparam BEAT_COUNT_W = 28;
  localparam [1:0] WORDS_FULL = 2'd3;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg active_reg;
  reg length_zero_reg;
  reg [3:0] channel_reg;

  // Read issue
  reg [39:6] issue_line_reg;
  reg [39:6] issue_line_next_reg;
  reg issue_half_reg;
  reg issue_primed_reg;
  reg [BEAT_COUNT_W-1:0] issue_beats_left_reg;
  reg request_valid_reg;
  reg [39:0] request_address_reg;
  reg request_beats_reg;
  reg [1:0] slots_used_reg;
  reg [1:0] in_flight_reg;

  // Two beat halves of the 64-byte buffer, poison kept per beat
  reg [BEAT_W-1:0] half0_data_reg;
  reg [BEAT_W-1:0] half1_data_reg;
  reg [1:0] half_full_reg;
  reg [1:0] half_poison_window_reg;
  reg [1:0] half_poison_read_reg;
  reg write_half_reg;
  reg read_half_reg;
  reg [2:0] read_word_reg;
  reg [31:0] bytes_left_reg;
  reg bytes_left_none_reg;
  reg bytes_left_small_reg;

  // Three words from the read position on, and the bits of word 0 consumed
  reg [31:0] word0_reg;
  reg [31:0] word1_reg;
  reg [31:0] word2_reg;
  reg [2:0] word_window_reg;
  reg [2:0] word_read_reg;
  reg [1:0] words_reg;
  reg [4:0] offset_reg;

  // 8 x L - C as a carry-select pair
  reg [5:0] left_low_reg;
  reg [29:0] left_high_reg;

  // Outputs
  reg [31:0] window_reg;
  reg [5:0] valid_reg;
  reg [31:0] past_end_reg;
  reg [31:0] poison_window_reg;
  reg [31:0] poison_read_reg;
  reg at_end_reg;

  // ===========================================================================
  // Read issue
  // ===========================================================================
  wire beats_left_any = |issue_beats_left_reg;
  wire beats_left_two = |issue_beats_left_reg[BEAT_COUNT_W-1:1];
  wire request_form = active_reg && issue_primed_reg && !request_valid_reg && beats_left_any &&
      (slots_used_reg != 2'd2);
  wire request_two = (slots_used_reg == 2'd0) && beats_left_two && !issue_half_reg;
  wire request_accept = request_valid_reg && m_read_ready;
  wire [1:0] request_slots = request_two ? 2'd2 : 2'd1;
  wire [1:0] accepted_beats = request_beats_reg ? 2'd2 : 2'd1;

  // Beats to read cover the substream, ceil(L / 32)
  wire [BEAT_COUNT_W-1:0] length_beats = {1'b0, start_length[31:5]} +
      {{BEAT_COUNT_W - 1{1'b0}}, |start_length[4:0]};

  // ===========================================================================
  // Words from the buffer
  // ===========================================================================
  wire [BEAT_W-1:0] read_half_data = read_half_reg ? half1_data_reg : half0_data_reg;
  wire read_half_full = read_half_reg ? half_full_reg[1] : half_full_reg[0];
  wire read_half_window = read_half_reg ? half_poison_window_reg[1] : half_poison_window_reg[0];
  wire read_half_read = read_half_reg ? half_poison_read_reg[1] : half_poison_read_reg[0];
  wire [31:0] read_word_bytes = read_half_data[32*read_word_reg+:32];

  // Bytes at or past L enter as zeros
  wire bytes_left_none = bytes_left_none_reg;
  wire bytes_left_small = bytes_left_small_reg;
  wire append = active_reg && (words_reg != WORDS_FULL) && (bytes_left_none || read_half_full);
  wire take_word = append && !bytes_left_none;
  wire free_half = take_word && ((read_word_reg == 3'd7) || bytes_left_small);

  reg [31:0] new_word;
  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
      if (bytes_left_small && (bytes_left_reg[1:0] <= byte_index[1:0])) begin
        new_word[31-8*byte_index-:8] = 8'h00;
      end else begin
        new_word[31-8*byte_index-:8] = read_word_bytes[8*byte_index+:8];
      end
    end
  end

  wire new_window = !bytes_left_none && read_half_window;
  wire new_read = !bytes_left_none && read_half_read;

  // ===========================================================================
  // Words with this cycle's append
  // ===========================================================================
  wire append_at0 = append && (words_reg == 2'd0);
  wire append_at1 = append && (words_reg == 2'd1);
  wire append_at2 = append && (words_reg == 2'd2);

  wire [31:0] word0 = append_at0 ? new_word : word0_reg;
  wire [31:0] word1 = append_at1 ? new_word : word1_reg;
  wire [31:0] word2 = append_at2 ? new_word : word2_reg;
  wire [2:0] word_window = {
    append_at2 ? new_window : word_window_reg[2],
    append_at1 ? new_window : word_window_reg[1],
    append_at0 ? new_window : word_window_reg[0]
  };
  wire [2:0] word_read = {
    append_at2 ? new_read : word_read_reg[2],
    append_at1 ? new_read : word_read_reg[1],
    append_at0 ? new_read : word_read_reg[0]
  };

  // The substream from the read position, aligned by the registered offset;
  // the window after any consume of up to 32 bits lies in its top 64 bits
  wire [95:0] words = {word0, word1, word2};
  wire [63:0] aligned = words[7'd95-{2'd0, offset_reg}-:64];

  // ===========================================================================
  // Window after this cycle's consume
  // ===========================================================================
  // The late consume count selects the window straight from the aligned
  // bits, and only the word registers wait for the offset sum.
  wire [31:0] window_next = aligned[6'd63-bits_consume-:32];

  wire [5:0] position = {1'b0, offset_reg} + bits_consume;
  wire advance = position[5];
  wire [4:0] offset_next = position[4:0];
  wire [1:0] words_appended = words_reg + {1'b0, append};
  wire [1:0] words_next = words_appended - {1'b0, advance};
  wire [1:0] pair_window = advance ? word_window[2:1] : word_window[1:0];
  wire [1:0] pair_read = advance ? word_read[2:1] : word_read[1:0];

  wire [31:0] from_first = 32'hFFFF_FFFF << offset_next;
  wire [5:0] first_bits = 6'd32 - {1'b0, offset_next};
  wire [5:0] valid_next = words_next[1] ? 6'd32 : words_next[0] ? first_bits : 6'd0;

  // Bits at or past 8 x L, from the remaining count 8 x L - C
  wire [6:0] left_difference = {1'b0, left_low_reg} - {1'b0, bits_consume};
  wire left_borrow = left_difference[6];
  wire [29:0] left_high_decremented = left_high_reg - 30'd1;
  wire left_high_zero = (left_high_reg == 30'd0);
  wire left_high_one = (left_high_reg == 30'd1);
  wire left_high_negative = left_high_reg[29];
  wire left_next_zero_high = left_borrow ? left_high_one : left_high_zero;
  wire left_next_negative = left_borrow ? (left_high_zero || left_high_negative) :
      left_high_negative;
  wire [31:0] past_threshold = left_difference[5] ? 32'd0 : (32'hFFFF_FFFF >> left_difference[4:0]);
  wire [31:0] past_end_next = left_next_negative ? 32'hFFFF_FFFF :
      left_next_zero_high ? past_threshold : 32'd0;
  wire at_end_next = left_next_zero_high && (left_difference[5:3] == 3'd0);

  wire [31:0] poison_window_next = ((pair_window[0] ? from_first : 32'd0) |
                                    (pair_window[1] ? ~from_first : 32'd0)) & ~past_end_next;
  wire [31:0] poison_read_next = ((pair_read[0] ? from_first : 32'd0) |
                                  (pair_read[1] ? ~from_first : 32'd0)) & ~past_end_next;

  // ===========================================================================
  // Control and issue state
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg           <= 1'b0;
      length_zero_reg      <= 1'b0;
      channel_reg          <= 4'd0;
      issue_line_reg       <= 34'd0;
      issue_half_reg       <= 1'b0;
      issue_primed_reg     <= 1'b0;
      issue_beats_left_reg <= {BEAT_COUNT_W{1'b0}};
      request_valid_reg    <= 1'b0;
      request_address_reg  <= 40'd0;
      request_beats_reg    <= 1'b0;
      slots_used_reg       <= 2'd0;
    end else if (start) begin
      active_reg           <= 1'b1;
      length_zero_reg      <= (start_length == 32'd0);
      channel_reg          <= start_channel;
      issue_line_reg       <= start_line;
      issue_half_reg       <= 1'b0;
      issue_primed_reg     <= 1'b0;
      issue_beats_left_reg <= length_beats;
      slots_used_reg       <= 2'd0;
    end else if (clear) begin
      active_reg           <= 1'b0;
      length_zero_reg      <= 1'b0;
      issue_beats_left_reg <= {BEAT_COUNT_W{1'b0}};
      issue_primed_reg     <= 1'b0;
      slots_used_reg       <= 2'd0;
      if (request_accept) begin
        request_valid_reg <= 1'b0;
      end
    end else begin
      if (request_form) begin
        request_valid_reg <= 1'b1;
        request_address_reg <= {issue_line_reg, issue_half_reg, 5'd0};
        request_beats_reg <= request_two;
        issue_half_reg <= !request_two && !issue_half_reg;
        if (request_two || issue_half_reg) begin
          issue_line_reg <= issue_line_next_reg;
        end
        issue_beats_left_reg <= issue_beats_left_reg -
            (request_two ? {{BEAT_COUNT_W - 2{1'b0}}, 2'd2} : {{BEAT_COUNT_W - 1{1'b0}}, 1'b1});
      end else if (request_accept) begin
        request_valid_reg <= 1'b0;
      end
      issue_primed_reg <= active_reg;
      slots_used_reg <= slots_used_reg + (request_form ? request_slots : 2'd0) -
          (free_half ? 2'd1 : 2'd0);
    end
  end

  // The next line address is kept a cycle ahead; reads are formed at most
  // every other cycle, and the first one a cycle after start.
  always @(posedge clk) begin
    issue_line_next_reg <= issue_line_reg + 34'd1;
  end

  // Beats accepted and not yet returned, also across a clear
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 2'd0;
    end else begin
      in_flight_reg <= in_flight_reg + (request_accept ? accepted_beats : 2'd0) -
          (return_valid ? 2'd1 : 2'd0);
    end
  end

  // ===========================================================================
  // Buffer halves
  // ===========================================================================
  // Bytes not yet taken, with their zero flags kept ahead of the append path
  reg [31:0] bytes_left_next;
  always @(*) begin
    bytes_left_next = bytes_left_reg;
    if (start) begin
      bytes_left_next = start_length;
    end else if (clear) begin
      bytes_left_next = 32'd0;
    end else if (take_word) begin
      bytes_left_next = bytes_left_small ? 32'd0 : bytes_left_reg - 32'd4;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bytes_left_reg       <= 32'd0;
      bytes_left_none_reg  <= 1'b1;
      bytes_left_small_reg <= 1'b1;
    end else begin
      bytes_left_reg       <= bytes_left_next;
      bytes_left_none_reg  <= (bytes_left_next == 32'd0);
      bytes_left_small_reg <= (bytes_left_next[31:2] == 30'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      half_full_reg          <= 2'b00;
      half_poison_window_reg <= 2'b00;
      half_poison_read_reg   <= 2'b00;
      write_half_reg         <= 1'b0;
      read_half_reg          <= 1'b0;
      read_word_reg          <= 3'd0;
    end else if (start || clear) begin
      half_full_reg  <= 2'b00;
      write_half_reg <= 1'b0;
      read_half_reg  <= 1'b0;
      read_word_reg  <= 3'd0;
    end else begin
      if (return_valid && active_reg) begin
        half_full_reg[write_half_reg]          <= 1'b1;
        half_poison_window_reg[write_half_reg] <= return_poison && return_poison_window;
        half_poison_read_reg[write_half_reg]   <= return_poison && !return_poison_window;
        write_half_reg                         <= !write_half_reg;
      end
      if (take_word) begin
        read_word_reg <= read_word_reg + 3'd1;
      end
      if (free_half) begin
        half_full_reg[read_half_reg] <= 1'b0;
        read_half_reg                <= !read_half_reg;
        read_word_reg                <= 3'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (return_valid && active_reg) begin
      if (write_half_reg) begin
        half1_data_reg <= return_data;
      end else begin
        half0_data_reg <= return_data;
      end
    end
  end

  // ===========================================================================
  // Words, end position and outputs
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      words_reg         <= 2'd0;
      offset_reg        <= 5'd0;
      word_window_reg   <= 3'd0;
      word_read_reg     <= 3'd0;
      left_low_reg      <= 6'd0;
      left_high_reg     <= 30'd0;
      valid_reg         <= 6'd0;
      past_end_reg      <= 32'd0;
      poison_window_reg <= 32'd0;
      poison_read_reg   <= 32'd0;
      at_end_reg        <= 1'b0;
    end else if (start || clear) begin
      words_reg         <= 2'd0;
      offset_reg        <= 5'd0;
      word_window_reg   <= 3'd0;
      word_read_reg     <= 3'd0;
      left_low_reg      <= start ? {start_length[2:0], 3'b000} : 6'd0;
      left_high_reg     <= start ? {1'b0, start_length[31:3]} : 30'd0;
      valid_reg         <= 6'd0;
      past_end_reg      <= 32'd0;
      poison_window_reg <= 32'd0;
      poison_read_reg   <= 32'd0;
      at_end_reg        <= start && (start_length == 32'd0);
    end else if (active_reg) begin
      words_reg         <= words_next;
      offset_reg        <= offset_next;
      word_window_reg   <= advance ? {1'b0, word_window[2:1]} : word_window;
      word_read_reg     <= advance ? {1'b0, word_read[2:1]} : word_read;
      left_low_reg      <= left_difference[5:0];
      left_high_reg     <= left_borrow ? left_high_decremented : left_high_reg;
      valid_reg         <= valid_next;
      past_end_reg      <= past_end_next;
      poison_window_reg <= poison_window_next;
      poison_read_reg   <= poison_read_next;
      at_end_reg        <= at_end_next;
    end
  end

  always @(posedge clk) begin
    if (active_reg) begin
      word0_reg  <= advance ? word1 : word0;
      word1_reg  <= advance ? word2 : word1;
      word2_reg  <= word2;
      window_reg <= window_next;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign reads_idle = !request_valid_reg && (in_flight_reg == 2'd0);

  assign m_read_valid = request_valid_reg;
  assign m_read_address = request_address_reg;
  assign m_read_beats = request_beats_reg;
  assign m_read_channel = channel_reg;

  assign bits_window = window_reg;
  assign bits_valid = valid_reg;
  assign bits_past_end = past_end_reg;
  assign bits_poison_window = poison_window_reg;
  assign bits_poison_read = poison_read_reg;
  assign bits_length_zero = length_zero_reg;
  assign bits_at_end = at_end_reg;

endmodule

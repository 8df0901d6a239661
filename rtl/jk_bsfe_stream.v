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
    input  wire [ 27:0] start_beats,
    input  wire [  3:0] start_channel,
    input  wire [ 31:0] start_count,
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
    input  wire [  5:0] bits_consume,
    // Bits consumed and remaining
    output wire [ 31:0] bit_count,
    output wire [ 34:0] remaining_bits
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

  // A ring of three words with a one-hot head at the read position, and the
  // bits of the head word consumed
  reg [31:0] slot_data_reg[0:2];
  reg [2:0] slot_window_reg;
  reg [2:0] slot_read_reg;
  reg [2:0] head_reg;
  reg [1:0] words_reg;
  reg [4:0] offset_reg;

  // 8 x L - C as a low part and a high part, whose borrow from the low
  // part is taken a cycle late
  reg [5:0] left_low_reg;
  reg [29:0] left_high_reg;
  reg left_borrow_reg;

  // Outputs
  reg [31:0] window_reg;
  reg [5:0] valid_reg;
  reg [31:0] past_end_reg;
  reg [31:0] poison_window_reg;
  reg [31:0] poison_read_reg;
  reg at_end_reg;

  // Bit count C, which takes the consume a cycle late, and 8 x L - C
  reg [5:0] consume_reg;
  reg [31:0] count_reg;
  reg [34:0] remaining_reg;

  // ===========================================================================
  // Start position
  // ===========================================================================
  // A stream starts at bit C = start_count, zero at a slice start. Reads
  // begin at the beat that holds byte C / 8, with a single beat when that is
  // the second half of its line, and words at the word that holds it.
  wire [35:0] start_left = {1'b0, start_length, 3'b000} - {4'd0, start_count};
  wire [32:0] start_word_bytes = {1'b0, start_length} - {4'd0, start_count[31:5], 2'b00};
  wire start_bytes_none = start_word_bytes[32] || (start_word_bytes[31:0] == 32'd0);
  wire [31:0] start_bytes_left = start_bytes_none ? 32'd0 : start_word_bytes[31:0];
  wire [BEAT_COUNT_W-1:0] start_beats_left = start_bytes_none ? {BEAT_COUNT_W{1'b0}} :
      start_beats - {4'd0, start_count[31:8]};
  wire [39:6] start_issue_line = start_line + {11'd0, start_count[31:9]};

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
  // Words leave by moving the head, so that the late carry of the consume
  // reaches two registers rather than every word bit
  wire append_at0 = append && (words_reg == 2'd0);
  wire append_at1 = append && (words_reg == 2'd1);
  wire append_at2 = append && (words_reg == 2'd2);

  wire [2:0] head_second = {head_reg[1:0], head_reg[2]};
  wire [2:0] head_third = {head_reg[0], head_reg[2:1]};
  wire [2:0] tail = append_at0 ? head_reg : append_at1 ? head_second : head_third;

  reg [31:0] ring0;
  reg [31:0] ring1;
  reg [31:0] ring2;
  reg [2:0] ring_window;
  reg [2:0] ring_read;
  integer slot;
  always @(*) begin
    ring0 = 32'd0;
    ring1 = 32'd0;
    ring2 = 32'd0;
    ring_window = 3'd0;
    ring_read = 3'd0;
    for (slot = 0; slot < 3; slot = slot + 1) begin
      ring0 = ring0 | ({32{head_reg[slot]}} & slot_data_reg[slot]);
      ring1 = ring1 | ({32{head_second[slot]}} & slot_data_reg[slot]);
      ring2 = ring2 | ({32{head_third[slot]}} & slot_data_reg[slot]);
      ring_window = ring_window | ({3{slot_window_reg[slot]}} &
                                   {head_third[slot], head_second[slot], head_reg[slot]});
      ring_read = ring_read | ({3{slot_read_reg[slot]}} &
                               {head_third[slot], head_second[slot], head_reg[slot]});
    end
  end

  wire [31:0] word0 = append_at0 ? new_word : ring0;
  wire [31:0] word1 = append_at1 ? new_word : ring1;
  wire [31:0] word2 = append_at2 ? new_word : ring2;
  wire [2:0] word_window = {
    append_at2 ? new_window : ring_window[2],
    append_at1 ? new_window : ring_window[1],
    append_at0 ? new_window : ring_window[0]
  };
  wire [2:0] word_read = {
    append_at2 ? new_read : ring_read[2],
    append_at1 ? new_read : ring_read[1],
    append_at0 ? new_read : ring_read[0]
  };

  // The substream from the read position, aligned by the registered offset,
  // with the poison flag of each word spread over its bits. The window after
  // any consume of up to 32 bits lies in the top 64 bits of each.
  wire [95:0] words = {word0, word1, word2};
  wire [95:0] words_window = {{32{word_window[0]}}, {32{word_window[1]}}, {32{word_window[2]}}};
  wire [95:0] words_read = {{32{word_read[0]}}, {32{word_read[1]}}, {32{word_read[2]}}};
  // The alignment is a left shift rather than an indexed part-select, whose
  // base synthesis cannot bound, so that no select reads past the vector
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall below the window
  wire [95:0] words_shifted = words << offset_reg;
  wire [95:0] words_window_shifted = words_window << offset_reg;
  wire [95:0] words_read_shifted = words_read << offset_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] aligned = words_shifted[95:32];
  wire [63:0] aligned_window = words_window_shifted[95:32];
  wire [63:0] aligned_read = words_read_shifted[95:32];

  // Bit k of the aligned bits lies at or past 8 x L when k >= 8 x L - C, and
  // the top bit of the mask stands for k = 0
  wire [63:0] end_mask = {64{1'b1}} >> left_low_reg;

  // ===========================================================================
  // Window after this cycle's consume
  // ===========================================================================
  // The late consume count only shifts bits that are ready at the start of
  // the cycle. A consume of 32 takes the low half whole, and a shift never
  // reads past its vector.
  wire [4:0] consume_low = bits_consume[4:0];
  wire consume_all = bits_consume[5];
  /* verilator lint_off UNUSEDSIGNAL */  // the window is the high half of each shift
  wire [63:0] aligned_shifted = aligned << consume_low;
  wire [63:0] window_shifted = aligned_window << consume_low;
  wire [63:0] read_shifted = aligned_read << consume_low;
  wire [63:0] end_shifted = end_mask << consume_low;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [31:0] window_next = consume_all ? aligned[31:0] : aligned_shifted[63:32];
  wire [31:0] window_poison_next = consume_all ? aligned_window[31:0] : window_shifted[63:32];
  wire [31:0] read_poison_next = consume_all ? aligned_read[31:0] : read_shifted[63:32];
  wire [31:0] end_next = consume_all ? end_mask[31:0] : end_shifted[63:32];

  // Offset and words after the consume
  wire [5:0] position = {1'b0, offset_reg} + bits_consume;
  wire advance = position[5];
  wire [4:0] offset_next = position[4:0];
  wire [1:0] words_appended = words_reg + {1'b0, append};
  wire [1:0] words_next = words_appended - {1'b0, advance};

  // A restart sets the read position inside a word before the word is
  // there, so an empty ring holds no bits whatever the offset
  wire [4:0] held_offset = (words_appended == 2'd0) ? 5'd0 : offset_reg;

  // Bits held from the read position on, at most 32 offered. The consume
  // arrives late on a net of high fan-out, so the low five bits of the count
  // after it are taken through a borrow network written out, and the high
  // bits only select among compares of the early held count.
  wire [6:0] bits_held = {words_appended, 5'd0} - {2'd0, held_offset};
  wire [4:0] held_low = bits_held[4:0];
  wire [1:0] held_high = bits_held[6:5];

  wire [4:0] borrow_generate = ~held_low & consume_low;
  wire [4:0] borrow_propagate = ~(held_low ^ consume_low);
  wire [4:0] borrow_generate_two = borrow_generate |
      (borrow_propagate & {borrow_generate[3:0], 1'b0});
  wire [4:0] borrow_propagate_two = borrow_propagate & {borrow_propagate[3:0], 1'b1};
  wire [4:0] borrow_generate_four = borrow_generate_two |
      (borrow_propagate_two & {borrow_generate_two[2:0], 2'b00});
  wire low_borrow = borrow_generate_four[4] |
      (borrow_propagate_two[4] & borrow_propagate_two[2] & borrow_generate_four[0]);
  wire [4:0] remaining_low = held_low ^ consume_low ^ {borrow_generate_four[3:0], 1'b0};

  // The high bits of the count are zero when the held high bits equal the
  // consume's high bit plus the low borrow
  wire remaining_fits = (consume_all && low_borrow) ? (held_high == 2'd2) :
      (consume_all || low_borrow) ? (held_high == 2'd1) : (held_high == 2'd0);
  wire [5:0] valid_next = remaining_fits ? {1'b0, remaining_low} : 6'd32;

  // Bits at or past 8 x L, from the remaining count 8 x L - C. A consume of
  // at most 32 bits never reaches the end from a count of 64 or more.
  // The low part less the consume, through a borrow network written out
  // for the same reason as the offered count
  wire [5:0] left_generate = ~left_low_reg & bits_consume;
  wire [5:0] left_propagate = ~(left_low_reg ^ bits_consume);
  wire [5:0] left_generate_two = left_generate | (left_propagate & {left_generate[4:0], 1'b0});
  wire [5:0] left_propagate_two = left_propagate & {left_propagate[4:0], 1'b1};
  wire [5:0] left_generate_four = left_generate_two |
      (left_propagate_two & {left_generate_two[3:0], 2'b00});
  wire left_borrow_four = left_generate_four[4] |
      (left_propagate_two[4] & left_propagate_two[2] & left_generate_four[0]);
  wire left_borrow_out = left_generate_four[5] |
      (left_propagate_two[5] & left_propagate_two[3] & left_generate_four[1]);
  wire [6:0] left_difference = {
    left_borrow_out, left_low_reg ^ bits_consume ^ {left_borrow_four, left_generate_four[3:0], 1'b0}
  };
  wire left_borrow = left_difference[6];
  wire [29:0] left_high = left_high_reg - {29'd0, left_borrow_reg};
  wire left_high_zero = (left_high == 30'd0);
  wire left_high_one = (left_high == 30'd1);
  wire left_high_negative = left_high[29];
  wire left_next_zero_high = left_borrow ? left_high_one : left_high_zero;
  wire [31:0] past_end_next = left_high_negative ? 32'hFFFF_FFFF :
      left_high_zero ? end_next : 32'd0;
  wire at_end_next = left_next_zero_high && (left_difference[5:3] == 3'd0);

  wire [31:0] poison_window_next = window_poison_next & ~past_end_next;
  wire [31:0] poison_read_next = read_poison_next & ~past_end_next;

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
      issue_line_reg       <= start_issue_line;
      issue_half_reg       <= start_count[8];
      issue_primed_reg     <= 1'b0;
      issue_beats_left_reg <= start_beats_left;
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
      bytes_left_next = start_bytes_left;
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
      read_word_reg  <= start ? start_count[7:5] : 3'd0;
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
      head_reg          <= 3'b001;
      left_low_reg      <= 6'd0;
      left_high_reg     <= 30'd0;
      left_borrow_reg   <= 1'b0;
      valid_reg         <= 6'd0;
      past_end_reg      <= 32'd0;
      poison_window_reg <= 32'd0;
      poison_read_reg   <= 32'd0;
      at_end_reg        <= 1'b0;
    end else if (start || clear) begin
      words_reg         <= 2'd0;
      offset_reg        <= start ? start_count[4:0] : 5'd0;
      head_reg          <= 3'b001;
      left_low_reg      <= start ? start_left[5:0] : 6'd0;
      left_high_reg     <= start ? start_left[35:6] : 30'd0;
      left_borrow_reg   <= 1'b0;
      valid_reg         <= 6'd0;
      past_end_reg      <= 32'd0;
      poison_window_reg <= 32'd0;
      poison_read_reg   <= 32'd0;
      at_end_reg        <= start && (start_left[35:3] == 33'd0);
    end else if (active_reg) begin
      words_reg         <= words_next;
      offset_reg        <= offset_next;
      head_reg          <= advance ? head_second : head_reg;
      left_low_reg      <= left_difference[5:0];
      left_high_reg     <= left_high;
      left_borrow_reg   <= left_borrow;
      valid_reg         <= valid_next;
      past_end_reg      <= past_end_next;
      poison_window_reg <= poison_window_next;
      poison_read_reg   <= poison_read_next;
      at_end_reg        <= at_end_next;
    end
  end

  always @(posedge clk) begin
    if (active_reg) begin
      window_reg <= window_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_window_reg <= 3'd0;
      slot_read_reg   <= 3'd0;
    end else if (start || clear) begin
      slot_window_reg <= 3'd0;
      slot_read_reg   <= 3'd0;
    end else if (append) begin
      slot_window_reg <= (slot_window_reg & ~tail) | ({3{new_window}} & tail);
      slot_read_reg   <= (slot_read_reg & ~tail) | ({3{new_read}} & tail);
    end
  end

  integer slot_index;
  always @(posedge clk) begin
    for (slot_index = 0; slot_index < 3; slot_index = slot_index + 1) begin
      if (append && tail[slot_index]) begin
        slot_data_reg[slot_index] <= new_word;
      end
    end
  end

  // ===========================================================================
  // Bit count and remaining bits
  // ===========================================================================
  // The consume is registered before the 32-bit add, because it arrives late
  // from the decoder. Bits past 8 x L count as none remaining.
  always @(posedge clk) begin
    if (!rst_n) begin
      consume_reg   <= 6'd0;
      count_reg     <= 32'd0;
      remaining_reg <= 35'd0;
    end else begin
      consume_reg   <= (start || clear || !active_reg) ? 6'd0 : bits_consume;
      remaining_reg <= left_high_negative ? 35'd0 : {left_high[28:0], left_low_reg};
      if (start) begin
        count_reg <= start_count;
      end else if (clear) begin
        count_reg <= 32'd0;
      end else begin
        count_reg <= count_reg + {26'd0, consume_reg};
      end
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

  assign bit_count = count_reg;
  assign remaining_bits = remaining_reg;

endmodule

// =============================================================================
// jk_rec.v
// Record lanes, slice regions and completion writer
// =============================================================================

`include "jk_defs.vh"

module jk_rec #(
    parameter NUM_ENGINES  = 8,
    /* verilator lint_off UNUSEDPARAM */  // ring table always has sixteen entries
    parameter NUM_CHANNELS = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // Slice regions from the scheduler
    input wire [              NUM_ENGINES-1:0] region_valid,
    input wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel,
    /* verilator lint_off UNUSEDSIGNAL */  // regions start on 64-byte ring indices
    input wire [           NUM_ENGINES*32-1:0] region_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           NUM_ENGINES*32-1:0] region_bytes,

    // Output rings
    input wire [`JK_MAX_CHANNELS*`JK_ADDR_W-1:0] ring_base,
    input wire [         `JK_MAX_CHANNELS*5-1:0] ring_size_log2,

    // Record lanes from the slice engines
    input  wire [               NUM_ENGINES-1:0] s_lane_valid,
    output wire [               NUM_ENGINES-1:0] s_lane_ready,
    input  wire [  NUM_ENGINES*`JK_RECORD_W-1:0] s_lane_data,
    input  wire [               NUM_ENGINES-1:0] s_lane_end,
    input  wire [               NUM_ENGINES-1:0] s_lane_save,
    input  wire [NUM_ENGINES*(`JK_ADDR_W-3)-1:0] s_lane_address,
    input  wire [               NUM_ENGINES-1:0] s_lane_seek,
    output wire [               NUM_ENGINES-1:0] lane_done,
    output wire [               NUM_ENGINES-1:0] lane_failed,

    // Completion entries
    input  wire                              completion_valid,
    output wire                              completion_ready,
    input  wire [         `JK_CHANNEL_W-1:0] completion_channel,
    /* verilator lint_off UNUSEDSIGNAL */  // entries start on 64-byte ring indices
    input  wire [                      31:0] completion_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`JK_COMPLETION_BYTES*8-1:0] completion_data,
    output wire                              completion_done,
    output wire                              completion_failed,

    // Write lanes to the memory interface, completions on lane NUM_ENGINES
    output wire [              (NUM_ENGINES+1)-1:0] m_write_valid,
    input  wire [              (NUM_ENGINES+1)-1:0] m_write_ready,
    output wire [   (NUM_ENGINES+1)*`JK_ADDR_W-1:0] m_write_address,
    output wire [ (NUM_ENGINES+1)*`JK_RECORD_W-1:0] m_write_data,
    output wire [(NUM_ENGINES+1)*`JK_CHANNEL_W-1:0] m_write_channel,
    output wire [              (NUM_ENGINES+1)-1:0] m_write_flush,
    input  wire [              (NUM_ENGINES+1)-1:0] write_lane_idle,
    input  wire [              (NUM_ENGINES+1)-1:0] write_lane_failed,
    output wire [              (NUM_ENGINES+1)-1:0] write_lane_clear,

    // Answers to completion lines, in the order the lines were written
    input wire line_answer_valid,
    input wire line_answer_error
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam ADDRESS_W = `JK_ADDR_W;
  localparam RECORD_W = `JK_RECORD_W;
  localparam RECORD_BYTES = RECORD_W / 8;
  localparam WORD_OFFSET_W = 3;
  localparam WORD_ADDRESS_W = ADDRESS_W - WORD_OFFSET_W;
  localparam LINE_OFFSET_W = 6;
  localparam LINE_ADDRESS_W = ADDRESS_W - LINE_OFFSET_W;
  localparam ENTRY_WORDS = `JK_COMPLETION_BYTES / RECORD_BYTES;
  localparam ENTRY_WORD_W = $clog2(ENTRY_WORDS);
  localparam SIZE_LOG2_W = 5;
  localparam POSITION_W = 32 - WORD_OFFSET_W;
  localparam ENTRY_POSITION_W = 32 - LINE_OFFSET_W;
  localparam LOW_W = 18;
  localparam ENTRY_LOW_W = 17;
  localparam [SIZE_LOG2_W-1:0] WORD_OFFSET_LOG2 = 3;
  localparam [SIZE_LOG2_W-1:0] LINE_OFFSET_LOG2 = 6;

  localparam [31:0] RECORD_STEP = RECORD_BYTES;
  localparam [31:0] LAST_ENTRY_WORD_VALUE = ENTRY_WORDS - 1;
  localparam [ENTRY_WORD_W-1:0] LAST_ENTRY_WORD = LAST_ENTRY_WORD_VALUE[ENTRY_WORD_W-1:0];

  // ---------------------------------------------------------------------------
  // Record lanes
  // ---------------------------------------------------------------------------
  // Each lane keeps its last word back until the next one arrives or the
  // lane ends, so that the final write of the lane carries the flush.
  // Record addresses advance by one word and return to the ring base at the
  // ring end; the base-plus-position add is made once at the region start,
  // in two halves over two cycles, during which the lane is not ready.
  // A save word carries its own address and leaves the record position
  // alone. A seek moves the position and the bytes left of the region by the
  // committed count in the cycle after it, then makes the address add again.
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : g_lane
      reg [`JK_CHANNEL_W-1:0] channel_reg;
      reg [WORD_ADDRESS_W-1:0] base_reg;
      reg [POSITION_W-1:0] last_position_reg;
      reg [POSITION_W-1:0] position_reg;
      reg [WORD_ADDRESS_W-1:0] address_reg;
      reg [31:0] remaining_reg;
      reg start_low_reg;
      reg start_high_reg;
      reg seek_reg;
      reg [POSITION_W-1:0] seek_words_reg;
      reg carry_reg;
      reg end_reg;
      reg done_reg;

      // Two-entry queue, entry 0 the older
      reg [1:0] count_reg;
      reg [WORD_ADDRESS_W-1:0] address0_reg;
      reg [RECORD_W-1:0] data0_reg;
      reg [WORD_ADDRESS_W-1:0] address1_reg;
      reg [RECORD_W-1:0] data1_reg;

      wire [`JK_CHANNEL_W-1:0] start_channel = region_channel[e*`JK_CHANNEL_W+:`JK_CHANNEL_W];
      wire [SIZE_LOG2_W-1:0] start_size_log2 =
          ring_size_log2[start_channel*SIZE_LOG2_W+:SIZE_LOG2_W];
      wire [POSITION_W-1:0] start_position_mask =
          ~({POSITION_W{1'b1}} << (start_size_log2 - WORD_OFFSET_LOG2));
      wire [POSITION_W-1:0] start_position =
          region_offset[e*32+WORD_OFFSET_W+:POSITION_W] & start_position_mask;

      wire starting = start_low_reg || start_high_reg || seek_reg;
      wire forward = (count_reg == 2'd2) || ((count_reg != 2'd0) && end_reg);
      wire fire = forward && m_write_ready[e];
      wire accept = s_lane_valid[e] && s_lane_ready[e];
      wire seek = accept && s_lane_seek[e];
      wire save = accept && !s_lane_seek[e] && s_lane_save[e];

      // Records past the region are dropped, which the slice engine never
      // lets happen
      wire record = accept && !s_lane_seek[e] && !s_lane_save[e] && (remaining_reg != 32'd0);
      wire store = record || save;
      wire ring_end = position_reg == last_position_reg;
      wire [WORD_ADDRESS_W-1:0] store_address =
          save ? s_lane_address[e*WORD_ADDRESS_W+:WORD_ADDRESS_W] : address_reg;

      // Seek: the position wraps in the ring, the bytes left stop at zero
      wire [POSITION_W-1:0] seek_position = (position_reg + seek_words_reg) & last_position_reg;
      wire [32:0] seek_remaining =
          {1'b0, remaining_reg} - {1'b0, seek_words_reg, {WORD_OFFSET_W{1'b0}}};
      wire [1:0] count_after_fire = count_reg - {1'b0, fire};

      wire [LOW_W:0] low_sum = {1'b0, base_reg[0+:LOW_W]} + {1'b0, position_reg[0+:LOW_W]};
      wire [WORD_ADDRESS_W-LOW_W-1:0] high_sum =
          base_reg[WORD_ADDRESS_W-1:LOW_W] +
          {{(WORD_ADDRESS_W - POSITION_W) {1'b0}}, position_reg[POSITION_W-1:LOW_W]} +
          {{(WORD_ADDRESS_W - LOW_W - 1) {1'b0}}, carry_reg};

      assign s_lane_ready[e] = !starting && ((count_reg != 2'd2) || m_write_ready[e]);

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg      <= 2'd0;
          start_low_reg  <= 1'b0;
          start_high_reg <= 1'b0;
          seek_reg       <= 1'b0;
          end_reg        <= 1'b0;
          done_reg       <= 1'b0;
        end else begin
          count_reg      <= count_after_fire + {1'b0, store};
          seek_reg       <= seek;
          start_low_reg  <= region_valid[e] || seek_reg;
          start_high_reg <= start_low_reg;
          if (region_valid[e]) begin
            end_reg  <= 1'b0;
            done_reg <= 1'b0;
          end else begin
            if (s_lane_end[e]) begin
              end_reg <= 1'b1;
            end
            if (end_reg && (count_reg == 2'd0) && write_lane_idle[e]) begin
              done_reg <= 1'b1;
            end
          end
        end
      end

      // Region start and record positions
      always @(posedge clk) begin
        if (!rst_n) begin
          channel_reg       <= {`JK_CHANNEL_W{1'b0}};
          last_position_reg <= {POSITION_W{1'b0}};
          position_reg      <= {POSITION_W{1'b0}};
          remaining_reg     <= 32'd0;
        end else if (region_valid[e]) begin
          channel_reg       <= start_channel;
          last_position_reg <= start_position_mask;
          position_reg      <= start_position;
          remaining_reg     <= region_bytes[e*32+:32];
        end else if (seek_reg) begin
          position_reg  <= seek_position;
          remaining_reg <= seek_remaining[32] ? 32'd0 : seek_remaining[31:0];
        end else if (record) begin
          position_reg  <= ring_end ? {POSITION_W{1'b0}} : position_reg + 1'b1;
          remaining_reg <= remaining_reg - RECORD_STEP;
        end
      end

      always @(posedge clk) begin
        if (seek) begin
          seek_words_reg <= s_lane_data[e*RECORD_W+WORD_OFFSET_W+:POSITION_W];
        end
      end

      always @(posedge clk) begin
        if (region_valid[e]) begin
          base_reg <= ring_base[start_channel*ADDRESS_W+WORD_OFFSET_W+:WORD_ADDRESS_W];
        end

        if (start_low_reg) begin
          address_reg[0+:LOW_W] <= low_sum[LOW_W-1:0];
          carry_reg             <= low_sum[LOW_W];
        end else if (start_high_reg) begin
          address_reg[WORD_ADDRESS_W-1:LOW_W] <= high_sum;
        end else if (record) begin
          address_reg <= ring_end ? base_reg : address_reg + 1'b1;
        end
      end

      // Queue
      always @(posedge clk) begin
        if (store && (count_after_fire == 2'd0)) begin
          address0_reg <= store_address;
          data0_reg    <= s_lane_data[e*RECORD_W+:RECORD_W];
        end else if (fire) begin
          address0_reg <= address1_reg;
          data0_reg    <= data1_reg;
        end
        if (store && (count_after_fire == 2'd1)) begin
          address1_reg <= store_address;
          data1_reg    <= s_lane_data[e*RECORD_W+:RECORD_W];
        end
      end

      assign m_write_valid[e] = forward;
      assign m_write_address[e*ADDRESS_W+:ADDRESS_W] = {address0_reg, {WORD_OFFSET_W{1'b0}}};
      assign m_write_data[e*RECORD_W+:RECORD_W] = data0_reg;
      assign m_write_channel[e*`JK_CHANNEL_W+:`JK_CHANNEL_W] = channel_reg;
      assign m_write_flush[e] = (count_reg == 2'd1) && end_reg;
      assign write_lane_clear[e] = region_valid[e];
      assign lane_done[e] = done_reg;
      assign lane_failed[e] = write_lane_failed[e];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Completion writer
  // ---------------------------------------------------------------------------
  // The entry on offer has its line address formed before it is taken, while
  // the entry before it is still being sent. Entries are answered in the
  // order they were taken, so the writer only counts the lines in flight.
  localparam OUTSTANDING_W = $clog2(`JK_COMPLETION_OUTSTANDING + 1);
  localparam [31:0] OUTSTANDING_VALUE = `JK_COMPLETION_OUTSTANDING;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_LIMIT = OUTSTANDING_VALUE[OUTSTANDING_W-1:0];

  localparam [1:0] ADDRESS_EMPTY = 2'd0;
  localparam [1:0] ADDRESS_LOW = 2'd1;
  localparam [1:0] ADDRESS_HIGH = 2'd2;
  localparam [1:0] ADDRESS_READY = 2'd3;

  // Address stage
  reg [1:0] address_state_reg;
  reg [`JK_CHANNEL_W-1:0] entry_channel_reg;
  reg [ENTRY_POSITION_W-1:0] entry_position_reg;
  reg [LINE_ADDRESS_W-1:0] entry_line_reg;
  reg entry_carry_reg;

  // Send stage
  reg send_valid_reg;
  reg [ENTRY_WORD_W-1:0] send_word_reg;
  reg [LINE_ADDRESS_W-1:0] send_line_reg;
  reg [`JK_CHANNEL_W-1:0] send_channel_reg;
  reg [`JK_COMPLETION_BYTES*8-1:0] send_data_reg;

  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg answer_done_reg;
  reg answer_failed_reg;

  // The address is added from registered values in two halves, to keep the
  // ring table and the carry chain off the input ports
  wire [SIZE_LOG2_W-1:0] entry_size_log2 =
      ring_size_log2[entry_channel_reg*SIZE_LOG2_W+:SIZE_LOG2_W];
  wire [ENTRY_POSITION_W-1:0] entry_position_mask =
      ~({ENTRY_POSITION_W{1'b1}} << (entry_size_log2 - LINE_OFFSET_LOG2));
  wire [ENTRY_POSITION_W-1:0] entry_position = entry_position_reg & entry_position_mask;
  wire [LINE_ADDRESS_W-1:0] entry_base =
      ring_base[entry_channel_reg*ADDRESS_W+LINE_OFFSET_W+:LINE_ADDRESS_W];
  wire [ENTRY_LOW_W:0] entry_low_sum =
      {1'b0, entry_base[0+:ENTRY_LOW_W]} + {1'b0, entry_position[0+:ENTRY_LOW_W]};
  wire [LINE_ADDRESS_W-ENTRY_LOW_W-1:0] entry_high_sum =
      entry_base[LINE_ADDRESS_W-1:ENTRY_LOW_W] +
      {{(LINE_ADDRESS_W - ENTRY_POSITION_W) {1'b0}},
       entry_position[ENTRY_POSITION_W-1:ENTRY_LOW_W]} +
      {{(LINE_ADDRESS_W - ENTRY_LOW_W - 1) {1'b0}}, entry_carry_reg};

  // An offered entry stays on offer until it is taken, so its address can be
  // formed from the port before the handshake
  wire entry_capture = completion_valid && (address_state_reg == ADDRESS_EMPTY);
  wire entry_accept = completion_valid && completion_ready;
  wire send_fire = send_valid_reg && m_write_ready[NUM_ENGINES];
  wire send_last = send_word_reg == LAST_ENTRY_WORD;

  // Address stage
  always @(posedge clk) begin
    if (!rst_n) begin
      address_state_reg <= ADDRESS_EMPTY;
    end else begin
      case (address_state_reg)
        ADDRESS_EMPTY: begin
          if (entry_capture) begin
            address_state_reg <= ADDRESS_LOW;
          end
        end
        ADDRESS_LOW: begin
          address_state_reg <= ADDRESS_HIGH;
        end
        ADDRESS_HIGH: begin
          address_state_reg <= ADDRESS_READY;
        end
        default: begin
          if (entry_accept) begin
            address_state_reg <= ADDRESS_EMPTY;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (entry_capture) begin
      entry_channel_reg  <= completion_channel;
      entry_position_reg <= completion_offset[31:LINE_OFFSET_W];
    end
    if (address_state_reg == ADDRESS_LOW) begin
      entry_line_reg[0+:ENTRY_LOW_W] <= entry_low_sum[ENTRY_LOW_W-1:0];
      entry_carry_reg                <= entry_low_sum[ENTRY_LOW_W];
    end
    if (address_state_reg == ADDRESS_HIGH) begin
      entry_line_reg[LINE_ADDRESS_W-1:ENTRY_LOW_W] <= entry_high_sum;
    end
  end

  // Send stage
  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid_reg <= 1'b0;
      send_word_reg  <= {ENTRY_WORD_W{1'b0}};
    end else if (entry_accept) begin
      send_valid_reg <= 1'b1;
      send_word_reg  <= {ENTRY_WORD_W{1'b0}};
    end else if (send_fire) begin
      send_word_reg <= send_word_reg + 1'b1;
      if (send_last) begin
        send_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (entry_accept) begin
      send_line_reg    <= entry_line_reg;
      send_channel_reg <= entry_channel_reg;
      send_data_reg    <= completion_data;
    end
  end

  // Lines in flight and their answers
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg   <= {OUTSTANDING_W{1'b0}};
      answer_done_reg   <= 1'b0;
      answer_failed_reg <= 1'b0;
    end else begin
      case ({
        entry_accept, line_answer_valid
      })
        2'b10:   outstanding_reg <= outstanding_reg + 1'b1;
        2'b01:   outstanding_reg <= outstanding_reg - 1'b1;
        default: outstanding_reg <= outstanding_reg;
      endcase
      answer_done_reg <= line_answer_valid;
      if (line_answer_valid) begin
        answer_failed_reg <= line_answer_error;
      end
    end
  end

  assign completion_ready = (address_state_reg == ADDRESS_READY) && !send_valid_reg &&
      (outstanding_reg != OUTSTANDING_LIMIT);
  assign completion_done = answer_done_reg;
  assign completion_failed = answer_failed_reg;

  assign m_write_valid[NUM_ENGINES] = send_valid_reg;
  assign m_write_address[NUM_ENGINES*ADDRESS_W+:ADDRESS_W] = {
    send_line_reg, send_word_reg, {WORD_OFFSET_W{1'b0}}
  };
  assign m_write_data[NUM_ENGINES*RECORD_W+:RECORD_W] =
      send_data_reg[send_word_reg*RECORD_W+:RECORD_W];
  assign m_write_channel[NUM_ENGINES*`JK_CHANNEL_W+:`JK_CHANNEL_W] = send_channel_reg;
  assign m_write_flush[NUM_ENGINES] = send_last;
  assign write_lane_clear[NUM_ENGINES] = entry_accept;

  // The completion lane's idle and failed flags are replaced by the answers
  wire unused_completion_lane = &{
    1'b0, write_lane_idle[NUM_ENGINES], write_lane_failed[NUM_ENGINES]
  };

endmodule

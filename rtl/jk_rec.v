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
    input  wire [             NUM_ENGINES-1:0] s_lane_valid,
    output wire [             NUM_ENGINES-1:0] s_lane_ready,
    input  wire [NUM_ENGINES*`JK_RECORD_W-1:0] s_lane_data,
    input  wire [             NUM_ENGINES-1:0] s_lane_end,
    output wire [             NUM_ENGINES-1:0] lane_done,
    output wire [             NUM_ENGINES-1:0] lane_failed,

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

    // Write lanes to the memory interface, completions on lane NE
    output wire [              (NUM_ENGINES+1)-1:0] m_write_valid,
    input  wire [              (NUM_ENGINES+1)-1:0] m_write_ready,
    output wire [   (NUM_ENGINES+1)*`JK_ADDR_W-1:0] m_write_address,
    output wire [ (NUM_ENGINES+1)*`JK_RECORD_W-1:0] m_write_data,
    output wire [(NUM_ENGINES+1)*`JK_CHANNEL_W-1:0] m_write_channel,
    output wire [              (NUM_ENGINES+1)-1:0] m_write_flush,
    input  wire [              (NUM_ENGINES+1)-1:0] write_lane_idle,
    input  wire [              (NUM_ENGINES+1)-1:0] write_lane_failed,
    output wire [              (NUM_ENGINES+1)-1:0] write_lane_clear
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam NE = NUM_ENGINES;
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

  // ===========================================================================
  // Record lanes
  // ===========================================================================
  // Each lane keeps its last record back until the next one arrives or the
  // slice ends, so that the final write of the slice carries the flush.
  // Record addresses advance by one word and return to the ring base at the
  // ring end; the base-plus-position add is made once at the region start,
  // in two halves over two cycles, during which the lane is not ready.
  genvar e;
  generate
    for (e = 0; e < NE; e = e + 1) begin : g_lane
      reg [`JK_CHANNEL_W-1:0] channel_reg;
      reg [WORD_ADDRESS_W-1:0] base_reg;
      reg [POSITION_W-1:0] last_position_reg;
      reg [POSITION_W-1:0] position_reg;
      reg [WORD_ADDRESS_W-1:0] address_reg;
      reg [31:0] remaining_reg;
      reg start_low_reg;
      reg start_high_reg;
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

      wire starting = start_low_reg || start_high_reg;
      wire forward = (count_reg == 2'd2) || ((count_reg != 2'd0) && end_reg);
      wire fire = forward && m_write_ready[e];
      wire accept = s_lane_valid[e] && s_lane_ready[e];

      // Records past the region are dropped, which the slice engine never
      // lets happen
      wire store = accept && (remaining_reg != 32'd0);
      wire ring_end = position_reg == last_position_reg;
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
          end_reg        <= 1'b0;
          done_reg       <= 1'b0;
        end else begin
          count_reg      <= count_after_fire + {1'b0, store};
          start_low_reg  <= region_valid[e];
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
        end else if (store) begin
          position_reg  <= ring_end ? {POSITION_W{1'b0}} : position_reg + 1'b1;
          remaining_reg <= remaining_reg - RECORD_STEP;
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
        end else if (store) begin
          address_reg <= ring_end ? base_reg : address_reg + 1'b1;
        end
      end

      // Queue
      always @(posedge clk) begin
        if (store && (count_after_fire == 2'd0)) begin
          address0_reg <= address_reg;
          data0_reg    <= s_lane_data[e*RECORD_W+:RECORD_W];
        end else if (fire) begin
          address0_reg <= address1_reg;
          data0_reg    <= data1_reg;
        end
        if (store && (count_after_fire == 2'd1)) begin
          address1_reg <= address_reg;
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

  // ===========================================================================
  // Completion writer
  // ===========================================================================
  localparam [2:0] ENTRY_IDLE = 3'd0;
  localparam [2:0] ENTRY_LOW = 3'd1;
  localparam [2:0] ENTRY_HIGH = 3'd2;
  localparam [2:0] ENTRY_SEND = 3'd3;
  localparam [2:0] ENTRY_WAIT = 3'd4;

  reg [2:0] entry_state_reg;
  reg [ENTRY_WORD_W-1:0] entry_word_reg;
  reg [LINE_ADDRESS_W-1:0] entry_line_reg;
  reg entry_carry_reg;
  reg [`JK_CHANNEL_W-1:0] entry_channel_reg;
  reg [ENTRY_POSITION_W-1:0] entry_position_reg;
  reg [`JK_COMPLETION_BYTES*8-1:0] entry_data_reg;
  reg entry_done_reg;
  reg entry_failed_reg;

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

  wire entry_accept = completion_valid && (entry_state_reg == ENTRY_IDLE);
  wire entry_send = entry_state_reg == ENTRY_SEND;
  wire entry_fire = entry_send && m_write_ready[NE];
  wire entry_answer = (entry_state_reg == ENTRY_WAIT) && write_lane_idle[NE];

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_state_reg <= ENTRY_IDLE;
      entry_word_reg  <= {ENTRY_WORD_W{1'b0}};
      entry_done_reg  <= 1'b0;
    end else begin
      entry_done_reg <= entry_answer;
      case (entry_state_reg)
        ENTRY_IDLE: begin
          if (entry_accept) begin
            entry_state_reg <= ENTRY_LOW;
            entry_word_reg  <= {ENTRY_WORD_W{1'b0}};
          end
        end
        ENTRY_LOW: begin
          entry_state_reg <= ENTRY_HIGH;
        end
        ENTRY_HIGH: begin
          entry_state_reg <= ENTRY_SEND;
        end
        ENTRY_SEND: begin
          if (entry_fire) begin
            entry_word_reg <= entry_word_reg + 1'b1;
            if (entry_word_reg == LAST_ENTRY_WORD) begin
              entry_state_reg <= ENTRY_WAIT;
            end
          end
        end
        default: begin
          // The lane is busy from the cycle after the last write was taken
          if (entry_answer) begin
            entry_state_reg <= ENTRY_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (entry_accept) begin
      entry_channel_reg  <= completion_channel;
      entry_position_reg <= completion_offset[31:LINE_OFFSET_W];
      entry_data_reg     <= completion_data;
    end
    if (entry_state_reg == ENTRY_LOW) begin
      entry_line_reg[0+:ENTRY_LOW_W] <= entry_low_sum[ENTRY_LOW_W-1:0];
      entry_carry_reg                <= entry_low_sum[ENTRY_LOW_W];
    end
    if (entry_state_reg == ENTRY_HIGH) begin
      entry_line_reg[LINE_ADDRESS_W-1:ENTRY_LOW_W] <= entry_high_sum;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_failed_reg <= 1'b0;
    end else if (entry_answer) begin
      entry_failed_reg <= write_lane_failed[NE];
    end
  end

  assign completion_ready = entry_state_reg == ENTRY_IDLE;
  assign completion_done = entry_done_reg;
  assign completion_failed = entry_failed_reg;

  assign m_write_valid[NE] = entry_send;
  assign m_write_address[NE*ADDRESS_W+:ADDRESS_W] = {
    entry_line_reg, entry_word_reg, {WORD_OFFSET_W{1'b0}}
  };
  assign m_write_data[NE*RECORD_W+:RECORD_W] = entry_data_reg[entry_word_reg*RECORD_W+:RECORD_W];
  assign m_write_channel[NE*`JK_CHANNEL_W+:`JK_CHANNEL_W] = entry_channel_reg;
  assign m_write_flush[NE] = entry_word_reg == LAST_ENTRY_WORD;
  assign write_lane_clear[NE] = entry_accept;

endmodule

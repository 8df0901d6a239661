// =============================================================================
// jk_memif_write.v
// Write lanes, line combining and write issue
// =============================================================================

`include "jk_defs.vh"

module jk_memif_write #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Write lanes: records of engine e on lane e, completions on lane NE
    input  wire [              (NUM_ENGINES+1)-1:0] write_valid,
    output wire [              (NUM_ENGINES+1)-1:0] write_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits below an 8-byte word are zero
    input  wire [   (NUM_ENGINES+1)*`JK_ADDR_W-1:0] write_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ (NUM_ENGINES+1)*`JK_RECORD_W-1:0] write_data,
    input  wire [(NUM_ENGINES+1)*`JK_CHANNEL_W-1:0] write_channel,
    input  wire [              (NUM_ENGINES+1)-1:0] write_flush,
    output wire [              (NUM_ENGINES+1)-1:0] lane_idle,
    output wire [              (NUM_ENGINES+1)-1:0] lane_failed,
    input  wire [              (NUM_ENGINES+1)-1:0] lane_clear,

    // One answer per completion line, in the order the lines were taken
    output wire completion_answer_valid,
    output wire completion_answer_error,

    // Channel windows
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_limit,

    // AXI4 write address, data and response
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [    `JK_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `JK_ADDR_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire [                 2:0] m_axi_awsize,
    output wire [                 1:0] m_axi_awburst,
    output wire [                 3:0] m_axi_awcache,
    output wire [                 2:0] m_axi_awprot,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    output wire [  `JK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`JK_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    input  wire [    `JK_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam LANES = NUM_ENGINES + 1;
  localparam ID_W = `JK_AXI_ID_W;
  localparam WORD_W = `JK_RECORD_W;
  localparam WORDS = `JK_LINE_BYTES * 8 / WORD_W;
  localparam WORD_INDEX_W = $clog2(WORDS);
  localparam HALF_WORDS = WORDS / 2;
  localparam LINE_W = WORDS * WORD_W;
  localparam DATA_W = `JK_AXI_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam WORD_OFFSET_W = 3;
  localparam LINE_OFFSET_W = 6;
  localparam HALF_OFFSET = 5;
  localparam WORD_ADDRESS_W = `JK_ADDR_W - WORD_OFFSET_W;
  localparam LINE_ADDRESS_W = `JK_ADDR_W - LINE_OFFSET_W;
  localparam GRANULE_W = `JK_ADDR_W - 12;

  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam ENTRY_W = ID_W + LINE_ADDRESS_W + WORDS + 1 + LINE_W;

  localparam OUTSTANDING_W = 6;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = {OUTSTANDING_W{1'b1}};

  localparam [1:0] RESP_ERROR_BIT = 2'b10;
  localparam [31:0] LAST_WORD_VALUE = WORDS - 1;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_VALUE[WORD_INDEX_W-1:0];
  localparam [WORDS-1:0] WORD_ONE = 1;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  wire [       LANES-1:0] push_grant;
  wire [       LANES-1:0] line_closed;
  wire [ENTRY_W-ID_W-2:0] lane_entry   [0:LANES-1];
  wire [       LANES-1:0] lane_empty;
  wire [       LANES-1:0] lane_refused;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      // Input register
      reg in_valid_reg;
      reg [WORD_ADDRESS_W-1:0] in_address_reg;
      reg [WORD_W-1:0] in_data_reg;
      reg [`JK_CHANNEL_W-1:0] in_channel_reg;
      reg in_flush_reg;

      // Line being combined
      reg line_open_reg;
      reg line_closed_reg;
      reg [LINE_ADDRESS_W-1:0] line_address_reg;
      reg [`JK_CHANNEL_W-1:0] line_channel_reg;
      reg [WORDS-1:0] line_mask_reg;
      reg [WORD_INDEX_W-1:0] line_next_reg;
      reg [LINE_W-1:0] line_data_reg;

      wire [WORD_INDEX_W-1:0] in_word = in_address_reg[WORD_INDEX_W-1:0];
      wire in_line_match = in_address_reg[WORD_ADDRESS_W-1:WORD_INDEX_W] == line_address_reg;
      wire in_consecutive = line_open_reg && !line_closed_reg && in_line_match &&
          (in_word == line_next_reg) && (in_channel_reg == line_channel_reg);

      // A granted line leaves the buffer this cycle
      wire buffer_free = !line_open_reg || push_grant[l];
      wire in_take = in_valid_reg && (buffer_free || in_consecutive);
      wire in_break = in_valid_reg && line_open_reg && !line_closed_reg && !in_consecutive;
      wire in_closes = (in_word == LAST_WORD) || in_flush_reg;
      wire accept = write_valid[l] && write_ready[l];

      assign write_ready[l] = !in_valid_reg || in_take;

      always @(posedge clk) begin
        if (!rst_n) begin
          in_valid_reg    <= 1'b0;
          line_open_reg   <= 1'b0;
          line_closed_reg <= 1'b0;
        end else begin
          if (accept) begin
            in_valid_reg <= 1'b1;
          end else if (in_take) begin
            in_valid_reg <= 1'b0;
          end

          if (in_take) begin
            line_open_reg   <= 1'b1;
            line_closed_reg <= in_closes;
          end else if (push_grant[l]) begin
            line_open_reg   <= 1'b0;
            line_closed_reg <= 1'b0;
          end else if (in_break) begin
            line_closed_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          in_flush_reg  <= 1'b0;
          line_next_reg <= {WORD_INDEX_W{1'b0}};
          line_mask_reg <= {WORDS{1'b0}};
        end else begin
          if (accept) begin
            in_flush_reg <= write_flush[l];
          end
          if (in_take) begin
            line_next_reg <= in_word + 1'b1;
            if (buffer_free) begin
              line_mask_reg <= WORD_ONE << in_word;
            end else begin
              line_mask_reg <= line_mask_reg | (WORD_ONE << in_word);
            end
          end
        end
      end

      always @(posedge clk) begin
        if (accept) begin
          in_address_reg <= write_address[l*`JK_ADDR_W+WORD_OFFSET_W+:WORD_ADDRESS_W];
          in_data_reg    <= write_data[l*WORD_W+:WORD_W];
          in_channel_reg <= write_channel[l*`JK_CHANNEL_W+:`JK_CHANNEL_W];
        end
        if (in_take) begin
          line_data_reg[in_word*WORD_W+:WORD_W] <= in_data_reg;
          if (buffer_free) begin
            line_address_reg <= in_address_reg[WORD_ADDRESS_W-1:WORD_INDEX_W];
            line_channel_reg <= in_channel_reg;
          end
        end
      end

      // Window check of the line, in parallel with the arbitration
      wire [GRANULE_W-1:0] line_granule = line_address_reg[LINE_ADDRESS_W-1-:GRANULE_W];
      wire [GRANULE_W-1:0] line_window_base = window_base[line_channel_reg*GRANULE_W+:GRANULE_W];
      wire [GRANULE_W-1:0] line_window_limit = window_limit[line_channel_reg*GRANULE_W+:GRANULE_W];
      wire line_channel_ok;
      if (NUM_CHANNELS < `JK_MAX_CHANNELS) begin : g_channel_check
        localparam [31:0] LAST_CHANNEL_VALUE = NUM_CHANNELS - 1;
        localparam [`JK_CHANNEL_W-1:0] LAST_CHANNEL = LAST_CHANNEL_VALUE[`JK_CHANNEL_W-1:0];
        assign line_channel_ok = line_channel_reg <= LAST_CHANNEL;
      end else begin : g_channel_all
        assign line_channel_ok = 1'b1;
      end
      assign lane_refused[l] = !line_channel_ok || (line_granule < line_window_base) ||
          (line_granule > line_window_limit);

      assign line_closed[l] = line_closed_reg;
      assign lane_entry[l] = {line_address_reg, line_mask_reg, line_data_reg};
      assign lane_empty[l] = !in_valid_reg && !line_open_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Line queue
  // ---------------------------------------------------------------------------
  reg [LANES-1:0] push_mask_reg;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire queue_room = queue_count != QUEUE_FULL;

  // The completion lane pushes a line only while its answer queues have room
  wire completion_lines_full;
  wire [LANES-1:0] line_pushable = line_closed & ~({completion_lines_full, {NUM_ENGINES{1'b0}}});
  wire [LANES-1:0] push_masked = line_pushable & push_mask_reg;
  wire [LANES-1:0] push_pick = (|push_masked) ? (push_masked & (~push_masked + 1'b1)) :
      (line_pushable & (~line_pushable + 1'b1));
  wire push_valid = queue_room && (|line_pushable);

  assign push_grant = push_pick & {LANES{queue_room}};

  always @(posedge clk) begin
    if (!rst_n) begin
      push_mask_reg <= {LANES{1'b0}};
    end else if (push_valid) begin
      push_mask_reg <= ~(push_pick | (push_pick - 1'b1));
    end
  end

  // Granted line
  reg [ENTRY_W-ID_W-2:0] push_entry;
  reg [ID_W-1:0] push_lane;
  integer i;
  always @* begin
    push_entry = {(ENTRY_W - ID_W - 1) {1'b0}};
    push_lane  = {ID_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (push_pick[i]) begin
        push_entry = push_entry | lane_entry[i];
        push_lane  = push_lane | i[ID_W-1:0];
      end
    end
  end

  wire push_refused = |(push_pick & lane_refused);

  wire head_valid;
  wire head_pop;
  wire [ENTRY_W-1:0] head_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // implied by the room check, asserted by the checker
  wire queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_line_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid),
      .s_ready(queue_ready),
      .s_data ({push_lane, push_refused, push_entry}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_entry),
      .count  (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Write issue
  // ---------------------------------------------------------------------------
  wire [ID_W-1:0] head_lane = head_entry[ENTRY_W-1-:ID_W];
  wire head_refused = head_entry[ENTRY_W-ID_W-1];
  wire [LINE_ADDRESS_W-1:0] head_address = head_entry[LINE_W+WORDS+:LINE_ADDRESS_W];
  wire [WORDS-1:0] head_mask = head_entry[LINE_W+:WORDS];
  wire [LINE_W-1:0] head_data = head_entry[0+:LINE_W];

  wire head_full = &head_mask;
  wire head_lower = |head_mask[0+:HALF_WORDS];
  wire head_upper = |head_mask[HALF_WORDS+:HALF_WORDS];

  // A whole line is one burst of two beats, a partial line one single beat
  // for each half that holds words
  wire [1:0] aw_total = head_full ? 2'd1 : ({1'b0, head_lower} + {1'b0, head_upper});
  wire [1:0] w_total = head_full ? 2'd2 : ({1'b0, head_lower} + {1'b0, head_upper});

  reg [1:0] aw_sent_reg;
  reg [1:0] w_sent_reg;

  reg [OUTSTANDING_W-1:0] outstanding_reg[0:LANES-1];
  reg head_lane_room;
  always @* begin
    head_lane_room = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      if (head_lane == i[ID_W-1:0]) begin
        head_lane_room = outstanding_reg[i] != OUTSTANDING_MAX;
      end
    end
  end

  reg awvalid_reg;
  reg wvalid_reg;

  // Address of the next write, and whether it is the upper half
  wire aw_upper = !head_full && (aw_sent_reg != 2'd0 || !head_lower);
  wire aw_pending = head_valid && !head_refused && (aw_sent_reg != aw_total);
  wire aw_load = aw_pending && head_lane_room && (!awvalid_reg || m_axi_awready);

  // Beat j of the line goes after the address of its own write
  wire w_upper = head_full ? (w_sent_reg != 2'd0) : (w_sent_reg != 2'd0 || !head_lower);
  wire [1:0] w_write = head_full ? 2'd0 : w_sent_reg;
  wire w_address_out = (aw_sent_reg > w_write) || (aw_load && (aw_sent_reg == w_write));
  wire w_pending = head_valid && !head_refused && (w_sent_reg != w_total);
  wire w_load = w_pending && w_address_out && (!wvalid_reg || m_axi_wready);

  wire [1:0] aw_sent_next = aw_sent_reg + {1'b0, aw_load};
  wire [1:0] w_sent_next = w_sent_reg + {1'b0, w_load};
  assign head_pop = head_valid &&
      (head_refused || ((aw_sent_next == aw_total) && (w_sent_next == w_total)));

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_sent_reg <= 2'd0;
      w_sent_reg  <= 2'd0;
    end else if (head_pop) begin
      aw_sent_reg <= 2'd0;
      w_sent_reg  <= 2'd0;
    end else begin
      aw_sent_reg <= aw_sent_next;
      w_sent_reg  <= w_sent_next;
    end
  end

  // Output registers
  reg [ID_W-1:0] awid_reg;
  reg [LINE_ADDRESS_W:0] awaddr_reg;
  reg awlen_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [STRB_W-1:0] wstrb_reg;
  reg wlast_reg;

  wire [HALF_WORDS-1:0] w_half_mask = w_upper ? head_mask[HALF_WORDS+:HALF_WORDS] :
      head_mask[0+:HALF_WORDS];
  reg [STRB_W-1:0] w_strobes;
  always @* begin
    for (i = 0; i < STRB_W; i = i + 1) begin
      w_strobes[i] = head_full || w_half_mask[i/(WORD_W/8)];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
      wvalid_reg  <= 1'b0;
    end else begin
      if (aw_load) begin
        awvalid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
      if (w_load) begin
        wvalid_reg <= 1'b1;
      end else if (m_axi_wready) begin
        wvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awid_reg   <= head_lane;
      awaddr_reg <= {head_address, aw_upper};
      awlen_reg  <= head_full;
    end
    if (w_load) begin
      wdata_reg <= w_upper ? head_data[DATA_W+:DATA_W] : head_data[0+:DATA_W];
      wstrb_reg <= w_strobes;
      wlast_reg <= !head_full || w_upper;
    end
  end

  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid    = awid_reg;
  assign m_axi_awaddr  = {awaddr_reg, {HALF_OFFSET{1'b0}}};
  assign m_axi_awlen   = {7'd0, awlen_reg};
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wvalid  = wvalid_reg;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = wstrb_reg;
  assign m_axi_wlast   = wlast_reg;

  // ---------------------------------------------------------------------------
  // Responses and lane status
  // ---------------------------------------------------------------------------
  assign m_axi_bready = rst_n;

  reg            response_valid_reg;
  reg [ID_W-1:0] response_id_reg;
  reg            response_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      response_valid_reg <= 1'b0;
    end else begin
      response_valid_reg <= m_axi_bvalid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      response_id_reg    <= {ID_W{1'b0}};
      response_error_reg <= 1'b0;
    end else if (m_axi_bvalid) begin
      response_id_reg    <= m_axi_bid;
      response_error_reg <= |(m_axi_bresp & RESP_ERROR_BIT);
    end
  end

  reg [QUEUE_COUNT_W-1:0] queued_reg[0:LANES-1];
  reg [LANES-1:0] failed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LANES; i = i + 1) begin
        queued_reg[i]      <= {QUEUE_COUNT_W{1'b0}};
        outstanding_reg[i] <= {OUTSTANDING_W{1'b0}};
      end
      failed_reg <= {LANES{1'b0}};
    end else begin
      for (i = 0; i < LANES; i = i + 1) begin
        case ({
          push_grant[i], head_pop && (head_lane == i[ID_W-1:0])
        })
          2'b10:   queued_reg[i] <= queued_reg[i] + 1'b1;
          2'b01:   queued_reg[i] <= queued_reg[i] - 1'b1;
          default: queued_reg[i] <= queued_reg[i];
        endcase
        case ({
          aw_load && (head_lane == i[ID_W-1:0]),
          response_valid_reg && (response_id_reg == i[ID_W-1:0])
        })
          2'b10:   outstanding_reg[i] <= outstanding_reg[i] + 1'b1;
          2'b01:   outstanding_reg[i] <= outstanding_reg[i] - 1'b1;
          default: outstanding_reg[i] <= outstanding_reg[i];
        endcase
        if ((head_pop && head_refused && (head_lane == i[ID_W-1:0])) ||
            (response_valid_reg && response_error_reg && (response_id_reg == i[ID_W-1:0]))) begin
          failed_reg[i] <= 1'b1;
        end else if (lane_clear[i]) begin
          failed_reg[i] <= 1'b0;
        end
      end
    end
  end

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_status
      assign lane_idle[l] = lane_empty[l] && (queued_reg[l] == {QUEUE_COUNT_W{1'b0}}) &&
          (outstanding_reg[l] == {OUTSTANDING_W{1'b0}});
    end
  endgenerate

  assign lane_failed = failed_reg;

  // ---------------------------------------------------------------------------
  // Completion answers
  // ---------------------------------------------------------------------------
  // Every completion line leaves the queue once, refused by the window check
  // or as one or two writes. The order queue keeps, for each line in turn,
  // whether it was refused and whether it took two writes. A refused line is
  // answered when it reaches the front, a written one with the next responses
  // on the completion ID, since responses on one ID come back in issue order.
  localparam [31:0] COMPLETION_ID_VALUE = NUM_ENGINES;
  localparam [ID_W-1:0] COMPLETION_ID = COMPLETION_ID_VALUE[ID_W-1:0];
  localparam ANSWER_DEPTH = `JK_COMPLETION_OUTSTANDING;
  localparam ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam [31:0] ANSWER_DEPTH_VALUE = ANSWER_DEPTH;
  localparam [ANSWER_COUNT_W-1:0] ANSWER_FULL = ANSWER_DEPTH_VALUE[ANSWER_COUNT_W-1:0];

  wire order_push = head_pop && (head_lane == COMPLETION_ID);
  wire order_valid;
  wire order_refused;
  wire order_two;
  wire response_push = response_valid_reg && (response_id_reg == COMPLETION_ID);
  wire completion_response_valid;
  wire completion_response_error;
  /* verilator lint_off UNUSEDSIGNAL */  // bounded by the line count, asserted by the checker
  wire order_ready;
  wire completion_response_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  answer_second_reg;
  reg  answer_first_error_reg;

  wire answer_response = order_valid && !order_refused && completion_response_valid;
  wire answer_first = answer_response && order_two && !answer_second_reg;
  wire answer = order_valid && (order_refused || (answer_response && !answer_first));

  jk_fifo #(
      .WIDTH(2),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_push),
      .s_ready(order_ready),
      .s_data ({head_refused, aw_total == 2'd2}),
      .m_valid(order_valid),
      .m_ready(answer),
      .m_data ({order_refused, order_two}),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  jk_fifo #(
      .WIDTH(1),
      .DEPTH(2 * ANSWER_DEPTH)
  ) u_completion_responses (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(response_push),
      .s_ready(completion_response_ready),
      .s_data (response_error_reg),
      .m_valid(completion_response_valid),
      .m_ready(answer_response),
      .m_data (completion_response_error),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lines of the completion lane from their push to their answer
  reg [ANSWER_COUNT_W-1:0] completion_lines_reg;
  assign completion_lines_full = completion_lines_reg == ANSWER_FULL;

  reg answer_valid_reg;
  reg answer_failed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      completion_lines_reg   <= {ANSWER_COUNT_W{1'b0}};
      answer_second_reg      <= 1'b0;
      answer_first_error_reg <= 1'b0;
      answer_valid_reg       <= 1'b0;
      answer_failed_reg      <= 1'b0;
    end else begin
      case ({
        push_grant[NUM_ENGINES], answer
      })
        2'b10:   completion_lines_reg <= completion_lines_reg + 1'b1;
        2'b01:   completion_lines_reg <= completion_lines_reg - 1'b1;
        default: completion_lines_reg <= completion_lines_reg;
      endcase
      if (answer_first) begin
        answer_second_reg      <= 1'b1;
        answer_first_error_reg <= completion_response_error;
      end else if (answer) begin
        answer_second_reg <= 1'b0;
      end
      answer_valid_reg <= answer;
      if (answer) begin
        answer_failed_reg <= order_refused || completion_response_error ||
            (answer_second_reg && answer_first_error_reg);
      end
    end
  end

  assign completion_answer_valid = answer_valid_reg;
  assign completion_answer_error = answer_failed_reg;

endmodule

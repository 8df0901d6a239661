// =============================================================================
// tb_jk_se.sv
// Slice-engine testbench against the reference model
// =============================================================================

`include "jk_defs.vh"

module tb_jk_se #(
    parameter int MAX_WIDTH = 8192
);

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int NE = 8;
  localparam int MAX_BEATS = 1 << 16;
  localparam int MAX_RECORDS = 1 << 16;
  localparam int MAX_WORDS = 4096;
  localparam int REQUESTERS = 7;  // header, context, five streams
  localparam int CASE_CYCLES = 3_000_000;
  localparam longint TOTAL_CYCLES = 40_000_000;

  localparam int EXPECT_NONE = 0;
  localparam int EXPECT_HEADER = 1;
  localparam int EXPECT_OWN = 2;
  localparam int EXPECT_OTHER = 3;
  localparam int EXPECT_WATCHDOG = 4;
  localparam int EXPECT_ABORT = 5;
  localparam int EXPECT_RESTORE = 6;
  localparam int EXPECT_GANG_HEADER = 7;
  localparam int FAULT_ABORT_IN_SAVE = 1;
  localparam int FAULT_SAVE_POISONED = 2;
  localparam int LANE_READY = 0;
  localparam int LANE_RANDOM = 1;
  localparam int LANE_STALLS = 2;
  localparam int NEIGHBOR_LOOP = 0;
  localparam int NEIGHBOR_FIFO = 1;
  localparam int NEIGHBOR_LINE = 2;
  localparam int CHECK_RUN_AHEAD = 1;
  localparam int REPORT_RATE = 2;
  localparam int REPORT_BUDGET = 4;
  localparam int REPORT_TREE = 8;
  localparam int GANG_WAIT = 16;
  localparam int GANG_STALL = 32;

  // Cycles the previous engine of a gang case decodes before its first
  // neighbor word, or before it stalls
  localparam int GANG_WAIT_CYCLES = 12_000;

  // Bins per engine-cycle that every busy engine needs for 10 bins per cycle
  // over sixteen 2160p channels in 4 slices
  localparam real ENGINE_BUDGET = 1.34;

  // ===========================================================================
  // Clock, reset and the engine
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                       start_valid = 1'b0;
  logic [  `JK_CHANNEL_W-1:0] start_channel = '0;
  logic [     `JK_ADDR_W-1:0] start_frame_address = '0;
  logic [               31:0] start_frame_length = '0;
  logic [                1:0] start_slices_log2 = '0;
  logic [                2:0] start_slice_index = '0;
  logic [      `JK_ROW_W-1:0] start_rows = '0;
  logic [  `JK_BIN_CAP_W-1:0] start_bin_cap = '0;
  logic [               31:0] start_region_bytes = '0;
  logic                       start_first = 1'b0;
  logic [             NE-1:0] start_gang_mask = '0;
  logic [                2:0] start_gang_base = '0;
  logic [               31:0] watchdog_limit = '0;
  logic                       abort = 1'b0;

  wire                        header_done;
  wire                        header_error;
  wire                        error_valid;
  wire  [   `JK_STATUS_W-1:0] error_status;
  wire  [      `JK_ROW_W-1:0] error_row;
  wire  [   `JK_COLUMN_W-1:0] error_column;
  wire  [                2:0] error_rank;
  wire                        slice_done;
  wire  [               31:0] committed_bytes;
  wire  [               15:0] committed_ctus;
  wire  [                5:0] bins_decoded;
  wire                        busy;
  wire  [               14:0] partition_bins;
  wire                        progress;
  logic                       gang_progress = 1'b0;

  logic                       frame_stop_valid = 1'b0;
  logic [      `JK_ROW_W-1:0] frame_stop_row = '0;
  logic [   `JK_COLUMN_W-1:0] frame_stop_column = '0;
  logic [                2:0] frame_stop_rank = '0;

  wire                        m_lane_valid;
  logic                       m_lane_ready = 1'b0;
  wire  [   `JK_RECORD_W-1:0] m_lane_data;
  wire                        m_lane_end;

  wire                        m_neighbor_valid;
  logic                       m_neighbor_ready;
  wire  [               63:0] m_neighbor_data;
  wire  [   `JK_COLUMN_W-1:0] m_neighbor_column;
  wire                        m_neighbor_row_end;
  logic                       s_neighbor_valid;
  wire                        s_neighbor_ready;
  logic [               63:0] s_neighbor_data;
  logic [   `JK_COLUMN_W-1:0] s_neighbor_column;
  logic                       s_neighbor_row_end;
  logic                       s_neighbor_to_line_buffer = 1'b1;

  wire                        m_header_read_valid;
  logic                       m_header_read_ready = 1'b0;
  wire  [     `JK_ADDR_W-1:0] m_header_read_address;
  wire                        m_header_read_beats;
  wire  [  `JK_CHANNEL_W-1:0] m_header_read_channel;
  wire                        m_context_read_valid;
  logic                       m_context_read_ready = 1'b0;
  wire  [     `JK_ADDR_W-1:0] m_context_read_address;
  wire                        m_context_read_beats;
  wire  [  `JK_CHANNEL_W-1:0] m_context_read_channel;
  wire  [             NE-1:0] m_context_read_mask;
  wire  [                4:0] m_stream_read_valid;
  logic [                4:0] m_stream_read_ready = '0;
  wire  [           5*40-1:0] m_stream_read_address;
  wire  [                4:0] m_stream_read_beats;
  wire  [            5*4-1:0] m_stream_read_channel;

  logic                       return_valid = 1'b0;
  logic [`JK_READ_KIND_W-1:0] return_kind = '0;
  logic [             NE-1:0] return_engine_mask = '0;
  logic [ `JK_AXI_DATA_W-1:0] return_data = '0;
  logic                       return_poison = 1'b0;
  logic                       return_poison_window = 1'b0;

  wire                        image_request;
  wire  [             NE-1:0] image_grant;
  wire  [             NE-1:0] image_mask;
  wire  [`JK_IMAGE_LANES-1:0] image_write_enable;
  wire  [`JK_PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] image_write_index;
  wire  [`JK_IMAGE_FIELDS_W-1:0] image_write_fields;
  wire                        image_written;

  // Preemption: the testbench plays the scheduler's part
  logic                       start_resume = 1'b0;
  logic [     `JK_ADDR_W-1:0] start_save_address = '0;
  logic                       suspend_request = 1'b0;
  logic                       suspend_group_valid = 1'b0;
  logic [                7:0] suspend_group = '0;
  wire                        suspend_ready;
  wire  [               34:0] remaining_bits;
  wire                        suspend_answer_valid;
  wire                        suspend_answer_take;
  wire  [                7:0] suspend_answer_group;
  wire                        suspend_done;
  wire                        m_lane_save;
  wire  [               36:0] m_lane_address;
  wire                        m_lane_seek;

  jk_se #(
      .NUM_ENGINES(NE),
      .MAX_WIDTH  (MAX_WIDTH)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .start_valid              (start_valid),
      .start_channel            (start_channel),
      .start_frame_address      (start_frame_address),
      .start_frame_length       (start_frame_length),
      .start_slices_log2        (start_slices_log2),
      .start_slice_index        (start_slice_index),
      .start_rows               (start_rows),
      .start_bin_cap            (start_bin_cap),
      .start_region_bytes       (start_region_bytes),
      .start_first              (start_first),
      .start_gang_mask          (start_gang_mask),
      .start_gang_base          (start_gang_base),
      .watchdog_limit           (watchdog_limit),
      .start_resume             (start_resume),
      .start_save_address       (start_save_address),
      .abort                    (abort),
      .header_done              (header_done),
      .header_error             (header_error),
      .error_valid              (error_valid),
      .error_status             (error_status),
      .error_row                (error_row),
      .error_column             (error_column),
      .error_rank               (error_rank),
      .slice_done               (slice_done),
      .committed_bytes          (committed_bytes),
      .committed_ctus           (committed_ctus),
      .bins_decoded             (bins_decoded),
      .busy                     (busy),
      .partition_bins           (partition_bins),
      .progress                 (progress),
      .gang_progress            (gang_progress),
      .suspend_request          (suspend_request),
      .suspend_group_valid      (suspend_group_valid),
      .suspend_group            (suspend_group),
      .suspend_ready            (suspend_ready),
      .remaining_bits           (remaining_bits),
      .suspend_answer_valid     (suspend_answer_valid),
      .suspend_answer_take      (suspend_answer_take),
      .suspend_answer_group     (suspend_answer_group),
      .suspend_done             (suspend_done),
      .frame_stop_valid         (frame_stop_valid),
      .frame_stop_row           (frame_stop_row),
      .frame_stop_column        (frame_stop_column),
      .frame_stop_rank          (frame_stop_rank),
      .m_lane_valid             (m_lane_valid),
      .m_lane_ready             (m_lane_ready),
      .m_lane_data              (m_lane_data),
      .m_lane_end               (m_lane_end),
      .m_lane_save              (m_lane_save),
      .m_lane_address           (m_lane_address),
      .m_lane_seek              (m_lane_seek),
      .m_neighbor_valid         (m_neighbor_valid),
      .m_neighbor_ready         (m_neighbor_ready),
      .m_neighbor_data          (m_neighbor_data),
      .m_neighbor_column        (m_neighbor_column),
      .m_neighbor_row_end       (m_neighbor_row_end),
      .s_neighbor_valid         (s_neighbor_valid),
      .s_neighbor_ready         (s_neighbor_ready),
      .s_neighbor_data          (s_neighbor_data),
      .s_neighbor_column        (s_neighbor_column),
      .s_neighbor_row_end       (s_neighbor_row_end),
      .s_neighbor_to_line_buffer(s_neighbor_to_line_buffer),
      .m_header_read_valid      (m_header_read_valid),
      .m_header_read_ready      (m_header_read_ready),
      .m_header_read_address    (m_header_read_address),
      .m_header_read_beats      (m_header_read_beats),
      .m_header_read_channel    (m_header_read_channel),
      .m_context_read_valid     (m_context_read_valid),
      .m_context_read_ready     (m_context_read_ready),
      .m_context_read_address   (m_context_read_address),
      .m_context_read_beats     (m_context_read_beats),
      .m_context_read_channel   (m_context_read_channel),
      .m_context_read_mask      (m_context_read_mask),
      .image_request            (image_request),
      .image_grant              (image_grant[0]),
      .image_mask               (image_mask),
      .image_write_enable       (image_write_enable),
      .image_write_index        (image_write_index),
      .image_write_fields       (image_write_fields),
      .image_written            (image_written),
      .m_stream_read_valid      (m_stream_read_valid),
      .m_stream_read_ready      (m_stream_read_ready),
      .m_stream_read_address    (m_stream_read_address),
      .m_stream_read_beats      (m_stream_read_beats),
      .m_stream_read_channel    (m_stream_read_channel),
      .return_valid             (return_valid),
      .return_kind              (return_kind),
      .return_engine_mask       (return_engine_mask),
      .return_data              (return_data),
      .return_poison            (return_poison),
      .return_poison_window     (return_poison_window)
  );

  // ===========================================================================
  // Case description
  // ===========================================================================
  typedef struct {
    string       name;
    int          memory_beats;
    logic [39:0] window_base;
    logic [39:0] window_limit;
    logic [39:0] frame_address;
    int          frame_length;
    int          slices_log2;
    int          slice_index;
    int          rows;
    int          bin_cap;
    longint      region_bytes;
    logic [39:0] image_address;
    longint      watchdog_limit;
    int          latency_fixed;
    int          dead_after;
    int          lane_mode;
    int          neighbor_mode;
    int          stop_valid;
    int          stop_row;
    int          stop_column;
    int          stop_rank;
    int          expect_mode;
    int          status;
    int          row;
    int          column;
    int          rank;
    longint      bytes;
    int          ctus;
    int          neighbor_in;
    int          neighbor_out;
    int          flags;
    logic [39:0] memory_base;
    int          stop_delay;
    int          neighbor_all;
    int          abort_at;
    logic [39:0] save_address;
    int          suspend_at;
    int          groups;
    int          save_words;
    int          suspend_group;
    int          suspend_fault;
  } case_t;

  case_t          cs;
  logic   [259:0] memory             [  MAX_BEATS];
  logic   [ 63:0] expected_records   [MAX_RECORDS];
  logic   [ 71:0] neighbor_in        [  MAX_WORDS];
  logic   [ 71:0] neighbor_out       [  MAX_WORDS];
  logic   [103:0] expected_saves     [  MAX_WORDS];
  logic           case_active = 1'b0;
  int             errors = 0;
  longint         cycle = 0;
  longint         case_start = 0;
  longint         case_cycle;

  assign case_cycle = cycle - case_start;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TOTAL_CYCLES) $fatal(1, "testbench cycle limit reached");
    if (case_active && case_cycle > CASE_CYCLES) begin
      $fatal(1, "case %s: no end after %0d cycles", cs.name, CASE_CYCLES);
    end
  end

  // ===========================================================================
  // Memory: per-requester queues returned in issue order on one bus
  // ===========================================================================
  typedef struct {
    longint      due;
    logic [39:0] address;
    logic [2:0]  kind;
    logic        gang;
    logic [NE-1:0] mask;
    logic        window_refused;
  } beat_t;

  beat_t  pending            [REQUESTERS] [$];
  longint last_due           [REQUESTERS];
  int     accepted_reads = 0;

  function automatic int latency();
    if (cs.latency_fixed != 0) return 200;
    return 50 + int'($urandom_range(350));
  endfunction

  function automatic logic in_window(logic [39:0] address, int bytes);
    return (address >= cs.window_base) && (address + 40'(bytes) <= cs.window_limit);
  endfunction

  task automatic issue(int requester, logic [39:0] address, logic beats, logic [2:0] kind,
                       logic gang, logic [NE-1:0] mask = '0);
    beat_t beat;
    longint due;
    int count;
    count = beats ? 2 : 1;
    accepted_reads++;
    if (cs.dead_after != 0 && accepted_reads > cs.dead_after) return;
    due = cycle + longint'(latency());
    if (due <= last_due[requester]) due = last_due[requester] + 1;
    for (int i = 0; i < count; i++) begin
      beat.due = due + i;
      beat.address = address + 40'(32 * i);
      beat.kind = kind;
      beat.gang = gang;
      beat.mask = mask;
      beat.window_refused = !in_window(address, 32 * count);
      pending[requester].push_back(beat);
    end
    last_due[requester] = due + count - 1;
  endtask

  // The gang's first engine issues the image reads when this engine is not it
  int context_issue_at = -1;
  logic first_load_start = 1'b0;
  wire first_load_done;
  wire first_read_valid;
  logic first_read_ready = 1'b0;
  wire [39:0] first_read_address;
  wire first_read_beats;
  wire first_image_request;

  // Image staging of the block; engine 0 issues for the gang, either the
  // engine under test or the first loader
  jk_ctx_stage #(
      .NUM_ENGINES(NE)
  ) stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_request      ({{(NE - 1) {1'b0}}, image_request || first_image_request}),
      .load_grant        (image_grant),
      .return_valid      (return_valid),
      .return_kind       (return_kind),
      .return_engine_mask(return_engine_mask),
      .return_data       (return_data),
      .image_mask        (image_mask),
      .image_write_enable(image_write_enable),
      .image_write_index (image_write_index),
      .image_write_fields(image_write_fields),
      .image_written     (image_written)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  jk_ctx #(
      .NUM_ENGINES(NE)
  ) first_loader (
      .clk                 (clk),
      .rst_n               (rst_n),
      .load_start          (first_load_start),
      .load_issue          (1'b1),
      .load_address        (cs.image_address),
      .load_channel        (4'd0),
      .load_mask           (start_gang_mask),
      .load_done           (first_load_done),
      .load_error          (),
      .load_status         (),
      .image_request       (first_image_request),
      .image_grant         (image_grant[0]),
      .m_read_valid        (first_read_valid),
      .m_read_ready        (first_read_ready),
      .m_read_address      (first_read_address),
      .m_read_beats        (first_read_beats),
      .m_read_channel      (),
      .m_read_mask         (),
      .return_valid        (return_valid),
      .return_kind         (return_kind),
      .return_mine         (return_engine_mask[0] && (cs.slice_index != 0)),
      .return_poison       (return_poison),
      .return_poison_window(return_poison_window),
      .image_mine          (image_mask[0] && (cs.slice_index != 0)),
      .image_write_enable  (image_write_enable),
      .image_write_index   (image_write_index),
      .image_write_fields  (image_write_fields),
      .image_written       (image_written),
      .bank_read_enable    (5'd0),
      .bank_read_address   (35'd0),
      .bank_read_data      (),
      .bank_write_enable   (5'd0),
      .bank_write_address  (35'd0),
      .bank_write_data     (320'd0),
      .save_read_enable    (1'b0),
      .save_read_index     (8'd0),
      .save_read_data      (),
      .restore_write_enable(1'b0),
      .restore_write_index (8'd0),
      .restore_write_data  (30'd0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Requests accepted in the cycle
  always @(posedge clk) begin
    if (rst_n && case_active) begin
      if (m_header_read_valid && m_header_read_ready) begin
        issue(0, m_header_read_address, m_header_read_beats, `JK_READ_HEADER, 1'b0);
      end
      if (m_context_read_valid && m_context_read_ready) begin
        issue(1, m_context_read_address, m_context_read_beats, `JK_READ_CONTEXT, 1'b1,
              m_context_read_mask);
      end
      for (int p = 0; p < 5; p++) begin
        if (m_stream_read_valid[p] && m_stream_read_ready[p]) begin
          issue(2 + p, m_stream_read_address[40*p+:40], m_stream_read_beats[p],
                3'(`JK_READ_STREAM_0 + p), 1'b0);
        end
      end
    end
  end

  always @(posedge clk) begin
    first_load_start <= case_active && (case_cycle == longint'(context_issue_at));
    if (rst_n && case_active && first_read_valid && first_read_ready) begin
      issue(1, first_read_address, first_read_beats, `JK_READ_CONTEXT, 1'b1);
    end
  end

  // Request readiness, drawn each cycle
  always @(posedge clk) begin
    m_header_read_ready <= ($urandom_range(9) < 8);
    m_context_read_ready <= ($urandom_range(9) < 8);
    first_read_ready <= ($urandom_range(9) < 8);
    for (int p = 0; p < 5; p++) m_stream_read_ready[p] <= ($urandom_range(9) < 8);
  end

  // Return bus: the oldest due head beat of any requester
  always @(posedge clk) begin
    int pick;
    longint best;
    beat_t beat;
    longint index;
    logic [259:0] line;
    return_valid <= 1'b0;
    return_poison <= 1'b0;
    return_poison_window <= 1'b0;
    pick = -1;
    best = 0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (pending[r].size() > 0 && pending[r][0].due <= cycle) begin
        if (pick < 0 || pending[r][0].due < best) begin
          pick = r;
          best = pending[r][0].due;
        end
      end
    end
    if (pick >= 0) begin
      beat = pending[pick].pop_front();
      index = longint'((beat.address - cs.memory_base) >> 5);
      line = (beat.address >= cs.memory_base && index < longint'(cs.memory_beats)) ?
          memory[index] : '0;
      return_valid <= 1'b1;
      return_kind <= beat.kind;
      // Context reads return to the requester's mask: the gang for the image,
      // the engine alone for its save area
      return_engine_mask <= (beat.mask != '0) ? beat.mask :
          beat.gang ? start_gang_mask : NE'(1) << cs.slice_index;
      return_data <= line[255:0];
      if (beat.window_refused || line[259:256] == 4'(`JK_STATUS_WINDOW)) begin
        return_poison <= 1'b1;
        return_poison_window <= 1'b1;
      end else if (line[259:256] == 4'(`JK_STATUS_READ)) begin
        return_poison <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Record lane
  // ===========================================================================
  logic [63:0] lane_records[MAX_RECORDS];
  int lane_count = 0;
  int lane_ends = 0;
  int lane_after_end = 0;
  int stall_left = 0;

  // Save words go to their own list, and a seek word sets the place of the
  // next record
  logic [100:0] lane_saves[MAX_WORDS];
  int save_count = 0;
  longint boundary_bytes = 0;
  int suspend_done_seen = 0;
  int seek_count = 0;
  logic [63:0] seek_word = '0;

  always @(posedge clk) begin
    if (case_active && m_lane_valid && m_lane_ready) begin
      if (m_lane_save) begin
        if (save_count < MAX_WORDS) lane_saves[save_count] <= {m_lane_address, m_lane_data};
        save_count <= save_count + 1;
      end else if (m_lane_seek) begin
        seek_count <= seek_count + 1;
        seek_word  <= m_lane_data;
        lane_count <= int'(m_lane_data[31:3]);
      end else begin
        if (lane_count < MAX_RECORDS) lane_records[lane_count] <= m_lane_data;
        lane_count <= lane_count + 1;
      end
      if (lane_ends != 0 && !m_lane_seek) lane_after_end <= lane_after_end + 1;
    end
    if (case_active && m_lane_end) lane_ends <= lane_ends + 1;
    if (case_active && suspend_done) suspend_done_seen <= suspend_done_seen + 1;
    case (cs.lane_mode)
      LANE_READY:  m_lane_ready <= 1'b1;
      LANE_RANDOM: m_lane_ready <= ($urandom_range(9) < 7);
      default: begin
        if (stall_left > 0) begin
          stall_left   <= stall_left - 1;
          m_lane_ready <= 1'b0;
        end else if ($urandom_range(199) == 0) begin
          stall_left   <= 200 + int'($urandom_range(2800));
          m_lane_ready <= 1'b0;
        end else begin
          m_lane_ready <= ($urandom_range(9) < 8);
        end
      end
    endcase
  end

  // ===========================================================================
  // Neighbor properties
  // ===========================================================================
  int out_count = 0;
  int in_sent = 0;
  int above_pops = 0;
  longint in_done_cycle = -1;
  logic sink_ready = 1'b0;
  int columns = 1;
  int feed_limit = 0;
  longint feed_from = 0;
  logic feed_valid = 1'b0;
  logic [71:0] feed_word = '0;

  // Properties this engine sends, checked in order
  always @(posedge clk) begin
    if (case_active && m_neighbor_valid && m_neighbor_ready) begin
      if (out_count >= cs.neighbor_all) begin
        $error("%s: neighbor word %0d beyond the slice's %0d", cs.name, out_count, cs.neighbor_all);
        errors++;
      end else if ({m_neighbor_row_end, m_neighbor_column, m_neighbor_data} !=
                   neighbor_out[out_count]) begin
        $error("%s: neighbor word %0d is %h, expected %h", cs.name, out_count, {
               m_neighbor_row_end, m_neighbor_column, m_neighbor_data}, neighbor_out[out_count]);
        errors++;
      end
      out_count <= out_count + 1;
    end
    if (dut.above_valid && dut.above_ready) above_pops <= above_pops + 1;
    sink_ready <= ($urandom_range(9) < 6);
  end

  // Loopback for a one-engine gang, else the testbench is both neighbors
  always @* begin
    if (cs.neighbor_mode == NEIGHBOR_LOOP) begin
      s_neighbor_valid = m_neighbor_valid;
      s_neighbor_data = m_neighbor_data;
      s_neighbor_column = m_neighbor_column;
      s_neighbor_row_end = m_neighbor_row_end;
      m_neighbor_ready = s_neighbor_ready;
    end else begin
      s_neighbor_valid = feed_valid;
      s_neighbor_data = feed_word[63:0];
      s_neighbor_column = feed_word[70:64];
      s_neighbor_row_end = feed_valid && feed_word[71];
      m_neighbor_ready = sink_ready;
    end
  end

  // Previous engine: words in order, with gaps; a line buffer word may not
  // overtake the reader by a whole row
  always @(posedge clk) begin
    if (!case_active || cs.neighbor_mode == NEIGHBOR_LOOP) begin
      feed_valid <= 1'b0;
    end else begin
      if (feed_valid && s_neighbor_ready) begin
        feed_valid <= 1'b0;
        in_sent <= in_sent + 1;
        if (in_sent + 1 == cs.neighbor_in) in_done_cycle <= case_cycle;
      end else if (!feed_valid && in_sent < feed_limit && case_cycle >= feed_from && $urandom_range(
              9
          ) < 3 && (cs.neighbor_mode == NEIGHBOR_FIFO || in_sent < above_pops + columns)) begin
        feed_valid <= 1'b1;
        feed_word  <= neighbor_in[in_sent];
      end
    end
  end

  // ===========================================================================
  // Frame stop: the engine's own error and, later, one of another slice
  // ===========================================================================
  // Like the scheduler, the broadcast holds until the next frame starts
  logic external_on = 1'b0;
  logic [16:0] other_key = '0;
  longint header_done_cycle = -1;
  longint stop_from;
  assign stop_from = (cs.expect_mode == EXPECT_GANG_HEADER) ? header_done_cycle : in_done_cycle;

  always @(posedge clk) begin
    if (case_active && header_done && header_done_cycle < 0) header_done_cycle <= case_cycle;
  end

  always @(posedge clk) begin
    logic [16:0] own_key;
    logic [16:0] key;
    logic valid;
    own_key = {error_row, error_column, error_rank};
    if (start_valid) begin
      external_on <= 1'b0;
      frame_stop_valid <= 1'b0;
    end else begin
      if (case_active && cs.stop_valid != 0 && !external_on) begin
        if (cs.stop_delay == 0 || (stop_from >= 0 &&
                                   case_cycle >= stop_from + longint'(cs.stop_delay))) begin
          external_on <= 1'b1;
          other_key   <= {7'(cs.stop_row), 7'(cs.stop_column), 3'(cs.stop_rank)};
        end
      end
      valid = 1'b0;
      key   = '0;
      if (error_valid) begin
        valid = 1'b1;
        key   = own_key;
      end
      if (external_on && (!valid || other_key < key)) begin
        valid = 1'b1;
        key   = other_key;
      end
      frame_stop_valid <= valid;
      {frame_stop_row, frame_stop_column, frame_stop_rank} <= key;
    end
  end

  // ===========================================================================
  // Rest of the gang
  // ===========================================================================
  // Registered like the gang-wide OR. In a gang case the previous engine
  // decodes until it has sent its last word, or in a stalled gang for
  // GANG_WAIT_CYCLES, with no word sent.
  logic other_progress;
  always @* begin
    if ((cs.flags & GANG_WAIT) != 0) other_progress = in_sent < cs.neighbor_in;
    else if ((cs.flags & GANG_STALL) != 0) other_progress = case_cycle < GANG_WAIT_CYCLES;
    else other_progress = 1'b0;
  end

  always @(posedge clk) begin
    gang_progress <= progress || (case_active && other_progress);
  end

  // Image reads and load turns asked for by this engine
  int context_reads = 0;
  int image_requests = 0;
  always @(posedge clk) begin
    if (case_active && m_context_read_valid && m_context_read_ready) begin
      context_reads <= context_reads + 1;
    end
    if (case_active && image_request) image_requests <= image_requests + 1;
  end

  // ===========================================================================
  // Measurements
  // ===========================================================================
  int ahead = 0;
  int ahead_max = 0;
  longint committed_ctus_seen = 0;
  longint bins_total = 0;
  longint part_bins_total[5];
  longint part_active[5];
  longint part_idle[5];
  longint part_waiting[5];
  longint part_bits[5];
  longint part_starved[5];
  longint part_blocked[5];
  longint run_start = -1;
  longint last_commit = -1;
  longint tree_held = 0;

  always @(posedge clk) begin
    int next_ahead;
    if (case_active) begin
      next_ahead = ahead + int'(dut.part_ctu_done_valid[0]) - int'(dut.assembler.commit_now);
      ahead <= next_ahead;
      if (next_ahead > ahead_max) ahead_max <= next_ahead;
      if (dut.slice_start) run_start <= case_cycle;
      if (dut.assembler.commit_now) begin
        last_commit <= case_cycle;
        committed_ctus_seen <= committed_ctus_seen + 1;
      end
      bins_total <= bins_total + longint'(bins_decoded);
      for (int p = 0; p < 5; p++) begin
        if (run_start >= 0 && !dut.part_slice_done[p]) begin
          part_active[p]++;
          part_bits[p] += longint'(dut.bits_consume[6*p+:6]);
          part_bins_total[p] += longint'(dut.part_bins[3*p+:3]);
          if (dut.part_bins[3*p+:3] == 3'd0) begin
            part_idle[p]++;
            if (p == 0 && ahead >= 4) tree_held++;
            if (dut.bits_valid[6*p+:6] == 6'd0 && !dut.bits_length_zero[p]) part_waiting[p]++;
            if (part_input_empty(p)) part_starved[p]++;
            if (part_output_full(p)) part_blocked[p]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================
  task automatic read_case(int fd, output int ok);
    int n;
    n = $fscanf(
        fd,
        "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        cs.name,
        cs.memory_beats,
        cs.window_base,
        cs.window_limit,
        cs.frame_address,
        cs.frame_length,
        cs.slices_log2,
        cs.slice_index,
        cs.rows,
        cs.bin_cap,
        cs.region_bytes,
        cs.image_address,
        cs.watchdog_limit,
        cs.latency_fixed,
        cs.dead_after,
        cs.lane_mode,
        cs.neighbor_mode,
        cs.stop_valid,
        cs.stop_row,
        cs.stop_column,
        cs.stop_rank,
        cs.expect_mode,
        cs.status,
        cs.row,
        cs.column,
        cs.rank,
        cs.bytes,
        cs.ctus,
        cs.neighbor_in,
        cs.neighbor_out,
        cs.flags,
        cs.memory_base,
        cs.stop_delay,
        cs.neighbor_all,
        cs.abort_at,
        cs.save_address,
        cs.suspend_at,
        cs.groups,
        cs.save_words,
        cs.suspend_group,
        cs.suspend_fault
    );
    ok = (n == 41);
  endtask

  task automatic reset_engine();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic check(string what, longint value, longint expected);
    if (value != expected) begin
      $error("%s: %s is %0d, expected %0d", cs.name, what, value, expected);
      errors++;
    end
  endtask

  task automatic run_case(int number);
    int abort_ctus;
    string file;
    longint done_at;
    int slices;
    int width_columns;
    int records_checked;
    int suspended;
    int first_ends;
    longint fired_at;

    slices = 1 << cs.slices_log2;
    for (int i = 0; i < MAX_BEATS; i++) memory[i] = '0;
    $sformat(file, "memory_%0d.hex", number);
    $readmemh(file, memory, 0, cs.memory_beats - 1);
    $sformat(file, "records_%0d.hex", number);
    if (cs.bytes != 0) $readmemh(file, expected_records, 0, int'(cs.bytes / 8) - 1);
    $sformat(file, "neighbor_in_%0d.hex", number);
    if (cs.neighbor_in != 0) $readmemh(file, neighbor_in, 0, cs.neighbor_in - 1);
    $sformat(file, "neighbor_out_%0d.hex", number);
    if (cs.neighbor_all != 0) $readmemh(file, neighbor_out, 0, cs.neighbor_all - 1);
    $sformat(file, "save_%0d.hex", number);
    if (cs.save_words != 0) $readmemh(file, expected_saves, 0, cs.save_words * (cs.groups - 2) - 1);

    // Frame width from the header, for the line buffer feed rule
    width_columns = (int'(memory[(cs.frame_address-cs.memory_base)>>5][79:64]) + 63) / 64;
    columns = (width_columns > 0) ? width_columns : 1;

    for (int r = 0; r < REQUESTERS; r++) begin
      pending[r].delete();
      last_due[r] = 0;
    end
    accepted_reads = 0;
    context_reads = 0;
    image_requests = 0;
    header_done_cycle = -1;
    lane_count = 0;
    save_count = 0;
    suspend_done_seen = 0;
    seek_count = 0;
    suspended = 0;
    first_ends = 0;
    lane_ends = 0;
    lane_after_end = 0;
    out_count = 0;
    in_sent = 0;
    above_pops = 0;
    in_done_cycle = -1;
    ahead = 0;
    ahead_max = 0;
    committed_ctus_seen = 0;
    bins_total = 0;
    run_start = -1;
    last_commit = -1;
    tree_held = 0;
    for (int p = 0; p < 5; p++) begin
      part_bins_total[p] = 0;
      part_active[p] = 0;
      part_idle[p] = 0;
      part_waiting[p] = 0;
      part_bits[p] = 0;
      part_starved[p] = 0;
      part_blocked[p] = 0;
    end
    context_issue_at = (cs.slice_index != 0) ? 100 + int'($urandom_range(500)) : -1;
    // The previous engine of a suspended gang stops at the end of its row of
    // the group
    feed_limit = (cs.suspend_group != 0) ? cs.suspend_group * columns : cs.neighbor_in;
    if ((cs.flags & GANG_STALL) != 0) feed_limit = 0;
    feed_from = ((cs.flags & GANG_WAIT) != 0) ? longint'(GANG_WAIT_CYCLES) : 0;
    s_neighbor_to_line_buffer <= (cs.neighbor_mode != NEIGHBOR_FIFO);

    // Start the slice
    @(posedge clk);
    case_start <= cycle + 1;
    case_active <= 1'b1;
    start_valid <= 1'b1;
    start_channel <= 4'(number);
    start_frame_address <= cs.frame_address;
    start_frame_length <= cs.frame_length;
    start_slices_log2 <= 2'(cs.slices_log2);
    start_slice_index <= 3'(cs.slice_index);
    start_rows <= 7'(cs.rows);
    start_bin_cap <= 20'(cs.bin_cap);
    start_region_bytes <= 32'(cs.region_bytes);
    start_first <= (cs.slice_index == 0);
    start_gang_mask <= NE'((1 << slices) - 1);
    start_gang_base <= 3'd0;
    watchdog_limit <= 32'(cs.watchdog_limit);
    start_resume <= 1'b0;
    start_save_address <= cs.save_address;
    @(posedge clk);
    start_valid <= 1'b0;

    if (cs.suspend_at != 0) suspend_and_resume(suspended, first_ends);

    // Wait for the end
    repeat (3) @(posedge clk);
    if (cs.abort_at != 0) begin
      while (case_cycle < longint'(cs.abort_at)) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      abort_ctus = int'(committed_ctus_seen);
    end
    if (cs.expect_mode == EXPECT_WATCHDOG) begin
      while (!(error_valid && error_status == `JK_STATUS_WATCHDOG) && !slice_done) @(posedge clk);
      fired_at = case_cycle;
      repeat (20) @(posedge clk);
    end else begin
      while (!slice_done) @(posedge clk);
      repeat (50) @(posedge clk);
    end
    done_at = case_cycle;
    if (error_valid) begin
      $display("case %s: engine error status %0d at (%0d, %0d) rank %0d", cs.name, error_status,
               error_row, error_column, error_rank);
    end

    // Status and location
    // The gang's first engine checks the table entries of every slice
    check("header_error", longint'(header_error),
          longint'(cs.expect_mode == EXPECT_HEADER || cs.expect_mode == EXPECT_GANG_HEADER));
    check("header_done", longint'(header_done), 1);
    case (cs.expect_mode)
      EXPECT_NONE, EXPECT_HEADER, EXPECT_ABORT: check("error_valid", longint'(error_valid), 0);
      EXPECT_OWN: begin
        check("error_valid", longint'(error_valid), 1);
        check("error_status", longint'(error_status), cs.status);
        check("error_row", longint'(error_row), cs.row);
        check("error_column", longint'(error_column), cs.column);
        check("error_rank", longint'(error_rank), cs.rank);
      end
      EXPECT_RESTORE: begin
        check("error_valid", longint'(error_valid), 1);
        check("error_status", longint'(error_status), `JK_STATUS_RESTORE);
        check("error_row", longint'(error_row), 0);
        check("error_column", longint'(error_column), 0);
        check("error_rank", longint'(error_rank), 0);
        check("lane_end pulses", lane_ends, 1);
        check("records after the failed restore", longint'(lane_count) * 8, boundary_bytes);
        check("busy", longint'(busy), 0);
      end
      EXPECT_GANG_HEADER: begin
        check("error_valid", longint'(error_valid), 0);
        check("context image reads", context_reads, 0);
        check("image load turn requests", image_requests, 0);
      end
      EXPECT_OTHER: begin
        if (error_valid && ({error_row, error_column, error_rank} <
                            {7'(cs.row), 7'(cs.column), 3'(cs.rank)})) begin
          $error("%s: own error at (%0d, %0d) rank %0d before the frame's", cs.name, error_row,
                 error_column, error_rank);
          errors++;
        end
      end
      default: begin
        check("error_status", longint'(error_status), `JK_STATUS_WATCHDOG);
        check("error_rank", longint'(error_rank), 5);
        // A stalled gang fires one limit after its last progress, give or
        // take the registered gang-wide OR
        if ((cs.flags & GANG_STALL) != 0 &&
            (fired_at < longint'(GANG_WAIT_CYCLES) + cs.watchdog_limit ||
             fired_at > longint'(GANG_WAIT_CYCLES) + cs.watchdog_limit + 16)) begin
          $error("%s: watchdog fired at cycle %0d, the gang progressed until cycle %0d", cs.name,
                 fired_at, GANG_WAIT_CYCLES);
          errors++;
        end
      end
    endcase

    // An abort commits nothing more; the counts are then the scheduler's to clear
    if (cs.expect_mode == EXPECT_ABORT) begin
      check("CTUs committed after the abort", longint'(committed_ctus_seen), longint'(abort_ctus));
      check("lane_end pulses", lane_ends, 1);
      check("busy", longint'(busy), 0);
    end

    // Counts, records and neighbor words of the committed CTUs
    if (cs.expect_mode != EXPECT_WATCHDOG && cs.expect_mode != EXPECT_ABORT &&
        cs.expect_mode != EXPECT_RESTORE) begin
      check("committed_bytes", longint'(committed_bytes), cs.bytes);
      check("committed_ctus", longint'(committed_ctus), cs.ctus);
      check("lane_end pulses", lane_ends, 1);
      check("first run lane_end pulses", first_ends, suspended);
      check("records after lane_end", lane_after_end, 0);
      check("busy", longint'(busy), 0);
      if (longint'(lane_count) * 8 > cs.region_bytes) begin
        $error("%s: %0d records passed, past the region of %0d bytes", cs.name, lane_count,
               cs.region_bytes);
        errors++;
      end
      if (lane_count < int'(cs.bytes / 8)) begin
        $error("%s: %0d records passed, %0d committed", cs.name, lane_count, cs.bytes / 8);
        errors++;
      end
      records_checked = 0;
      for (int i = 0; i < int'(cs.bytes / 8) && i < lane_count; i++) begin
        if (lane_records[i] != expected_records[i]) begin
          if (records_checked < 5) begin
            $error("%s: record %0d is %h, expected %h", cs.name, i, lane_records[i],
                   expected_records[i]);
          end
          records_checked++;
          errors++;
        end
      end
      if (out_count < cs.neighbor_out) begin
        $error("%s: %0d neighbor words sent, %0d committed", cs.name, out_count, cs.neighbor_out);
        errors++;
      end
    end
    if ((cs.flags & CHECK_RUN_AHEAD) != 0) check("partition 0 lead over the commits", ahead_max, 4);
    if (ahead_max > 4) begin
      $error("%s: partition 0 ran %0d CTUs ahead of the commits", cs.name, ahead_max);
      errors++;
    end

    $display("case %s: %0d cycles, %0d bins, %0d records, lead %0d", cs.name, done_at, bins_total,
             lane_count, ahead_max);
    if ((cs.flags & REPORT_RATE) != 0) report_rate();
    if ((cs.flags & REPORT_BUDGET) != 0) report_budget();
    if ((cs.flags & REPORT_TREE) != 0) report_tree();

    // The engine is reused only once every read addressed to it has returned,
    // the image reads of the gang's first engine included
    if (cs.expect_mode != EXPECT_WATCHDOG) begin
      while (reads_pending() || first_load_pending()) @(posedge clk);
    end
    case_active <= 1'b0;
    @(posedge clk);
    if (cs.expect_mode == EXPECT_WATCHDOG) reset_engine();
  endtask

  // ===========================================================================
  // Suspension and resume
  // ===========================================================================
  // The request goes in once suspend_at CTUs have committed. A boundary that
  // the engine takes is checked against the model's save words of its group,
  // which are then written to memory and read back by a fresh start.
  task automatic suspend_and_resume(output int suspended, output int first_ends);
    int answered;
    int take;
    int group;
    int base;
    int mismatches;
    longint index;
    logic [39:0] byte_address;
    suspended = 0;
    first_ends = 0;
    repeat (3) @(posedge clk);
    while (committed_ctus_seen < longint'(cs.suspend_at) && !slice_done) @(posedge clk);
    if (slice_done) begin
      $error("%s: slice ended before %0d commits", cs.name, cs.suspend_at);
      errors++;
      return;
    end
    if (cs.suspend_group != 0) begin
      // Not the first engine: the group comes from the first one's answer
      take = 1;
      group = cs.suspend_group - 1;
    end else begin
      suspend_request <= 1'b1;
      @(posedge clk);
      suspend_request <= 1'b0;
      answered = 0;
      for (int wait_cycles = 0; wait_cycles < 5 && !answered; wait_cycles++) begin
        @(posedge clk);
        if (suspend_answer_valid) begin
          answered = 1;
          take = int'(suspend_answer_take);
          group = int'(suspend_answer_group);
        end
      end
      if (!answered) begin
        $error("%s: no answer to the suspension request", cs.name);
        errors++;
        return;
      end
      $display("case %s: request after %0d commits answered with group %0d, %s", cs.name,
               committed_ctus_seen, group, take ? "taken" : "lapsed");
      check("answer take", take, longint'(group + 3 <= cs.groups));
      if (!take) return;
    end

    // The scheduler passes the group to every engine of the gang
    suspend_group_valid <= 1'b1;
    suspend_group <= 8'(group);
    @(posedge clk);
    suspend_group_valid <= 1'b0;

    // An abort in the save: no suspension, the slice ends with its counts at
    // the boundary and one lane end
    if (cs.suspend_fault == FAULT_ABORT_IN_SAVE) begin
      while (save_count < 40 && !slice_done) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      while (!slice_done) @(posedge clk);
      repeat (20) @(posedge clk);
      check("suspension after the abort", longint'(suspend_done_seen), 0);
      check("committed_bytes at the abort", longint'(committed_bytes),
            longint'(expected_saves[group*cs.save_words+128][31:0]));
      check("committed_ctus at the abort", longint'(committed_ctus),
            longint'(expected_saves[group*cs.save_words+128][47:32]));
      check("save words before the abort ended the lane", longint'(save_count < cs.save_words), 1);
      return;
    end

    while (!suspend_done && !slice_done) @(posedge clk);
    if (!suspend_done) begin
      $error("%s: slice ended instead of suspending", cs.name);
      errors++;
      return;
    end
    while (reads_pending()) @(posedge clk);
    repeat (20) @(posedge clk);

    // Save words, word by word
    base = group * cs.save_words;
    check("save words", save_count, cs.save_words);
    mismatches = 0;
    for (int i = 0; i < save_count && i < cs.save_words; i++) begin
      if (lane_saves[i] != expected_saves[base+i][100:0]) begin
        if (mismatches < 8) begin
          $error("%s: save word %0d is %h at %h, expected %h at %h", cs.name, i,
                 lane_saves[i][63:0], lane_saves[i][100:64], expected_saves[base+i][63:0],
                 expected_saves[base+i][100:64]);
        end
        mismatches++;
        errors++;
      end
    end
    check("records before the boundary", longint'(lane_count) * 8,
          longint'(expected_saves[base+128][31:0]));
    check("lane_end pulses at the suspension", lane_ends, 1);
    check("slice_done while suspended", longint'(slice_done), 0);

    // The save area goes to memory as the record writer would put it
    for (int i = 0; i < save_count && i < MAX_WORDS; i++) begin
      byte_address = {lane_saves[i][100:64], 3'b000};
      index = longint'((byte_address - cs.memory_base) >> 5);
      memory[index][64*byte_address[4:3]+:64] = lane_saves[i][63:0];
    end
    if (cs.memory_beats < int'(index) + 1) cs.memory_beats = int'(index) + 1;

    // A poisoned line of the context block fails the resume
    boundary_bytes = longint'(expected_saves[base+128][31:0]);
    if (cs.suspend_fault == FAULT_SAVE_POISONED) begin
      byte_address = {lane_saves[40][100:64], 3'b000};
      index = longint'((byte_address - cs.memory_base) >> 5);
      memory[index][259:256] = 4'(`JK_STATUS_READ);
    end

    // Resume on the same engine
    suspended = 1;
    first_ends = lane_ends;
    lane_ends = 0;
    lane_after_end = 0;
    ahead = 0;
    feed_limit = cs.neighbor_in;
    if (cs.slice_index != 0) context_issue_at = int'(case_cycle) + 100 + int'($urandom_range(500));
    @(posedge clk);
    start_valid <= 1'b1;
    start_resume <= 1'b1;
    @(posedge clk);
    start_valid <= 1'b0;
    start_resume <= 1'b0;
    if (cs.suspend_fault == FAULT_SAVE_POISONED) return;
    while (seek_count == 0 && !slice_done) @(posedge clk);
    check("seek words", seek_count, 1);
    check("seek offset", longint'(seek_word[31:0]), longint'(expected_saves[base+128][31:0]));
  endtask

  // Inputs and outputs seen at the engine level; partition 3's input is
  // inside its wrapper
  function automatic logic part_input_empty(int p);
    case (p)
      1: return !dut.prediction_cu_valid;
      2: return !dut.transform_cu_valid;
      4: return !dut.level_token_valid;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic part_output_full(int p);
    case (p)
      0: return dut.tree_cu_valid && !dut.tree_cu_ready;
      1: return dut.prediction_record_valid && !dut.prediction_record_ready;
      3: return dut.significance_token_valid && !dut.significance_token_ready;
      4: return dut.level_record_valid && !dut.level_record_ready;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic reads_pending();
    for (int r = 0; r < REQUESTERS; r++) if (pending[r].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Started, or due to start, and not finished
  function automatic logic first_load_pending();
    if (context_issue_at < 0) return 1'b0;
    return (case_cycle <= longint'(context_issue_at) + 1) || !first_load_done;
  endfunction

  task automatic report_rate();
    longint run_cycles;
    run_cycles = last_commit - run_start + 1;
    $display("rate %s: engine %.3f bins/cycle over %0d cycles from slice start to last commit",
             cs.name, real'(bins_total) / real'(run_cycles), run_cycles);
    for (int p = 0; p < 5; p++) begin
      $display(
          "rate %s: partition %0d %.3f bins/cycle, %.3f bits/cycle, %0d bins, %0d active cycles",
          cs.name, p, real'(part_bins_total[p]) / real'(run_cycles),
          real'(part_bits[p]) / real'(run_cycles), part_bins_total[p], part_active[p]);
      $display(
          "rate %s: partition %0d stalls: %0d cycles without a bin, %0d with no bits, %0d with input empty, %0d with output full",
          cs.name, p, part_idle[p], part_waiting[p], part_starved[p], part_blocked[p]);
    end
  endtask

  // One line against the budget, which the top-level throughput test turns
  // into its pass mark; here it is reported only
  task automatic report_budget();
    longint run_cycles;
    real rate;
    real margin;
    run_cycles = last_commit - run_start + 1;
    rate = real'(bins_total) / real'(run_cycles);
    margin = 100.0 * (rate / ENGINE_BUDGET - 1.0);
    $display(
        "budget %s: engine %.3f bins/cycle against the %.2f budget, %s%.1f%%, %0d frame bytes per CTU",
        cs.name, rate, ENGINE_BUDGET, margin < 0.0 ? "-" : "+", margin < 0.0 ? -margin : margin,
        cs.ctus == 0 ? 0 : cs.frame_length / cs.ctus);
  endtask

  // Partition 0's share of the bins, its idle cycles and the cycles its
  // consumers wait on it
  task automatic report_tree();
    longint run_cycles;
    run_cycles = last_commit - run_start + 1;
    $display(
        "tree %s: partition 0 decodes %.1f%% of the bins, %0d of %0d cycles active, %0d without a bin (%0d held at the four-CTU lead, %0d output full, %0d without bits)",
        cs.name, 100.0 * real'(part_bins_total[0]) / real'(bins_total), part_active[0], run_cycles,
        part_idle[0], tree_held, part_blocked[0], part_waiting[0]);
    $display(
        "tree %s: partitions 1 and 2 wait %0d and %0d cycles with no CU descriptor, %.1f%% and %.1f%% of the run",
        cs.name, part_starved[1], part_starved[2],
        100.0 * real'(part_starved[1]) / real'(run_cycles),
        100.0 * real'(part_starved[2]) / real'(run_cycles));
  endtask

`ifdef JK_SE_WAVES
  initial begin
    $dumpfile("se.vcd");
    $dumpvars(0, dut);
  end
`endif

  initial begin
    int fd;
    int ok;
    int number;
    fd = $fopen("cases.txt", "r");
    if (fd == 0) $fatal(1, "cases.txt not found");
    reset_engine();
    number = 0;
    while (!$feof(
        fd
    )) begin
      read_case(fd, ok);
      if (!ok) break;
      run_case(number);
      number++;
    end
    $fclose(fd);
    if (number == 0) $fatal(1, "no case was read");
    $display("%0d cases run", number);
    if (errors == 0) $display("TEST PASSED");
    else $display("%0d checks failed", errors);
    $finish;
  end

endmodule

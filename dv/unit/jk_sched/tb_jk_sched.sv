// =============================================================================
// tb_jk_sched.sv
// Scheduler test with behavioral engines, memory and record writer
// =============================================================================

`include "jk_defs.vh"

`ifndef TB_ENGINES
`define TB_ENGINES 8
`endif

module tb_jk_sched;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam NE = `TB_ENGINES;
  localparam NC = 4;
  localparam GANG_LOG2 = (NE >= 8) ? 3 : (NE >= 4) ? 2 : (NE >= 2) ? 1 : 0;
  localparam longint CYCLE_LIMIT = 8000000;

  // Status codes and locations
  localparam int OK = 0, DESC = 1, HEADER = 2, WINDOW = 3, READ = 4, SYNTAX = 5, OVERRUN = 6;
  localparam int TERMINATE = 7, BINCAP = 8, BUDGET = 9, WRITE = 10, WATCHDOG = 11;
  localparam int RESTORE = 12;
  localparam int LOCATION_SLICE = 5, LOCATION_FRAME = 6, LOCATION_NONE = 7;

  // ---------------------------------------------------------------------------
  // Clock, reset, cycle count
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  class Frame;
    int channel;
    int slices_log2;
    int rows;
    longint budget;
    longint address;
    longint length;
    int tag;
    bit poison;
    int index;
    longint start;
    longint size;
    bit desc;
    // per slice behaviour
    int duration[8];
    bit error_valid[8];
    int error_time[8];
    int error_row[8];
    int error_column[8];
    int error_rank[8];
    int error_status[8];
    bit header_error[8];
    bit watchdog[8];
    bit lane_failed[8];
    int write_fail_time[8];
    int bytes[8];
    int ctus[8];
    int completion_failures;
    // suspension behaviour of the first engine and the gang
    int ready_after;
    bit answer_take;
    int answer_delay;
    int answer_group;
    longint remaining;
    int save_delay;
    bit save_failed[8];
    bit save_error[8];
    bit restore_error[8];
    // suspension observed
    int requests;
    int suspensions;
    int resumes;
    bit away;
    int remain[8];
    int resume_base;
    // observed
    int attempts;
    bit started;
    bit visible;
    bit retired;
    bit expect_visible;
    bit expect_stop;
    int engines_done;
    longint start_cycle;
    int start_base;
    longint last_done;
    longint retire_cycle;
    longint fail_cycle;
  endclass

  Frame                           frames                [ $];
  Frame                           frame_by_tag          [int];
  Frame                           frame_by_address      [longint];
  Frame                           order                 [NC]      [$];
  int                             next_tag = 1;

  // ---------------------------------------------------------------------------
  // Configuration, played by the testbench as the registers
  // ---------------------------------------------------------------------------
  reg                             run;
  reg   [                 NC-1:0] channel_enable;
  reg   [                   31:0] watchdog_limit;
  reg   [    NC*`JK_WEIGHT_W-1:0] weight;
  reg   [   NC*`JK_BIN_CAP_W-1:0] bin_cap;
  reg   [              NC*40-1:0] desc_base;
  reg   [               NC*4-1:0] desc_size_log2;
  reg   [              NC*16-1:0] desc_producer;
  reg   [              NC*32-1:0] out_consumer;
  reg   [                 NC-1:0] desc_consumer_write;
  reg   [                 NC-1:0] out_producer_write;
  reg   [                   31:0] config_write_value;
  reg   [`JK_MAX_CHANNELS*28-1:0] window_base;
  reg   [`JK_MAX_CHANNELS*28-1:0] window_limit;
  reg   [ `JK_MAX_CHANNELS*5-1:0] ring_size_log2;
  reg   [                 NC-1:0] channel_preempt;
  reg   [`JK_MAX_CHANNELS*28-1:0] save_base;
  reg   [                   31:0] preempt_threshold;
  wire  [                 NC-1:0] suspend_count_increment;

  wire  [              NC*16-1:0] desc_consumer;
  wire  [              NC*32-1:0] out_producer;
  wire  [                 NC-1:0] channel_busy;
  wire  [                 NC-1:0] channel_stopped;
  wire  [                 NE-1:0] engine_busy;
  wire                            retire_valid;
  wire  [                    3:0] retire_channel;
  wire                            retire_failed;
  wire                            visible_valid;
  wire  [                    3:0] visible_channel;
  wire  [                   31:0] visible_tag;
  wire  [                   31:0] visible_status;
  wire                            stop_valid;
  wire  [                    3:0] stop_channel;
  wire  [                   31:0] stop_tag;
  wire  [                   31:0] stop_status;
  wire  [               NC*9-1:0] count_bins;
  wire  [               NC*4-1:0] count_engines;
  wire                            head_valid;
  wire  [                    3:0] head_channel;
  wire  [                    1:0] head_slices_log2;
  wire                            reserve_valid;
  wire  [                    3:0] reserve_channel;
  wire  [                 NE-1:0] reserve_engines;

  // Memory side
  wire                            m_read_valid;
  reg                             m_read_ready;
  wire  [                   39:0] m_read_address;
  wire                            m_read_beats;
  wire  [                    3:0] m_read_channel;
  reg                             return_valid;
  reg   [                    2:0] return_kind;
  reg   [                  255:0] return_data;
  reg                             return_poison;
  reg   [                 NE-1:0] engine_reads_idle;

  // Engines
  wire  [                 NE-1:0] start_valid;
  wire  [               NE*4-1:0] start_channel;
  wire  [              NE*40-1:0] start_frame_address;
  wire  [              NE*32-1:0] start_frame_length;
  wire  [               NE*2-1:0] start_slices_log2;
  wire  [               NE*3-1:0] start_slice_index;
  wire  [               NE*7-1:0] start_rows;
  wire  [              NE*20-1:0] start_bin_cap;
  wire  [              NE*32-1:0] start_region_bytes;
  wire  [                 NE-1:0] start_first;
  wire  [              NE*NE-1:0] start_gang_mask;
  wire  [               NE*3-1:0] start_gang_base;
  wire  [              NE*32-1:0] start_watchdog_limit;
  wire  [                 NE-1:0] start_resume;
  wire  [              NE*40-1:0] start_save_address;
  wire  [                 NE-1:0] suspend_request;
  wire  [                 NE-1:0] suspend_group_valid;
  wire  [               NE*8-1:0] suspend_group;
  reg   [                 NE-1:0] suspend_ready;
  reg   [              NE*35-1:0] remaining_bits;
  reg   [                 NE-1:0] suspend_answer_valid;
  reg   [                 NE-1:0] suspend_answer_take;
  reg   [               NE*8-1:0] suspend_answer_group;
  reg   [                 NE-1:0] suspend_done;
  wire  [                 NE-1:0] frame_abort;
  wire  [                 NE-1:0] frame_stop_valid;
  wire  [               NE*7-1:0] frame_stop_row;
  wire  [               NE*7-1:0] frame_stop_column;
  wire  [               NE*3-1:0] frame_stop_rank;
  reg   [                 NE-1:0] header_error;
  reg   [                 NE-1:0] error_valid;
  reg   [               NE*4-1:0] error_status;
  reg   [               NE*7-1:0] error_row;
  reg   [               NE*7-1:0] error_column;
  reg   [               NE*3-1:0] error_rank;
  reg   [                 NE-1:0] slice_done;
  reg   [              NE*32-1:0] committed_bytes;
  reg   [              NE*16-1:0] committed_ctus;
  reg   [               NE*6-1:0] bins_decoded;
  wire  [                 NE-1:0] engine_owned;
  wire  [               NE*3-1:0] engine_gang_base;
  wire  [               NE*2-1:0] engine_gang_size_log2;

  // Record writer
  wire  [                 NE-1:0] region_valid;
  wire  [               NE*4-1:0] region_channel;
  wire  [              NE*32-1:0] region_offset;
  wire  [              NE*32-1:0] region_bytes;
  reg   [                 NE-1:0] lane_done;
  reg   [                 NE-1:0] lane_failed;
  wire                            completion_valid;
  reg                             completion_ready;
  wire  [                    3:0] completion_channel;
  wire  [                   31:0] completion_offset;
  wire  [                  511:0] completion_data;
  reg                             completion_done;
  reg                             completion_failed;

  jk_sched #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(NC)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .run                  (run),
      .channel_enable       (channel_enable),
      .watchdog_limit       (watchdog_limit),
      .weight               (weight),
      .bin_cap              (bin_cap),
      .desc_base            (desc_base),
      .desc_size_log2       (desc_size_log2),
      .desc_producer        (desc_producer),
      .out_consumer         (out_consumer),
      .desc_consumer_write  (desc_consumer_write),
      .out_producer_write   (out_producer_write),
      .config_write_value   (config_write_value),
      .window_base          (window_base),
      .window_limit         (window_limit),
      .ring_size_log2       (ring_size_log2),
      .channel_preempt      (channel_preempt),
      .save_base            (save_base),
      .preempt_threshold    (preempt_threshold),
      .desc_consumer        (desc_consumer),
      .out_producer         (out_producer),
      .channel_busy         (channel_busy),
      .channel_stopped      (channel_stopped),
      .engine_busy          (engine_busy),
      .retire_valid         (retire_valid),
      .retire_channel       (retire_channel),
      .retire_failed        (retire_failed),
      .visible_valid        (visible_valid),
      .visible_channel      (visible_channel),
      .visible_tag          (visible_tag),
      .visible_status       (visible_status),
      .stop_valid           (stop_valid),
      .stop_channel         (stop_channel),
      .stop_tag             (stop_tag),
      .stop_status          (stop_status),
      .count_bins           (count_bins),
      .count_engines        (count_engines),
      .suspend_count_increment(suspend_count_increment),
      .head_valid           (head_valid),
      .head_channel         (head_channel),
      .head_slices_log2     (head_slices_log2),
      .reserve_valid        (reserve_valid),
      .reserve_channel      (reserve_channel),
      .reserve_engines      (reserve_engines),
      .m_read_valid         (m_read_valid),
      .m_read_ready         (m_read_ready),
      .m_read_address       (m_read_address),
      .m_read_beats         (m_read_beats),
      .m_read_channel       (m_read_channel),
      .return_valid         (return_valid),
      .return_kind          (return_kind),
      .return_data          (return_data),
      .return_poison        (return_poison),
      .engine_reads_idle    (engine_reads_idle),
      .start_valid          (start_valid),
      .start_channel        (start_channel),
      .start_frame_address  (start_frame_address),
      .start_frame_length   (start_frame_length),
      .start_slices_log2    (start_slices_log2),
      .start_slice_index    (start_slice_index),
      .start_rows           (start_rows),
      .start_bin_cap        (start_bin_cap),
      .start_region_bytes   (start_region_bytes),
      .start_first          (start_first),
      .start_resume         (start_resume),
      .start_save_address   (start_save_address),
      .start_gang_mask      (start_gang_mask),
      .start_gang_base      (start_gang_base),
      .start_watchdog_limit (start_watchdog_limit),
      .frame_abort          (frame_abort),
      .frame_stop_valid     (frame_stop_valid),
      .frame_stop_row       (frame_stop_row),
      .frame_stop_column    (frame_stop_column),
      .frame_stop_rank      (frame_stop_rank),
      .header_error         (header_error),
      .error_valid          (error_valid),
      .error_status         (error_status),
      .error_row            (error_row),
      .error_column         (error_column),
      .error_rank           (error_rank),
      .slice_done           (slice_done),
      .committed_bytes      (committed_bytes),
      .committed_ctus       (committed_ctus),
      .bins_decoded         (bins_decoded),
      .suspend_request      (suspend_request),
      .suspend_group_valid  (suspend_group_valid),
      .suspend_group        (suspend_group),
      .suspend_ready        (suspend_ready),
      .remaining_bits       (remaining_bits),
      .suspend_answer_valid (suspend_answer_valid),
      .suspend_answer_take  (suspend_answer_take),
      .suspend_answer_group (suspend_answer_group),
      .suspend_done         (suspend_done),
      .engine_owned         (engine_owned),
      .engine_gang_base     (engine_gang_base),
      .engine_gang_size_log2(engine_gang_size_log2),
      .region_valid         (region_valid),
      .region_channel       (region_channel),
      .region_offset        (region_offset),
      .region_bytes         (region_bytes),
      .lane_done            (lane_done),
      .lane_failed          (lane_failed),
      .completion_valid     (completion_valid),
      .completion_ready     (completion_ready),
      .completion_channel   (completion_channel),
      .completion_offset    (completion_offset),
      .completion_data      (completion_data),
      .completion_done      (completion_done),
      .completion_failed    (completion_failed)
  );

  // ---------------------------------------------------------------------------
  // Reference rules, written from the interface specification
  // ---------------------------------------------------------------------------
  function automatic longint region_of(int rows, int slices_log2, longint budget, int slice);
    int count;
    longint slice_rows;
    count = 1 << slices_log2;
    slice_rows = (rows > slice) ? (rows - slice + count - 1) / count : 0;
    return ((slice_rows * budget + 63) / 64) * 64;
  endfunction

  function automatic longint reservation_of(Frame f);
    longint total;
    total = 64;
    for (int s = 0; s < (1 << f.slices_log2); s++)
    total += region_of(f.rows, f.slices_log2, f.budget, s);
    return total;
  endfunction

  function automatic longint window_low(int channel);
    return longint'(window_base[channel*28+:28]) << 12;
  endfunction

  function automatic longint window_high(int channel);
    return ((longint'(window_limit[channel*28+:28]) + 1) << 12) - 1;
  endfunction

  function automatic bit descriptor_bad(Frame f);
    int count;
    count = 1 << f.slices_log2;
    if (f.poison) return 1;
    if (f.address % 64 != 0) return 1;
    if (f.slices_log2 > GANG_LOG2) return 1;
    if (f.rows < 1 || f.rows > 68) return 1;
    if (f.budget == 0) return 1;
    if (f.length < 64 + 40 * count) return 1;
    if (f.address < window_low(f.channel) || f.address + f.length - 1 > window_high(f.channel))
      return 1;
    if (reservation_of(f) > (longint'(1) << ring_size_log2[f.channel*5+:5])) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] status_word(int status, int location, int row, int column,
                                            int slices_log2, int slice);
    bit [31:0] word;
    word = 0;
    word[3:0] = status;
    word[6:4] = location;
    word[14:8] = row;
    word[22:16] = column;
    word[25:24] = slices_log2;
    word[29:27] = slice;
    return word;
  endfunction

  function automatic bit zero_counts(Frame f);
    bit [31:0] word;
    word = expected_status(f);
    return word[3:0] == DESC || word[3:0] == HEADER || word[3:0] == WRITE ||
        word[3:0] == WATCHDOG || word[3:0] == RESTORE;
  endfunction

  function automatic bit [31:0] expected_status(Frame f);
    int count;
    int best;
    count = 1 << f.slices_log2;
    // A poisoned descriptor reports no field of its beat
    if (f.desc) return status_word(DESC, LOCATION_FRAME, 0, 0, f.poison ? 0 : f.slices_log2, 0);
    for (int s = 0; s < count; s++)
    if (f.lane_failed[s] || f.save_failed[s])
      return status_word(WRITE, LOCATION_SLICE, 0, 0, f.slices_log2, s);
    for (int s = 0; s < count; s++)
    if (f.restore_error[s] && f.resumes > 0)
      return status_word(RESTORE, LOCATION_FRAME, 0, 0, f.slices_log2, 0);
    for (int s = 0; s < count; s++)
    if (f.watchdog[s]) return status_word(WATCHDOG, LOCATION_SLICE, 0, 0, f.slices_log2, s);
    for (int s = 0; s < count; s++)
    if (f.header_error[s]) return status_word(HEADER, LOCATION_FRAME, 0, 0, f.slices_log2, 0);
    best = -1;
    for (int s = 0; s < count; s++) begin
      if (f.error_valid[s]) begin
        if (best < 0 || error_key(f, s) < error_key(f, best)) best = s;
      end
    end
    if (best >= 0) begin
      return status_word(
          f.error_status[best],
          f.error_rank[best],
          f.error_row[best],
          f.error_column[best],
          f.slices_log2,
          f.error_row[best] % count
      );
    end
    return status_word(OK, LOCATION_NONE, 0, 0, f.slices_log2, 0);
  endfunction

  function automatic int expected_tag(Frame f);
    return f.poison ? 0 : f.tag;
  endfunction

  function automatic int error_key(Frame f, int s);
    return (f.error_row[s] << 10) | (f.error_column[s] << 3) | f.error_rank[s];
  endfunction

  // ---------------------------------------------------------------------------
  // Frame construction and posting
  // ---------------------------------------------------------------------------
  bit [255:0] descriptor_memory[longint];
  bit poison_memory[longint];
  int reads_of[longint];
  longint read_queue_address[$];
  longint read_queue_due[$];
  int read_latency_extra = 0;
  longint allocation[NC];
  int posted[NC];
  longint bitstream_next[NC];

  function automatic Frame new_frame(int channel, int slices_log2, int rows, longint budget);
    Frame f;
    int   count;
    f = new();
    f.channel = channel;
    f.slices_log2 = slices_log2;
    f.rows = rows;
    f.budget = budget;
    f.address = bitstream_next[channel];
    bitstream_next[channel] += 64'h10000;
    f.length = 4096;
    f.tag = next_tag;
    next_tag++;
    count = 1 << slices_log2;
    for (int s = 0; s < 8; s++) begin
      f.duration[s] = 60 + $urandom_range(0, 900);
      f.error_valid[s] = 0;
      f.header_error[s] = 0;
      f.watchdog[s] = 0;
      f.lane_failed[s] = 0;
      f.write_fail_time[s] = 0;
      f.bytes[s] = (s < count) ? 8 * $urandom_range(0, 200) : 0;
      f.ctus[s] = (s < count) ? $urandom_range(0, 600) : 0;
    end
    f.completion_failures = 0;
    f.fail_cycle = -1;
    f.expect_visible = 1;
    f.ready_after = 0;
    f.answer_take = 1;
    f.answer_delay = 2;
    f.answer_group = 3;
    f.remaining = 0;
    f.save_delay = 40;
    for (int s = 0; s < 8; s++) begin
      f.save_failed[s] = 0;
      f.save_error[s] = 0;
      f.restore_error[s] = 0;
    end
    return f;
  endfunction

  task automatic post(Frame f);
    longint entry_address;
    bit [255:0] entry;
    int channel;
    int entries;
    channel = f.channel;
    entries = 1 << desc_size_log2[channel*4+:4];
    f.index = posted[channel] & 16'hFFFF;
    entry_address = desc_base[channel*40+:40] + 32 * (posted[channel] % entries);
    entry = 0;
    entry[39:0] = f.address;
    entry[95:64] = f.length;
    entry[97:96] = f.slices_log2;
    entry[110:104] = f.rows;
    entry[159:128] = f.budget;
    entry[191:160] = f.tag;
    descriptor_memory[entry_address] = entry;
    poison_memory[entry_address] = f.poison;
    f.desc = descriptor_bad(f);
    f.size = f.desc ? 64 : reservation_of(f);
    f.start = allocation[channel];
    allocation[channel] = (allocation[channel] + f.size) & 64'hFFFF_FFFF;
    frames.push_back(f);
    frame_by_tag[f.tag] = f;
    if (f.poison) frame_by_tag[0] = f;
    frame_by_address[f.address] = f;
    order[channel].push_back(f);
    posted[channel]++;
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor memory
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    m_read_ready  <= ($urandom_range(0, 99) < 70);
    return_valid  <= 1'b0;
    return_poison <= 1'b0;
    return_kind   <= `JK_READ_HEADER;
    return_data   <= {8{$urandom}};
    if (rst_n && m_read_valid && m_read_ready) begin
      if (m_read_beats !== 1'b0) begin
        $error("descriptor read of two beats");
        errors++;
      end
      read_queue_address.push_back(m_read_address);
      read_queue_due.push_back(cycle + $urandom_range(5, 40) + read_latency_extra);
      reads_of[m_read_address]++;
    end
    if (read_queue_due.size() > 0 && read_queue_due[0] <= cycle) begin
      return_valid <= 1'b1;
      return_kind <= `JK_READ_DESCRIPTOR;
      return_data <= descriptor_memory.exists(
          read_queue_address[0]
      ) ? descriptor_memory[read_queue_address[0]] : 256'd0;
      return_poison <= poison_memory.exists(
          read_queue_address[0]
      ) ? poison_memory[read_queue_address[0]] : 1'b0;
      void'(read_queue_address.pop_front());
      void'(read_queue_due.pop_front());
    end else if ($urandom_range(0, 99) < 15) begin
      // Traffic of other requesters on the shared bus
      return_valid  <= 1'b1;
      return_kind   <= ($urandom_range(0, 1) == 0) ? `JK_READ_HEADER : `JK_READ_STREAM_0;
      return_poison <= $urandom_range(0, 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Behavioral engines
  // ---------------------------------------------------------------------------
  Frame engine_frame[NE];
  int engine_slice[NE];
  longint engine_start[NE];
  longint engine_done_at[NE];
  longint engine_idle_at[NE];
  longint engine_lane_at[NE];
  bit engine_active[NE];
  bit engine_aborted[NE];
  bit engine_saving[NE];
  bit engine_parked[NE];
  longint engine_answer_at[NE];
  longint engine_saved_at[NE];
  longint bins_expected[NC];
  longint bins_counted[NC];

  for (genvar e = 0; e < NE; e++) begin : gen_engine
    always @(posedge clk) begin
      Frame f;
      int   s;
      int   bin_count;
      bit   freed;
      freed = 0;
      if (!rst_n) begin
        engine_active[e] <= 0;
        slice_done[e] <= 1'b0;
        header_error[e] <= 1'b0;
        error_valid[e] <= 1'b0;
        engine_reads_idle[e] <= 1'b1;
        lane_done[e] <= 1'b0;
        lane_failed[e] <= 1'b0;
        bins_decoded[e*6+:6] <= 6'd0;
        error_status[e*4+:4] <= 0;
        error_row[e*7+:7] <= 0;
        error_column[e*7+:7] <= 0;
        error_rank[e*3+:3] <= 0;
        committed_bytes[e*32+:32] <= 0;
        committed_ctus[e*16+:16] <= 0;
        suspend_ready[e] <= 1'b0;
        remaining_bits[e*35+:35] <= 35'd0;
        suspend_answer_valid[e] <= 1'b0;
        suspend_answer_take[e] <= 1'b0;
        suspend_answer_group[e*8+:8] <= 8'd0;
        suspend_done[e] <= 1'b0;
      end else if (start_valid[e]) begin
        suspend_ready[e] <= 1'b0;
        suspend_answer_valid[e] <= 1'b0;
        suspend_done[e] <= 1'b0;
        engine_saving[e] = 0;
        engine_parked[e] = 0;
        engine_answer_at[e] = -1;
        engine_saved_at[e] = -1;
        if (!frame_by_address.exists(start_frame_address[e*40+:40])) begin
          $error("engine %0d started with unknown frame address %h", e,
                 start_frame_address[e*40+:40]);
          errors++;
        end else begin
          f = frame_by_address[start_frame_address[e*40+:40]];
          s = start_slice_index[e*3+:3];
          check_start(e, f, s);
          if (start_resume[e] && s == 0) begin
            f.resumes++;
            f.resume_base = e;
          end
          if (!f.started) begin
            f.start_cycle = cycle;
            f.start_base  = e - s;
          end
          f.started = 1;
          engine_frame[e] = f;
          engine_slice[e] = s;
          engine_start[e] = cycle;
          engine_active[e] <= 1;
          engine_aborted[e] = 0;
          engine_done_at[e] = f.watchdog[s] ? -1 : cycle + f.duration[s];
          if (start_resume[e]) begin
            engine_done_at[e] = f.restore_error[s] ? -1 : cycle + f.remain[s];
          end
          remaining_bits[e*35+:35] <= f.remaining;
          engine_idle_at[e] = -1;
          engine_lane_at[e] = -1;
          slice_done[e] <= 1'b0;
          header_error[e] <= 1'b0;
          error_valid[e] <= 1'b0;
          engine_reads_idle[e] <= 1'b0;
          lane_done[e] <= 1'b0;
          lane_failed[e] <= 1'b0;
          committed_bytes[e*32+:32] <= $urandom;
          committed_ctus[e*16+:16] <= $urandom;
        end
      end else if (engine_active[e]) begin
        f = engine_frame[e];
        s = engine_slice[e];
        bins_decoded[e*6+:6] <= 6'd0;
        suspend_answer_valid[e] <= 1'b0;
        suspend_done[e] <= 1'b0;

        // Suspension: the first engine answers, every engine saves, parks
        // and is freed, or is stopped and reports its slice
        suspend_ready[e] <= s == 0 && f.ready_after > 0 && !engine_saving[e] &&
            !engine_parked[e] && engine_done_at[e] > cycle &&
            cycle >= engine_start[e] + f.ready_after;
        if (suspend_request[e]) begin
          f.requests++;
          engine_answer_at[e] = cycle + f.answer_delay - 1;
        end
        if (cycle == engine_answer_at[e]) begin
          suspend_answer_valid[e] <= 1'b1;
          suspend_answer_take[e] <= f.answer_take;
          suspend_answer_group[e*8+:8] <= f.answer_group;
        end
        if (suspend_group_valid[e] && engine_done_at[e] > cycle) begin
          if (suspend_group[e*8+:8] != f.answer_group) begin
            $error("engine %0d: target group %0d, expected %0d", e, suspend_group[e*8+:8],
                   f.answer_group);
            errors++;
          end
          f.remain[s] = engine_done_at[e] - cycle;
          engine_done_at[e] = -1;
          engine_saving[e] = 1;
          engine_saved_at[e] = cycle + f.save_delay + 3 * s;
        end
        if (engine_saving[e] && f.save_error[s] && cycle == engine_saved_at[e] - 10) begin
          error_valid[e] <= 1'b1;
          error_status[e*4+:4] <= f.error_status[s];
          error_row[e*7+:7] <= f.error_row[s];
          error_column[e*7+:7] <= f.error_column[s];
          error_rank[e*3+:3] <= f.error_rank[s];
        end
        if (engine_saving[e] && cycle == engine_saved_at[e]) begin
          suspend_done[e] <= 1'b1;
          engine_saving[e] = 0;
          engine_parked[e] = 1;
          engine_reads_idle[e] <= 1'b1;
          lane_done[e] <= 1'b1;
          lane_failed[e] <= f.save_failed[s];
          if (f.save_failed[s] && f.fail_cycle < 0) f.fail_cycle = cycle;
        end
        if ((engine_saving[e] || engine_parked[e]) && (frame_abort[e] || frame_stop_valid[e])) begin
          engine_saving[e] = 0;
          engine_parked[e] = 0;
          engine_aborted[e] = 1;
          engine_done_at[e] = cycle + 10;
        end else if (engine_parked[e] && !engine_owned[e]) begin
          freed = 1;
          engine_parked[e] = 0;
          engine_active[e] <= 0;
          engine_frame[e] = null;
          suspend_ready[e] <= 1'b0;
          f.away = 1;
          if (s == 0) f.suspensions++;
        end
        if (start_resume[e] === 1'bx) begin
          $error("start_resume unknown");
          errors++;
        end
        if (frame_abort[e] && !engine_aborted[e]) begin
          // A failed write of the gang stops it from the cycle after the
          // failing response
          if (!f.watchdog[s] && !engine_has_watchdog_gang(e) && !engine_gang_ends_suspension(e) &&
              !(f.fail_cycle >= 0 && cycle > f.fail_cycle)) begin
            $error(
                "engine %0d aborted in frame %0d (slice %0d of %0d, started %0d) without a watchdog or a failed write",
                e, f.tag, s, 1 << f.slices_log2, engine_start[e]);
            errors++;
          end
          engine_aborted[e] = 1;
          if (engine_done_at[e] < 0 || engine_done_at[e] > cycle + 10)
            engine_done_at[e] = cycle + 10;
        end
        if (freed || engine_saving[e] || engine_parked[e]) begin
          // saving, waiting to be freed, or freed
        end else if (engine_done_at[e] < 0 || cycle < engine_done_at[e]) begin
          bin_count = $urandom_range(0, 12);
          bins_decoded[e*6+:6] <= bin_count;
          bins_expected[f.channel] += bin_count;
          if (f.header_error[s] && cycle == engine_start[e] + 20) header_error[e] <= 1'b1;
          if (f.error_valid[s] && cycle == engine_start[e] + f.error_time[s]) begin
            error_valid[e] <= 1'b1;
            error_status[e*4+:4] <= f.error_status[s];
            error_row[e*7+:7] <= f.error_row[s];
            error_column[e*7+:7] <= f.error_column[s];
            error_rank[e*3+:3] <= f.error_rank[s];
          end
          if (f.restore_error[s] && start_resume_seen(f) && cycle == engine_start[e] + 20) begin
            error_valid[e] <= 1'b1;
            error_status[e*4+:4] <= RESTORE;
            error_rank[e*3+:3] <= 6;
          end
          if (f.watchdog[s] && cycle == engine_start[e] + (f.error_time[s] > 0 ? f.error_time[s] : 40)) begin
            error_valid[e] <= 1'b1;
            error_status[e*4+:4] <= WATCHDOG;
            error_rank[e*3+:3] <= 5;
          end
          // A record write of the slice fails while it decodes
          if (f.write_fail_time[s] > 0 && cycle == engine_start[e] + f.write_fail_time[s]) begin
            lane_failed[e] <= 1'b1;
            if (f.fail_cycle < 0) f.fail_cycle = cycle;
          end
        end else if (cycle == engine_done_at[e]) begin
          if (cycle > f.last_done) f.last_done = cycle;
          slice_done[e] <= 1'b1;
          committed_bytes[e*32+:32] <= f.bytes[s];
          committed_ctus[e*16+:16] <= f.ctus[s];
          engine_idle_at[e] = cycle + $urandom_range(1, 30);
          engine_lane_at[e] = cycle + $urandom_range(1, 60);
        end else begin
          if (cycle == engine_idle_at[e]) engine_reads_idle[e] <= 1'b1;
          if (cycle == engine_lane_at[e]) begin
            lane_done[e]   <= 1'b1;
            lane_failed[e] <= f.lane_failed[s] || f.save_failed[s];
            if ((f.lane_failed[s] || f.save_failed[s]) && f.fail_cycle < 0) f.fail_cycle = cycle;
          end
        end
      end
    end
  end

  // A frame that fails while it suspends or resumes is ended with an abort
  function automatic bit engine_gang_ends_suspension(int e);
    Frame f;
    f = engine_frame[e];
    for (int s = 0; s < (1 << f.slices_log2); s++) begin
      if (f.save_failed[s] || (f.restore_error[s] && f.resumes > 0)) return 1;
    end
    return 0;
  endfunction

  function automatic bit start_resume_seen(Frame f);
    return f.resumes > 0;
  endfunction

  function automatic bit engine_has_watchdog_gang(int e);
    Frame f;
    f = engine_frame[e];
    for (int s = 0; s < (1 << f.slices_log2); s++) if (f.watchdog[s]) return 1;
    return 0;
  endfunction

  function automatic void check_start(int e, Frame f, int s);
    int count;
    int base;
    longint offset;
    count = 1 << f.slices_log2;
    base  = e - s;
    if (f.desc) begin
      $error("frame %0d with a bad descriptor started engines", f.tag);
      errors++;
    end
    if (base % count != 0 || s >= count) begin
      $error("frame %0d slice %0d on engine %0d: gang not aligned", f.tag, s, e);
      errors++;
    end
    if (start_channel[e*4+:4] != f.channel || start_frame_length[e*32+:32] != f.length ||
        start_slices_log2[e*2+:2] != f.slices_log2 || start_rows[e*7+:7] != f.rows ||
        start_bin_cap[e*20+:20] != bin_cap[f.channel*20+:20] ||
        start_watchdog_limit[e*32+:32] != watchdog_limit || start_gang_base[e*3+:3] != base ||
        start_first[e] != (s == 0)) begin
      $error("frame %0d slice %0d: start fields differ", f.tag, s);
      errors++;
    end
    if (start_region_bytes[e*32+:32] != region_of(
            f.rows, f.slices_log2, f.budget, s
        ) || region_bytes[e*32+:32] != region_of(
            f.rows, f.slices_log2, f.budget, s
        )) begin
      $error("frame %0d slice %0d: region %0d bytes, expected %0d", f.tag, s,
             start_region_bytes[e*32+:32], region_of(f.rows, f.slices_log2, f.budget, s));
      errors++;
    end
    offset = f.start + 64;
    for (int j = 0; j < s; j++) offset += region_of(f.rows, f.slices_log2, f.budget, j);
    if (region_offset[e*32+:32] != offset[31:0] || region_channel[e*4+:4] != f.channel) begin
      $error("frame %0d slice %0d: region at %h, expected %h", f.tag, s, region_offset[e*32+:32],
             offset[31:0]);
      errors++;
    end
    for (int j = 0; j < NE; j++) begin
      if (start_gang_mask[e*NE+j] != (j >= base && j < base + count)) begin
        $error("frame %0d: gang mask %b", f.tag, start_gang_mask[e*NE+:NE]);
        errors++;
        break;
      end
    end
    // Engines of a new gang were free: the previous frame on them has retired
    if (start_resume[e] != f.away || start_save_address[e*40+:40] != {
          save_base[f.channel*28+:28], 12'd0
        }) begin
      $error("frame %0d slice %0d: resume %0d, save address %h, expected %0d %h", f.tag, s,
             start_resume[e], start_save_address[e*40+:40], f.away,
             {save_base[f.channel*28+:28], 12'd0});
      errors++;
    end
    if (engine_frame[e] != null && engine_frame[e] != f && !engine_frame[e].retired) begin
      $error("engine %0d given to frame %0d before frame %0d retired", e, f.tag,
             engine_frame[e].tag);
      errors++;
    end
    // Credit: the reservation fits the ring from the consumer index
    if (((f.start + f.size - out_consumer[f.channel*32+:32]) & 64'hFFFF_FFFF) >
        (longint'(1) << ring_size_log2[f.channel*5+:5])) begin
      $error("frame %0d admitted without ring credit", f.tag);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Record writer and completion entries
  // ---------------------------------------------------------------------------
  int completion_queue_tag[$];
  longint completion_queue_due[$];
  int retire_queue_tag[$];

  always @(posedge clk) begin
    Frame f;
    completion_ready  <= ($urandom_range(0, 99) < 70);
    completion_done   <= 1'b0;
    completion_failed <= 1'b0;
    if (rst_n && completion_valid && completion_ready) begin
      f = check_completion();
      if (f != null) begin
        completion_queue_tag.push_back(f.tag);
        completion_queue_due.push_back(cycle + $urandom_range(3, 40));
      end
    end
    if (completion_queue_due.size() > 0 && completion_queue_due[0] <= cycle) begin
      f = frame_by_tag[completion_queue_tag[0]];
      completion_done   <= 1'b1;
      completion_failed <= (f.completion_failures > 0);
      if (f.completion_failures == 0 || f.attempts >= 3) retire_queue_tag.push_back(f.tag);
      if (f.completion_failures > 0) f.completion_failures--;
      void'(completion_queue_tag.pop_front());
      void'(completion_queue_due.pop_front());
    end
  end

  function automatic Frame check_completion();
    Frame f;
    int tag;
    int count;
    bit [31:0] word;
    tag = completion_data[31:0];
    if (!frame_by_tag.exists(tag)) begin
      $error("completion entry with unknown tag %0d", tag);
      errors++;
      return null;
    end
    f = frame_by_tag[tag];
    f.attempts++;
    count = 1 << f.slices_log2;
    if (completion_channel != f.channel || completion_offset != f.start[31:0]) begin
      $error("frame %0d: entry of channel %0d at %h, expected %0d at %h", tag, completion_channel,
             completion_offset, f.channel, f.start[31:0]);
      errors++;
    end
    if (completion_data[63:32] != expected_status(f)) begin
      $error("frame %0d: status word %h, expected %h", tag, completion_data[63:32],
             expected_status(f));
      errors++;
    end
    if (completion_data[95:64] != f.index || completion_data[127:96] != f.size[31:0]) begin
      $error("frame %0d: index %0d size %0d, expected %0d %0d", tag, completion_data[95:64],
             completion_data[127:96], f.index, f.size);
      errors++;
    end
    for (int s = 0; s < 8; s++) begin
      longint bytes;
      longint ctus;
      bytes = (s < count && !zero_counts(f)) ? f.bytes[s] : 0;
      ctus  = (s < count && !zero_counts(f)) ? f.ctus[s] : 0;
      if (completion_data[(4+s)*32+:32] != bytes || completion_data[384+s*16+:16] != ctus) begin
        $error("frame %0d slice %0d: counts %0d %0d, expected %0d %0d", tag, s,
               completion_data[(4+s)*32+:32], completion_data[384+s*16+:16], bytes, ctus);
        errors++;
      end
    end
    if (f.attempts > 3) begin
      $error("frame %0d: completion written %0d times", tag, f.attempts);
      errors++;
    end
    // Every engine of the gang has drained, and the broadcast names the earliest error
    if (!f.desc) begin
      for (int e = 0; e < NE; e++) begin
        if (engine_frame[e] == f) begin
          if (!slice_done[e] || !engine_reads_idle[e] || !lane_done[e]) begin
            $error("frame %0d: entry written before engine %0d drained", tag, e);
            errors++;
          end
          check_broadcast(e, f);
        end
      end
    end
    if (((f.start + f.size - out_consumer[f.channel*32+:32]) & 64'hFFFF_FFFF) >
        (longint'(1) << ring_size_log2[f.channel*5+:5])) begin
      $error("frame %0d: entry written outside the ring credit", tag);
      errors++;
    end
    return f;
  endfunction

  function automatic void check_broadcast(int e, Frame f);
    int best;
    bit header;
    best   = -1;
    header = 0;
    for (int s = 0; s < (1 << f.slices_log2); s++) begin
      if (f.header_error[s]) header = 1;
      if (f.error_valid[s] && (best < 0 || error_key(f, s) < error_key(f, best))) best = s;
    end
    if (header) begin
      if (!frame_stop_valid[e] || frame_stop_row[e*7+:7] != 0 || frame_stop_column[e*7+:7] != 0 ||
          frame_stop_rank[e*3+:3] != 0) begin
        $error("frame %0d engine %0d: no stop at the header", f.tag, e);
        errors++;
      end
    end else if (best >= 0) begin
      if (!frame_stop_valid[e] || frame_stop_row[e*7+:7] != f.error_row[best] ||
          frame_stop_column[e*7+:7] != f.error_column[best] ||
          frame_stop_rank[e*3+:3] != f.error_rank[best]) begin
        $error("frame %0d engine %0d: stop (%0d %0d %0d %0d), expected (%0d %0d %0d)", f.tag, e,
               frame_stop_valid[e], frame_stop_row[e*7+:7], frame_stop_column[e*7+:7],
               frame_stop_rank[e*3+:3], f.error_row[best], f.error_column[best],
               f.error_rank[best]);
        errors++;
      end
    end else if (frame_stop_valid[e]) begin
      $error("frame %0d engine %0d: stop broadcast without an error", f.tag, e);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Visibility, retirement, stops and the host's consumer
  // ---------------------------------------------------------------------------
  int consumer_delay[NC];
  bit [31:0] consumer_value[NC];

  // Doorbells, packed once a cycle from the host's own copies
  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      desc_producer[c*16+:16] <= posted[c][15:0];
      out_consumer[c*32+:32]  <= consumer_value[c];
    end
  end
  longint consumer_due[NC];
  bit consumer_stalled[NC];

  always @(posedge clk) begin
    Frame f;
    if (rst_n && visible_valid) begin
      if (order[visible_channel].size() == 0) begin
        $error("channel %0d: frame %0d visible with none expected", visible_channel, visible_tag);
        errors++;
      end else begin
        f = order[visible_channel].pop_front();
        if (visible_tag != expected_tag(f) || !f.expect_visible) begin
          $error("channel %0d: frame %0d visible, expected %0d", visible_channel, visible_tag,
                 f.tag);
          errors++;
        end
        if (visible_status != expected_status(f)) begin
          $error("frame %0d: visible status %h, expected %h", f.tag, visible_status,
                 expected_status(f));
          errors++;
        end
        if (out_producer[visible_channel*32+:32] != ((f.start + f.size) & 64'hFFFF_FFFF)) begin
          $error("frame %0d: producer %h, expected %h", f.tag,
                 out_producer[visible_channel*32+:32], (f.start + f.size) & 64'hFFFF_FFFF);
          errors++;
        end
        if (!f.retired) begin
          $error("frame %0d visible before it retired", f.tag);
          errors++;
        end
        f.visible = 1;
        consumer_due[visible_channel] = cycle + consumer_delay[visible_channel];
      end
    end
    if (rst_n && retire_valid) begin
      f = (retire_queue_tag.size() > 0) ? frame_by_tag[retire_queue_tag.pop_front()] : null;
      if (f == null || f.channel != retire_channel) begin
        $error("channel %0d: retirement with no frame", retire_channel);
        errors++;
      end else begin
        f.retired = 1;
        f.retire_cycle = cycle;
        // Retire bound, from the cycle the last engine of the gang stopped
        if (!f.desc && cycle - f.last_done > 2000) begin
          $error("frame %0d retired %0d cycles after its engines stopped", f.tag,
                 cycle - f.last_done);
          errors++;
        end
        // and from the first failing write response, which stops the gang
        if (f.fail_cycle >= 0 && cycle - f.fail_cycle > 2000) begin
          $error("frame %0d retired %0d cycles after its failing write response", f.tag,
                 cycle - f.fail_cycle);
          errors++;
        end
        if (retire_failed != (expected_status(
                f
            ) != status_word(
                OK, LOCATION_NONE, 0, 0, f.slices_log2, 0
            ) || f.expect_stop)) begin
          $error("frame %0d: retired failed=%0d", f.tag, retire_failed);
          errors++;
        end
      end
    end
    if (rst_n && stop_valid) begin
      f = frame_by_tag.exists(stop_tag) ? frame_by_tag[stop_tag] : null;
      if (f == null || !f.expect_stop) begin
        $error("channel %0d stopped on frame %0d", stop_channel, stop_tag);
        errors++;
      end else if (stop_status != status_word(
              WRITE, LOCATION_FRAME, 0, 0, f.slices_log2, 0
          ) || stop_channel != f.channel) begin
        $error("frame %0d: stop status %h", f.tag, stop_status);
        errors++;
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (rst_n && !consumer_stalled[c] && consumer_due[c] <= cycle) begin
        consumer_value[c] = out_producer[c*32+:32];
      end
    end
  end

  // Engine-cycles of each channel, from the frames the engines were started on
  longint share_cycles[NC];
  bit share_measure = 0;
  always @(posedge clk) begin
    if (rst_n && share_measure) begin
      for (int e = 0; e < NE; e++) begin
        if (engine_frame[e] != null && !engine_frame[e].retired)
          share_cycles[engine_frame[e].channel]++;
      end
    end
  end

  // Engine-cycles charged to the reservation holder: engines that no frame
  // of channel 0 runs on
  longint idle_charge;
  longint idle_deficit;
  bit idle_measure = 0;
  always @(posedge clk) begin
    if (rst_n && idle_measure) begin
      for (int e = 0; e < NE; e++) begin
        if (!(engine_busy[e] && engine_frame[e] != null && engine_frame[e].channel == 0 &&
              !engine_frame[e].retired))
          idle_charge++;
      end
    end
  end

  // Engine-cycles charged by the rule of the interface specification: an
  // owned engine to the channel of the frame started on it, from its
  // admission until it is freed, and an idle reserved engine to the holder.
  // The channel of an admitted gang is known at its start, a few cycles
  // later, so the cycles in between wait in owner_pending. When a wider head
  // takes the reservation over, the idle charge already made on the engines
  // of its block moves from the old holder to it (rule_idle keeps the idle
  // part alone).
  longint charged[NC];
  longint rule_idle[NC];
  longint idle_on[NE];
  int idle_holder;
  int owner_of[NE];
  longint owner_pending[NE];
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_holder = -1;
      for (int e = 0; e < NE; e++) begin
        owner_of[e] = -1;
        owner_pending[e] = 0;
        idle_on[e] = 0;
      end
    end else begin
      if (!reserve_valid) begin
        idle_holder = -1;
        for (int e = 0; e < NE; e++) idle_on[e] = 0;
      end else begin
        if (idle_holder >= 0 && reserve_channel != idle_holder) begin
          for (int e = 0; e < NE; e++) begin
            if (reserve_engines[e]) begin
              charged[idle_holder] -= idle_on[e];
              rule_idle[idle_holder] -= idle_on[e];
              charged[reserve_channel] += idle_on[e];
              rule_idle[reserve_channel] += idle_on[e];
            end else begin
              idle_on[e] = 0;
            end
          end
        end
        idle_holder = reserve_channel;
      end
      for (int e = 0; e < NE; e++) begin
        if (engine_busy[e]) begin
          if (start_valid[e]) begin
            owner_of[e] = start_channel[e*4+:4];
            charged[owner_of[e]] += owner_pending[e];
            owner_pending[e] = 0;
          end
          if (owner_of[e] >= 0) charged[owner_of[e]]++;
          else owner_pending[e]++;
        end else begin
          owner_of[e] = -1;
          if (reserve_valid && reserve_engines[e]) begin
            charged[reserve_channel]++;
            rule_idle[reserve_channel]++;
            idle_on[e]++;
          end
        end
      end
    end
  end

  // The charged totals at each frame start of a channel, while every
  // channel is backlogged
  longint charge_marks[NC][$];
  bit mark_measure = 0;
  always @(posedge clk) begin
    if (rst_n && mark_measure) begin
      for (int e = 0; e < NE; e++) begin
        if (start_valid[e] && start_first[e]) begin
          for (int c = 0; c < NC; c++) charge_marks[start_channel[e*4+:4]].push_back(charged[c]);
        end
      end
    end
  end

  function automatic longint charge_at(int c, int frame, int channel);
    return charge_marks[c][frame*NC+channel];
  endfunction

  function automatic longint deficit_of(int c);
    return longint'($signed(dut.deficit[c*`JK_DEFICIT_W+:`JK_DEFICIT_W]));
  endfunction

  // Bins counted for each channel
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) bins_counted[c] += count_bins[c*9+:9];
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_reads(longint address, int count);
    while (!reads_of.exists(address) || reads_of[address] < count) @(posedge clk);
  endtask

  // Waits until every frame is settled and the channels are quiet
  task automatic wait_quiet(string phase);
    bit settled;
    longint limit;
    limit = cycle + 150000;
    do begin
      @(posedge clk);
      settled = (channel_busy == 0);
      foreach (frames[i]) begin
        if (frames[i].expect_visible && !frames[i].visible) settled = 0;
      end
      if (cycle > limit) begin
        foreach (frames[i]) begin
          if (frames[i].expect_visible && !frames[i].visible) begin
            $display(
                "frame %0d channel %0d slices %0d desc %0d started %0d attempts %0d retired %0d",
                frames[i].tag, frames[i].channel, frames[i].slices_log2, frames[i].desc,
                frames[i].started, frames[i].attempts, frames[i].retired);
          end
        end
        $display("enable %b producer %h consumer %h", channel_enable, desc_producer, desc_consumer);
        $display("busy %b owned %b consumers %h producers %h", channel_busy, engine_busy,
                 out_consumer, out_producer);
        $fatal(1, "%s: frames did not settle", phase);
      end
    end while (!settled);
    wait_cycles(100);
    $display("[%0d] %s done", cycle, phase);
  endtask

  task automatic setup_channel(int c, int ring_log2, int desc_log2);
    window_base[c*28+:28] <= 28'h10000 * (c + 1);
    window_limit[c*28+:28] <= 28'h10000 * (c + 1) + 28'hFFFF;
    desc_base[c*40+:40] <= (40'h1000_0000 * (c + 1));
    desc_size_log2[c*4+:4] <= desc_log2;
    ring_size_log2[c*5+:5] <= ring_log2;
    bin_cap[c*20+:20] <= 20'h100 + c;
    weight[c*8+:8] <= 8'd1;
    bitstream_next[c] = 40'h1000_0000 * (c + 1) + 40'h10_0000;
    @(posedge clk);
    channel_enable[c] <= 1'b1;
    @(posedge clk);
  endtask

  // Frame of fixed duration without faults
  function automatic Frame plain_frame(int c, int slices_log2, int duration);
    Frame f;
    f = new_frame(c, slices_log2, 2, 256);
    for (int s = 0; s < 8; s++) f.duration[s] = duration;
    return f;
  endfunction

  // Frames of a channel admitted and not yet visible
  function automatic int channel_frames(int c);
    int count;
    count = 0;
    foreach (frames[i])
    if (frames[i].channel == c && frames[i].started && !frames[i].visible) count++;
    return count;
  endfunction

  // Posts plain frames while the descriptor ring has room
  int feed_left[NC];
  task automatic feed(int c, int slices_log2, int duration);
    int entries;
    entries = 1 << desc_size_log2[c*4+:4];
    while (feed_left[c] > 0) begin
      if (((posted[c] - desc_consumer[c*16+:16]) & 16'hFFFF) < entries) begin
        post(plain_frame(c, slices_log2, duration));
        feed_left[c]--;
      end
      @(posedge clk);
    end
  endtask

  function automatic int unstarted(int c);
    int count;
    count = 0;
    foreach (frames[i])
    if (frames[i].channel == c && !frames[i].started && !frames[i].desc) count++;
    return count;
  endfunction

  // Random frame with an optional fault
  function automatic Frame random_frame(int c);
    Frame f;
    int   kind;
    int   count;
    int   s;
    f = new_frame(c, $urandom_range(0, GANG_LOG2), $urandom_range(1, 20),
                  8 * $urandom_range(8, 300));
    count = 1 << f.slices_log2;
    kind = $urandom_range(0, 9);
    s = $urandom_range(0, count - 1);
    case (kind)
      0: f.header_error[s] = 1;
      1: f.watchdog[s] = 1;
      2: f.lane_failed[s] = 1;
      3, 4, 5: begin
        for (int j = 0; j < count; j++) begin
          if ($urandom_range(0, 1) == 0 || j == s) begin
            f.error_valid[j] = 1;
            f.error_row[j] = j + count * $urandom_range(0, 3);
            f.error_column[j] = $urandom_range(0, 30);
            f.error_rank[j] = $urandom_range(0, 5);
            f.error_status[j] = (f.error_rank[j] == 5) ? BUDGET : $urandom_range(WINDOW, BINCAP);
            f.error_time[j] = 30 + $urandom_range(0, f.duration[j] - 40);
          end
        end
      end
      default: ;
    endcase
    return f;
  endfunction

  `include "jk_sched_slot_cases.svh"
  `include "jk_sched_release_cases.svh"
  `include "jk_sched_desc_cases.svh"
  `include "jk_sched_retire_cases.svh"

  initial begin
    Frame f;
    Frame elder;
    Frame younger[$];
    Frame narrow[$];
    longint saved_consumer;

    run = 1'b0;
    channel_enable = 0;
    watchdog_limit = 32'd5000;
    weight = 0;
    bin_cap = 0;
    desc_base = 0;
    desc_size_log2 = 0;
    desc_consumer_write = 0;
    out_producer_write = 0;
    config_write_value = 0;
    window_base = 0;
    window_limit = 0;
    ring_size_log2 = {16{5'd12}};
    channel_preempt = 0;
    save_base = 0;
    preempt_threshold = 32'h0010_0000;
    for (int c = 0; c < NC; c++) begin
      allocation[c] = 0;
      posted[c] = 0;
      consumer_delay[c] = 20;
      consumer_due[c] = 0;
      consumer_stalled[c] = 0;
      consumer_value[c] = 0;
      bins_expected[c] = 0;
      bins_counted[c] = 0;
    end
    for (int e = 0; e < NE; e++) engine_frame[e] = null;

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);

    // A stopped channel loses its enable, as in the registers
    fork
      forever begin
        @(posedge clk);
        if (stop_valid) channel_enable[stop_channel] <= 1'b0;
      end
    join_none

    setup_channel(0, 20, 4);
    setup_channel(1, 14, 4);
    setup_channel(2, 16, 5);
    setup_channel(3, 13, 4);
    consumer_delay[3] = 400;
    run <= 1'b1;

    // +preempt_only runs the preemption cases alone
    if ($test$plusargs("preempt_only")) begin
      preempt_cases();
      finish_test();
    end

    // Weights 1, 1, 2 and 4 on four backlogged channels with gangs of 1, 2,
    // 4 and 8 slices. Over every window of 100 frames of a channel, its
    // share of the charged engine-cycles is within 5 % of its weight share.
    begin
      int fair_weight[NC] = '{1, 1, 2, 4};
      int fair_slices[NC];
      int fair_total;
      int fair_windows;
      real worst;
      fair_total = 0;
      for (int c = 0; c < NC; c++) begin
        fair_slices[c] = (c > GANG_LOG2) ? GANG_LOG2 : c;
        fair_total += fair_weight[c];
        weight[c*8+:8] <= 8'(fair_weight[c]);
        consumer_delay[c] = 20;
        feed_left[c] = 260;
      end
      wait_cycles(2);
      // Each frame costs 600 engine-cycles per weight unit, more than a
      // quantum as in the specification, so all four channels start frames
      // at about the same rate
      fork
        feed(0, fair_slices[0], 600 * fair_weight[0] / (1 << fair_slices[0]));
        feed(1, fair_slices[1], 600 * fair_weight[1] / (1 << fair_slices[1]));
        feed(2, fair_slices[2], 600 * fair_weight[2] / (1 << fair_slices[2]));
        feed(3, fair_slices[3], 600 * fair_weight[3] / (1 << fair_slices[3]));
      join_none
      mark_measure = 1;
      while (1) begin
        bit drained;
        drained = 0;
        for (int c = 0; c < NC; c++) if (feed_left[c] == 0 && unstarted(c) == 0) drained = 1;
        if (drained) break;
        @(posedge clk);
      end
      mark_measure = 0;
      worst = 0.0;
      fair_windows = 0;
      for (int c = 0; c < NC; c++) begin
        real expected;
        expected = real'(fair_weight[c]) / real'(fair_total);
        for (int k = 0; k + 100 < charge_marks[c].size() / NC; k++) begin
          longint own;
          longint all;
          real share;
          own = charge_at(c, k + 100, c) - charge_at(c, k, c);
          all = 0;
          for (int j = 0; j < NC; j++) all += charge_at(c, k + 100, j) - charge_at(c, k, j);
          share = real'(own) / real'(all);
          fair_windows++;
          if ((share > expected ? share / expected - 1.0 : 1.0 - share / expected) > worst)
            worst = share > expected ? share / expected - 1.0 : 1.0 - share / expected;
          if (share < expected * 0.95 || share > expected * 1.05) begin
            $error("channel %0d: share %0.4f in frames %0d to %0d, expected %0.4f", c, share, k,
                   k + 99, expected);
            errors++;
          end
        end
        if (charge_marks[c].size() / NC < 101) begin
          $error("channel %0d started only %0d frames while all were backlogged", c,
                 charge_marks[c].size() / NC);
          errors++;
        end
      end
      $display("weights 1, 1, 2, 4: %0d windows of 100 frames, worst %0.2f %% from the weight share",
               fair_windows, 100.0 * worst);
      wait_quiet("weighted windows");
      reads_of.delete();
      for (int c = 0; c < NC; c++) weight[c*8+:8] <= 8'd1;
      consumer_delay[3] = 400;
    end


    // Mixed traffic over every channel and gang size
    for (int k = 0; k < 12; k++) begin
      for (int c = 0; c < NC; c++) post(random_frame(c));
    end
    wait_quiet("mixed traffic");

    // Every descriptor check, each followed by a good frame
    f = new_frame(2, 0, 4, 256);
    f.poison = 1;
    post(f);
    post(new_frame(2, 0, 4, 256));
    f = new_frame(2, 0, 4, 256);
    f.address += 32;
    post(f);
    post(new_frame(2, 1, 4, 256));
    if (GANG_LOG2 < 3) begin
      f = new_frame(2, GANG_LOG2 + 1, 4, 256);
      post(f);
      post(new_frame(2, GANG_LOG2, 4, 256));
    end
    post(new_frame(2, 0, 0, 256));
    post(new_frame(2, 0, 69, 256));
    post(new_frame(2, 0, 127, 256));
    post(new_frame(2, 0, 68, 64));
    post(new_frame(2, 0, 1, 0));
    f = new_frame(2, 1, 3, 128);
    f.length = 64 + 80 - 1;
    post(f);
    f = new_frame(2, 1, 3, 128);
    f.length = 64 + 80;
    post(f);
    f = new_frame(2, 0, 2, 128);
    f.address = window_low(2) - 64;
    post(f);
    f = new_frame(2, 0, 2, 128);
    f.address = window_high(2) + 1 - 4096;
    f.length = 4097;
    post(f);
    f = new_frame(2, 0, 2, 128);
    f.address = window_high(2) + 1 - 4096;
    f.length = 4096;
    post(f);
    // Reservations just over and exactly at the 64 KB ring
    f = new_frame(2, 0, 1, 65536 - 64 + 1);
    post(f);
    f = new_frame(2, 0, 1, 65536 - 64);
    post(f);
    f = new_frame(2, 2, 9, 32'hFFFF_FFFF);
    post(f);
    post(new_frame(2, 2, 3, 1000));
    wait_quiet("descriptor checks");

    // Out-of-order retirement on one channel
    elder = new_frame(0, 0, 2, 512);
    elder.duration[0] = 3000;
    post(elder);
    younger.delete();
    for (int k = 0; k < 3; k++) begin
      f = new_frame(0, 0, 2, 512);
      f.duration[0] = 100 + 50 * k;
      post(f);
      younger.push_back(f);
    end
    while (!younger[2].retired) @(posedge clk);
    // With one engine the frames run one after another
    if (NE > 1 && (elder.retired || younger[0].visible)) begin
      $error("younger frames became visible ahead of the elder");
      errors++;
    end
    if (NE > 1 && out_producer[31:0] != elder.start[31:0]) begin
      $error("producer moved past an unretired frame");
      errors++;
    end
    wait_quiet("out-of-order retirement");

    // Disable with a fetched descriptor: the head slot is discarded
    run <= 1'b0;
    f = new_frame(1, 0, 2, 256);
    post(f);
    wait_reads(desc_base[1*40+:40] + 32 * ((posted[1] - 1) % 16), 1);
    wait_cycles(60);
    if (!channel_busy[1]) begin
      $error("channel 1 not busy with a fetched descriptor");
      errors++;
    end
    channel_enable[1] <= 1'b0;
    wait_cycles(5);
    if (channel_busy[1] || desc_consumer[1*16+:16] != f.index) begin
      $error("disable left the channel busy or moved its consumer index");
      errors++;
    end
    // Disable with the read in flight: busy until the data is back and dropped
    channel_enable[1] <= 1'b1;
    read_latency_extra = 300;
    wait_reads(desc_base[1*40+:40] + 32 * ((posted[1] - 1) % 16), 2);
    wait_cycles(2);
    channel_enable[1] <= 1'b0;
    wait_cycles(100);
    if (!channel_busy[1]) begin
      $error("channel 1 idle with a descriptor read in flight");
      errors++;
    end
    while (read_queue_due.size() != 0) @(posedge clk);
    wait_cycles(20);
    if (channel_busy[1] || f.started) begin
      $error("descriptor read in flight was not discarded");
      errors++;
    end
    // Disabled and enabled again while the read is in flight: its data is
    // still discarded and the descriptor is read once more
    channel_enable[1] <= 1'b1;
    wait_reads(desc_base[1*40+:40] + 32 * ((posted[1] - 1) % 16), 3);
    wait_cycles(2);
    channel_enable[1] <= 1'b0;
    wait_cycles(10);
    channel_enable[1] <= 1'b1;
    read_latency_extra = 0;
    wait_reads(desc_base[1*40+:40] + 32 * ((posted[1] - 1) % 16), 4);
    run <= 1'b1;
    wait_quiet("disable");
    if (reads_of[desc_base[1*40+:40]+32*((posted[1]-1)%16)] != 4) begin
      $error("descriptor after disable read %0d times",
             reads_of[desc_base[1*40+:40]+32*((posted[1]-1)%16)]);
      errors++;
    end

    // Completion failures: one retry, then a stop after three attempts
    f = new_frame(2, 1, 4, 256);
    f.completion_failures = 1;
    post(f);
    wait_quiet("completion retry");
    if (f.attempts != 2) begin
      $error("frame %0d written %0d times", f.tag, f.attempts);
      errors++;
    end

    elder = new_frame(3, 0, 2, 256);
    elder.duration[0] = 2500;
    post(elder);
    f = new_frame(3, 1, 2, 256);
    f.duration[0] = 600;
    f.duration[1] = 600;
    f.error_valid[1] = 1;
    f.error_row[1] = 1;
    f.error_column[1] = 2;
    f.error_rank[1] = 5;
    f.error_status[1] = BUDGET;
    f.error_time[1] = 100;
    f.completion_failures = 3;
    f.expect_visible = 0;
    f.expect_stop = 1;
    post(f);
    younger.delete();
    younger.push_back(new_frame(3, 0, 2, 256));
    younger[0].duration[0] = 300;
    younger[0].expect_visible = 0;
    post(younger[0]);
    wait (stop_valid);
    if (!channel_stopped[3]) begin
      $error("channel 3 not stopped after the failed completion");
      errors++;
    end
    wait_cycles(2);
    if (channel_enable[3]) begin
      $error("channel 3 still enabled after the stop");
      errors++;
    end
    wait (!channel_busy[3]);
    if (!elder.visible || f.visible || younger[0].visible) begin
      $error("visibility around the failed completion is wrong");
      errors++;
    end
    if (out_producer[3*32+:32] != f.start[31:0]) begin
      $error("channel 3 producer %h, expected the failed entry at %h", out_producer[3*32+:32],
             f.start[31:0]);
      errors++;
    end
    // Drop the discarded frames from the expected order and start again. A
    // frame not yet admitted at the stop is fetched again after the enable.
    order[3].delete();
    allocation[3] = f.start;
    if (!younger[0].started) begin
      younger[0].expect_visible = 1;
      younger[0].start = allocation[3];
      allocation[3] = (allocation[3] + younger[0].size) & 64'hFFFF_FFFF;
      order[3].push_back(younger[0]);
    end
    wait_cycles(20);
    channel_enable[3] <= 1'b1;
    post(new_frame(3, 0, 2, 256));
    wait_quiet("completion failure");

    slot_cases();


    // Weights 4 and 1 on two backlogged channels share the engine-cycles
    // 4 to 1, also while each next descriptor is still being fetched
    weight[0*8+:8] <= 8'd4;
    read_latency_extra = 60;
    wait_cycles(2);
    for (int c = 0; c < NC; c++) share_cycles[c] = 0;
    feed_left[0] = 60;
    feed_left[1] = 60;
    fork
      feed(0, GANG_LOG2, 500);
      feed(1, GANG_LOG2, 500);
    join_none
    wait_cycles(2);
    share_measure = 1;
    while ((feed_left[0] > 0 || unstarted(
        0
    ) > 0) && (feed_left[1] > 0 || unstarted(
        1
    ) > 0))
    @(posedge clk);
    share_measure = 0;
    begin
      real share;
      share = real'(share_cycles[0]) / real'(share_cycles[0] + share_cycles[1]);
      $display("weighted share: channel 0 %0d, channel 1 %0d engine-cycles, share %0.3f",
               share_cycles[0], share_cycles[1], share);
      if (share < 0.8 * 0.95 || share > 0.8 * 1.05) begin
        $error("weights 4 and 1 gave channel 0 a share of %0.3f, expected 0.8", share);
        errors++;
      end
    end
    wait_quiet("weighted share");
    read_latency_extra = 0;
    weight[0*8+:8] <= 8'd1;

    // A full-width head reserves the engines. It starts when the frames
    // running at the reservation are gone, ahead of narrower frames posted
    // after it.
    younger.delete();
    for (int k = 0; k < NE; k++) begin
      f = plain_frame(0, 0, 1200 + 150 * k);
      post(f);
      younger.push_back(f);
    end
    while (!younger[NE-1].started) @(posedge clk);
    elder = plain_frame(1, GANG_LOG2, 200);
    post(elder);
    wait_cycles(400);
    narrow.delete();
    for (int k = 0; k < NE; k++) begin
      f = plain_frame(0, 0, 100);
      post(f);
      narrow.push_back(f);
    end
    // The engines that the reservation holds idle are charged to the head
    while (!younger[0].retired) @(posedge clk);
    idle_deficit = deficit_of(1);
    idle_charge  = 0;
    idle_measure = 1;
    while (!elder.started) @(posedge clk);
    idle_measure = 0;
    $display("reservation charge: %0d engine-cycles, deficit moved by %0d", idle_charge,
             idle_deficit - deficit_of(1));
    if (idle_deficit - deficit_of(
            1
        ) < idle_charge - 8 * NE - 16 || idle_deficit - deficit_of(
            1
        ) > idle_charge + 8 * NE + 16) begin
      $error("head charged %0d for %0d idle reserved engine-cycles", idle_deficit - deficit_of(1),
             idle_charge);
      errors++;
    end
    begin
      longint last_release;
      last_release = 0;
      foreach (younger[i]) begin
        if (!younger[i].retired) begin
          $error("reserved head started on the busy engine of frame %0d", younger[i].tag);
          errors++;
        end else if (younger[i].retire_cycle > last_release) begin
          last_release = younger[i].retire_cycle;
        end
      end
      if (cycle > last_release + 60) begin
        $error("reserved head started %0d cycles after its block was freed", cycle - last_release);
        errors++;
      end
      foreach (narrow[i]) begin
        if (narrow[i].started && narrow[i].start_cycle < cycle) begin
          $error("frame %0d started on a reserved engine before the head", narrow[i].tag);
          errors++;
        end
      end
    end
    wait_quiet("full-width reservation");

    // A two-slice head reserves the pair with the fewest busy engines
    if (NE >= 4) begin
      younger.delete();
      for (int k = 0; k < NE; k++) begin
        f = plain_frame(0, 0, (k == 3) ? 500 : (k == 2) ? 1400 : 3000);
        post(f);
        younger.push_back(f);
      end
      while (!younger[NE-1].started) @(posedge clk);
      while (!younger[3].retired) @(posedge clk);
      elder = plain_frame(2, 1, 200);
      post(elder);
      while (!elder.started) @(posedge clk);
      if (elder.start_base != 2 || younger[0].retired) begin
        $error("two-slice head started at engine %0d, expected 2 ahead of the long frames",
               elder.start_base);
        errors++;
      end
      wait_quiet("pair reservation");
    end

    // A half-width head reserves the lower half on a tie of busy engines.
    // The upper half frees first, and the head starts there at once.
    if (NE >= 4) begin
      longint upper_release;
      younger.delete();
      for (int k = 0; k < NE; k++) begin
        f = plain_frame(0, 0, (k < NE / 2) ? 4000 : 1000);
        post(f);
        younger.push_back(f);
      end
      while (!younger[NE-1].started) @(posedge clk);
      elder = plain_frame(1, GANG_LOG2 - 1, 200);
      post(elder);
      while (!reserve_valid && !elder.started) @(posedge clk);
      if (!elder.started && (reserve_channel != 1 || reserve_engines != NE'((1 << (NE / 2)) - 1))) begin
        $error("half-width head reserved %b for channel %0d, expected the lower half",
               reserve_engines, reserve_channel);
        errors++;
      end
      while (!elder.started) @(posedge clk);
      upper_release = 0;
      for (int k = NE / 2; k < NE; k++) begin
        if (!younger[k].retired) begin
          $error("half-width head started before engine %0d was freed", k);
          errors++;
        end else if (younger[k].retire_cycle > upper_release) begin
          upper_release = younger[k].retire_cycle;
        end
      end
      if (elder.start_base != NE / 2 || younger[0].retired) begin
        $error("half-width head started at engine %0d, expected %0d ahead of the reserved block",
               elder.start_base, NE / 2);
        errors++;
      end
      if (cycle > upper_release + 60) begin
        $error("half-width head started %0d cycles after the free block", cycle - upper_release);
        errors++;
      end
      wait_quiet("free block beside the reservation");
    end

    // A one-engine gap under a pair reservation is charged to its holder
    // until a full-width head takes the reservation over. The charge made
    // on the engines of the new block moves to the taker, so the old holder
    // pays only for its own frame.
    if (NE >= 4) begin
      longint deficit_before[NC];
      longint charged_before[NC];
      longint idle_before[NC];
      longint granted[NC];
      bit     grant_count;
      bit     pair_seen;
      bit     taken;
      // A heavy weight leaves the taker with credit after one short frame
      weight[2*8+:8] <= 8'd255;
      f = plain_frame(2, 0, 50);
      post(f);
      wait_quiet("taker credit");
      weight[2*8+:8] <= 8'd1;
      younger.delete();
      for (int k = 0; k < NE; k++) begin
        f = plain_frame(0, 0, (k == 0) ? 1500 : 8000);
        post(f);
        younger.push_back(f);
      end
      while (!younger[NE-1].started) @(posedge clk);
      wait_cycles(10);
      for (int c = 0; c < NC; c++) begin
        deficit_before[c] = deficit_of(c);
        charged_before[c] = charged[c];
        idle_before[c] = rule_idle[c];
        granted[c] = 0;
      end
      grant_count = 1;
      fork
        while (grant_count) begin
          @(posedge clk);
          for (int c = 0; c < NC; c++)
            if (dut.share.replenish_reg && dut.share.backlogged_reg[c])
              granted[c] += 512 * longint'(weight[c*8+:8]);
        end
      join_none
      elder = plain_frame(1, 1, 200);
      post(elder);
      for (int k = 0; k < 1000 && !reserve_valid; k++) @(posedge clk);
      pair_seen = reserve_valid && reserve_channel == 1 && reserve_engines == NE'(3) &&
          !younger[0].retired;
      while (!younger[0].retired) @(posedge clk);
      wait_cycles(400);
      f = plain_frame(2, GANG_LOG2, 200);
      post(f);
      taken = 0;
      for (int k = 0; k < 1000 && !taken; k++) begin
        @(posedge clk);
        if (reserve_valid && reserve_channel == 2) taken = 1;
      end
      wait_cycles(10);
      if (!pair_seen || !taken || elder.started || f.started) begin
        $error("takeover case did not form: pair %0d, taken %0d", pair_seen, taken);
        errors++;
      end
      $display("takeover: idle charge %0d on the holder and %0d on the taker by the rule",
               rule_idle[1] - idle_before[1], rule_idle[2] - idle_before[2]);
      if (rule_idle[1] != idle_before[1] || rule_idle[2] - idle_before[2] < 400) begin
        $error("takeover left %0d idle engine-cycles on the holder and %0d on the taker",
               rule_idle[1] - idle_before[1], rule_idle[2] - idle_before[2]);
        errors++;
      end
      wait_quiet("takeover");
      grant_count = 0;
      for (int c = 1; c <= 2; c++) begin
        longint expected_change;
        expected_change = granted[c] - (charged[c] - charged_before[c]);
        if (deficit_of(c) - deficit_before[c] != expected_change) begin
          $error("channel %0d: deficit moved by %0d over the takeover, expected %0d", c,
                 deficit_of(c) - deficit_before[c], expected_change);
          errors++;
        end
      end
    end

    // Disabling the holder cancels its reservation, and the narrow frames
    // behind it start on the first freed engine
    younger.delete();
    for (int k = 0; k < NE; k++) begin
      f = plain_frame(0, 0, 600 + 600 * k);
      post(f);
      younger.push_back(f);
    end
    while (!younger[NE-1].started) @(posedge clk);
    elder = plain_frame(1, GANG_LOG2, 200);
    post(elder);
    wait_cycles(300);
    saved_consumer = desc_consumer[1*16+:16];
    f = plain_frame(0, 0, 100);
    post(f);
    wait_cycles(50);
    channel_enable[1] <= 1'b0;
    while (!f.started) @(posedge clk);
    if (elder.started || (NE > 1 && younger[NE-1].retired)) begin
      $error("narrow frame waited behind a cancelled reservation");
      errors++;
    end
    if (desc_consumer[1*16+:16] != saved_consumer) begin
      $error("cancelled head moved the consumer index");
      errors++;
    end
    wait_cycles(20);
    channel_enable[1] <= 1'b1;
    wait_quiet("reservation cancel");

    // A gang that fails while the reservation waits on it frees its engines,
    // and the reserved head starts
    younger.delete();
    for (int k = 0; k < NE; k++) begin
      f = plain_frame(0, 0, 500);
      if (k == NE - 1) begin
        f.watchdog[0]   = 1;
        f.error_time[0] = 1500;
      end else if (k == 0) begin
        f.duration[0] = 1300;
        f.lane_failed[0] = 1;
      end else if (k == 1) begin
        f.duration[0] = 1200;
        f.header_error[0] = 1;
      end
      post(f);
      younger.push_back(f);
    end
    while (!younger[NE-1].started) @(posedge clk);
    elder = plain_frame(1, GANG_LOG2, 200);
    post(elder);
    while (!elder.started) @(posedge clk);
    if (!younger[NE-1].retired || cycle > younger[NE-1].retire_cycle + 60) begin
      $error("reserved head did not follow the failed gang");
      errors++;
    end
    wait_quiet("failed gang under reservation");

    // Two channels that fill their share of the frame slots, with finished
    // frames waiting behind a long elder, leave a slot for a third
    if (NE >= 2) begin
      Frame elders[2];
      int   slots;
      slots = 1 << $clog2(NC + NE);
      for (int c = 0; c < 2; c++) begin
        elders[c] = plain_frame(c, 0, 6000);
        post(elders[c]);
        while (!elders[c].started) @(posedge clk);
        for (int k = 0; k < NE; k++) post(plain_frame(c, 0, 60));
      end
      wait_cycles(1500);
      f = plain_frame(2, 0, 100);
      post(f);
      wait_cycles(600);
      if (!f.visible || elders[0].retired || elders[1].retired) begin
        $error("third channel found no frame slot");
        errors++;
      end
      if (channel_frames(0) + channel_frames(1) > slots - NC + 2) begin
        $error("channels 0 and 1 hold %0d slots, more than their own and the pool", channel_frames(
               0) + channel_frames(1));
        errors++;
      end
      wait_quiet("slot isolation");
    end

    // A full-width head waits under its reservation while one engine runs a
    // long frame. The idle engines are charged to the head exactly, and in
    // the default build the charge passes the 2^25 floor of a 26-bit deficit.
    if (NE >= 2) begin
      real    bound;
      longint long_cycles;
      longint charged_before;
      longint deficit_before;
      longint grants_seen;
      longint expected_change;
      bit     grant_count;
      // Width against the longest frame of the specification: 68 x 128 CTUs,
      // five partitions at the 20-bit bin cap, a bin each 2^32 - 1 cycles
      bound = 68.0 * 128.0 * 5.0 * (2.0 ** 20 - 1.0) * (2.0 ** 32 - 1.0) * 8.0;
      if (2.0 ** (`JK_DEFICIT_W - 1) <= bound) begin
        $error("a %0d-bit deficit reaches its floor at %e engine-cycles", `JK_DEFICIT_W, bound);
        errors++;
      end
      long_cycles = (NE >= 8) ? 5000000 : 300000;
      f = plain_frame(0, 0, int'(long_cycles));
      post(f);
      while (!f.started) @(posedge clk);
      elder = plain_frame(1, GANG_LOG2, 300);
      post(elder);
      while (!reserve_valid) @(posedge clk);
      charged_before = charged[1];
      deficit_before = deficit_of(1);
      grants_seen = 0;
      grant_count = 1;
      fork
        while (grant_count) begin
          @(posedge clk);
          if (dut.share.replenish_reg && dut.share.backlogged_reg[1]) grants_seen++;
        end
      join_none
      while (!elder.retired) @(posedge clk);
      wait_cycles(20);
      grant_count = 0;
      expected_change = grants_seen * 512 * longint'(weight[1*8+:8]) -
          (charged[1] - charged_before);
      $display("long frame under a reservation: holder charged %0d engine-cycles, deficit moved by %0d",
               charged[1] - charged_before, deficit_of(1) - deficit_before);
      if (deficit_of(1) - deficit_before != expected_change) begin
        $error("holder's deficit moved by %0d, expected %0d", deficit_of(1) - deficit_before,
               expected_change);
        errors++;
      end
      if (charged[1] - charged_before < (NE - 1) * (long_cycles - 100)) begin
        $error("holder charged only %0d engine-cycles beside a %0d-cycle frame",
               charged[1] - charged_before, long_cycles);
        errors++;
      end
      wait_quiet("long frame under a reservation");
    end


    release_cases();
    desc_cases();
    retire_cases();
    preempt_cases();
    fault_cases();
    finish_test();
  end

  // Totals
  task automatic finish_test();
    wait_cycles(20);
    for (int c = 0; c < NC; c++) begin
      if (bins_counted[c] != bins_expected[c]) begin
        $error("channel %0d: %0d bins counted, expected %0d", c, bins_counted[c], bins_expected[c]);
        errors++;
      end
      if (order[c].size() != 0) begin
        $error("channel %0d: %0d frames never became visible", c, order[c].size());
        errors++;
      end
    end
    if (engine_busy != 0) begin
      $error("engines still owned at the end: %b", engine_busy);
      errors++;
    end

    $display("%0d frames, %0d cycles", frames.size(), cycle);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  endtask

  // Preemption cases and their monitors, declared last so that the
  // processes above keep their random streams

  // A resumed frame is back on engines once its gang has checked its start
  always @(negedge clk) begin
    for (int e = 0; e < NE; e++) begin
      if (rst_n && start_valid[e] && start_resume[e] && engine_frame[e] != null)
        engine_frame[e].away = 0;
    end
  end

  `include "jk_sched_preempt_cases.svh"
  `include "jk_sched_fault_cases.svh"

endmodule

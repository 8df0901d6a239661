// =============================================================================
// tb_jk_bsfe.sv
// Unit testbench of the bitstream front end
// =============================================================================

`include "jk_defs.vh"

module tb_jk_bsfe;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int MaxWidth = 1920;
  localparam int MemoryBeats = 65536;
  localparam int Streams = 5;
  localparam int Requesters = Streams + 1;
  localparam int HeaderCycles = 4000;
  localparam int CaseCycles = 400000;
  localparam int IdleCycles = 2000;
  localparam longint WatchdogCycles = 20000000;
  localparam int LatencyLow = 50;
  localparam int LatencyHigh = 400;
  localparam int LatencyFixed = 200;
  localparam int HeaderBeatsMax = 16;
  localparam longint TailBits = 64;

  // Cycles from a consume to the bit count and to the remaining-bits sum,
  // and the cycles after a start or restart before either is checked
  localparam int CountLag = 1;
  localparam int RemainingLag = 3;
  localparam int SettleCycles = 6;

  localparam int ModeThroughput = 1;
  localparam int PoisonWindow = 1;
  localparam int PoisonRead = 2;
  localparam logic [63:0] Seed = 64'h4253_4645_7462_0001;

  // ===========================================================================
  // Clock, reset and the front end
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic         start = 1'b0;
  logic [ 39:0] frame_address = '0;
  logic [ 31:0] frame_length = '0;
  logic [  3:0] channel = 4'd5;
  logic [  2:0] slice_index = '0;
  logic [  1:0] slices_log2 = '0;
  logic [  6:0] rows = '0;
  logic         first = 1'b0;
  logic         abort = 1'b0;
  logic         header_done;
  logic         header_error;
  logic [ 15:0] width;
  logic [ 15:0] height;
  logic [ 39:0] image_address;
  logic         reads_idle;
  logic         m_header_read_valid;
  logic         m_header_read_ready = 1'b0;
  logic [ 39:0] m_header_read_address;
  logic         m_header_read_beats;
  logic [  3:0] m_header_read_channel;
  logic [  4:0] m_stream_read_valid;
  logic [  4:0] m_stream_read_ready = '0;
  logic [199:0] m_stream_read_address;
  logic [  4:0] m_stream_read_beats;
  logic [ 19:0] m_stream_read_channel;
  logic         return_valid = 1'b0;
  logic [  2:0] return_kind = '0;
  logic         return_mine = 1'b0;
  logic [255:0] return_data = '0;
  logic         return_poison = 1'b0;
  logic         return_poison_window = 1'b0;
  logic [159:0] bits_window;
  logic [ 29:0] bits_valid;
  logic [159:0] bits_past_end;
  logic [159:0] bits_poison_window;
  logic [159:0] bits_poison_read;
  logic [  4:0] bits_length_zero;
  logic [  4:0] bits_at_end;
  logic [ 29:0] bits_consume = '0;
  logic         stream_resume = 1'b0;
  logic         stream_restore_valid = 1'b0;
  logic [159:0] stream_restore_bit_count = '0;
  logic [159:0] stream_bit_count;
  logic [ 34:0] stream_remaining_bits;

  jk_bsfe #(
      .MAX_WIDTH(MaxWidth)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start                   (start),
      .frame_address           (frame_address),
      .frame_length            (frame_length),
      .channel                 (channel),
      .slice_index             (slice_index),
      .slices_log2             (slices_log2),
      .rows                    (rows),
      .first                   (first),
      .abort                   (abort),
      .header_done             (header_done),
      .header_error            (header_error),
      .width                   (width),
      .height                  (height),
      .image_address           (image_address),
      .reads_idle              (reads_idle),
      .m_header_read_valid     (m_header_read_valid),
      .m_header_read_ready     (m_header_read_ready),
      .m_header_read_address   (m_header_read_address),
      .m_header_read_beats     (m_header_read_beats),
      .m_header_read_channel   (m_header_read_channel),
      .m_stream_read_valid     (m_stream_read_valid),
      .m_stream_read_ready     (m_stream_read_ready),
      .m_stream_read_address   (m_stream_read_address),
      .m_stream_read_beats     (m_stream_read_beats),
      .m_stream_read_channel   (m_stream_read_channel),
      .return_valid            (return_valid),
      .return_kind             (return_kind),
      .return_mine             (return_mine),
      .return_data             (return_data),
      .return_poison           (return_poison),
      .return_poison_window    (return_poison_window),
      .bits_window             (bits_window),
      .bits_valid              (bits_valid),
      .bits_past_end           (bits_past_end),
      .bits_poison_window      (bits_poison_window),
      .bits_poison_read        (bits_poison_read),
      .bits_length_zero        (bits_length_zero),
      .bits_at_end             (bits_at_end),
      .bits_consume            (bits_consume),
      .stream_resume           (stream_resume),
      .stream_restore_valid    (stream_restore_valid),
      .stream_restore_bit_count(stream_restore_bit_count),
      .stream_bit_count        (stream_bit_count),
      .stream_remaining_bits   (stream_remaining_bits)
  );

  // ===========================================================================
  // Random numbers (xorshift, the same in every simulator)
  // ===========================================================================
  logic [63:0] random_state = Seed;

  function automatic logic [63:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // ===========================================================================
  // Memory and its poisoned beats
  // ===========================================================================
  logic [255:0] memory     [MemoryBeats];
  logic [  1:0] poison_kind[MemoryBeats];

  // The test memory repeats every MemoryBeats beats
  function automatic int beat_index(longint address);
    return int'((address >> 5) % MemoryBeats);
  endfunction

  function automatic logic [7:0] memory_byte(longint address);
    return memory[beat_index(address)][8*(address&31)+:8];
  endfunction

  // ===========================================================================
  // Read requests: one queue per requester, beats back in its issue order
  // ===========================================================================
  typedef struct {
    longint address;
    int     beats;
    longint due;
  } read_t;

  read_t  reads      [Requesters] [$];
  read_t  header_requests[$];
  int     header_returned;
  int     beats_sent [Requesters];
  int     stream_out [   Streams];
  int     mode;
  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_bsfe: watchdog after %0d cycles", cycle);
  end

  function automatic int latency();
    return (mode == ModeThroughput) ? LatencyFixed :
        LatencyLow + random_below(LatencyHigh - LatencyLow + 1);
  endfunction

  // Readiness, with backpressure outside the throughput run
  always @(negedge clk) begin
    m_header_read_ready <= (mode == ModeThroughput) || (random_below(4) != 0);
    for (int p = 0; p < Streams; p++) begin
      m_stream_read_ready[p] <= (mode == ModeThroughput) || (random_below(4) != 0);
    end
  end

  // Accepted requests and their checks
  always @(posedge clk) begin
    read_t request;
    if (rst_n) begin
      if (m_header_read_valid && m_header_read_ready) begin
        request.address = longint'(m_header_read_address);
        request.beats = m_header_read_beats ? 2 : 1;
        request.due = cycle + latency();
        if (m_header_read_channel != channel) begin
          $error("tb_jk_bsfe: header read on channel %0d", m_header_read_channel);
          errors++;
        end
        check_alignment(request, -1);
        reads[0].push_back(request);
        header_requests.push_back(request);
      end
      for (int p = 0; p < Streams; p++) begin
        if (m_stream_read_valid[p] && m_stream_read_ready[p]) begin
          request.address = longint'(m_stream_read_address[40*p+:40]);
          request.beats = m_stream_read_beats[p] ? 2 : 1;
          request.due = cycle + latency();
          if (m_stream_read_channel[4*p+:4] != channel) begin
            $error("tb_jk_bsfe: stream %0d read on channel %0d", p, m_stream_read_channel[4*p+:4]);
            errors++;
          end
          check_alignment(request, p);
          check_stream_read(p, request);
          stream_out[p] += request.beats;
          if (stream_out[p] > 2) begin
            $error("tb_jk_bsfe: stream %0d has %0d beats in flight", p, stream_out[p]);
            errors++;
          end
          reads[p+1].push_back(request);
        end
      end
    end
  end

  function automatic void check_alignment(read_t request, int p);
    if ((request.address % 32) != 0 || (request.beats == 2 && (request.address % 64) != 0)) begin
      $error("tb_jk_bsfe: requester %0d read of %0d beats at %h", p + 1, request.beats,
             request.address);
      errors++;
    end
  endfunction

  // Return bus: one beat a cycle from any requester whose oldest read is due,
  // with foreign beats mixed in that the front end must ignore
  always @(negedge clk) begin
    int candidates[$];
    int pick;
    longint beat;
    return_valid <= 1'b0;
    return_mine  <= 1'b0;
    candidates.delete();
    for (int r = 0; r < Requesters; r++) begin
      if (reads[r].size() != 0 && reads[r][0].due <= cycle) candidates.push_back(r);
    end
    if (candidates.size() != 0 && (mode == ModeThroughput || random_below(8) != 0)) begin
      pick = candidates[random_below(candidates.size())];
      beat = reads[pick][0].address / 32 + beats_sent[pick];
      return_valid         <= 1'b1;
      return_mine          <= 1'b1;
      return_kind          <= (pick == 0) ? `JK_READ_HEADER : 3'(`JK_READ_STREAM_0 + pick - 1);
      return_data          <= memory[beat_index(32*beat)];
      return_poison        <= poison_kind[beat_index(32*beat)] != 2'd0;
      return_poison_window <= poison_kind[beat_index(32*beat)] == 2'(PoisonWindow);
      beats_sent[pick]++;
      if (pick == 0) header_returned++;
      if (beats_sent[pick] == reads[pick][0].beats) begin
        beats_sent[pick] = 0;
        void'(reads[pick].pop_front());
      end
      if (pick > 0) stream_out[pick-1]--;
    end else if (mode != ModeThroughput && random_below(6) == 0) begin
      return_valid         <= 1'b1;
      return_mine          <= random_below(2) == 0;
      return_kind          <= (random_below(2) == 0) ? `JK_READ_CONTEXT : `JK_READ_DESCRIPTOR;
      return_data          <= {4{next_random()}};
      return_poison        <= random_below(2) == 0;
      return_poison_window <= random_below(2) == 0;
      if (random_below(2) == 0) begin
        return_kind <= 3'(`JK_READ_STREAM_0 + random_below(Streams));
        return_mine <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Case data
  // ===========================================================================
  longint case_address;
  longint case_length;
  int     case_slice;
  int     case_slices_log2;
  int     case_rows;
  int     case_first;
  int     expect_error;
  int     expect_width;
  int     expect_height;
  longint expect_image;
  int     abort_after;
  longint entry_offset     [Streams];
  longint entry_length     [Streams];
  int     resume;
  int     restore_delay;
  longint restore_count    [Streams];
  logic   restored;
  logic   first_read       [Streams];

  int     file;
  int     cases_run = 0;
  int     header_checked = 0;
  longint bits_checked = 0;

  function automatic logic [63:0] read_word();
    logic [63:0] value;
    int          count;
    count = $fscanf(file, "%h", value);
    if (count != 1) $fatal(1, "tb_jk_bsfe: cases.txt ends early");
    return value;
  endfunction

  task automatic read_case();
    case_address     = longint'(read_word());
    case_length      = longint'(read_word());
    case_slice       = int'(read_word());
    case_slices_log2 = int'(read_word());
    case_rows        = int'(read_word());
    case_first       = int'(read_word());
    expect_error     = int'(read_word());
    expect_width     = int'(read_word());
    expect_height    = int'(read_word());
    expect_image     = longint'(read_word());
    mode             = int'(read_word());
    abort_after      = int'(read_word());
    for (int p = 0; p < Streams; p++) begin
      entry_offset[p] = longint'(read_word());
      entry_length[p] = longint'(read_word());
    end
    resume        = int'(read_word());
    restore_delay = int'(read_word());
    for (int p = 0; p < Streams; p++) restore_count[p] = longint'(read_word());
  endtask

  function automatic void check_stream_read(int p, read_t request);
    longint first;
    longint beyond;
    first  = case_address + entry_offset[p];
    beyond = first + ((entry_length[p] + 31) / 32) * 32;
    if (request.address < first || request.address + 32 * request.beats > beyond) begin
      $error("tb_jk_bsfe: stream %0d read at %h outside its substream %h to %h", p,
             request.address, first, beyond);
      errors++;
    end
    // A restarted stream reads from the line that holds byte C / 8 on, and
    // never a beat before the one that holds it
    if (resume != 0 && entry_length[p] != 0) begin
      if (!restored) begin
        $error("tb_jk_bsfe: stream %0d read at %h before its restore", p, request.address);
        errors++;
      end else begin
        if (first_read[p] && (request.address >> 6) != ((first + restore_count[p] / 8) >> 6)) begin
          $error("tb_jk_bsfe: stream %0d restarted at bit %0d reads first at %h", p,
                 restore_count[p], request.address);
          errors++;
        end
        if (request.address < first + 32 * (restore_count[p] / 256)) begin
          $error("tb_jk_bsfe: stream %0d restarted at bit %0d reads at %h", p, restore_count[p],
                 request.address);
          errors++;
        end
      end
      first_read[p] = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Header reads
  // ===========================================================================
  // A first slice reads beats 0 to ceil((64 + 40 S) / 32) - 1 as line reads,
  // the last one a single beat when the table ends in the first half of its
  // line. Any other slice reads the header line and the two beats holding its
  // 40 bytes at 64 + 40 s.
  function automatic int header_beat_total();
    return case_first != 0 ? (64 + 40 * (1 << case_slices_log2) + 31) / 32 : 4;
  endfunction

  function automatic logic expected_header_beat(int beat);
    int own;
    own = (64 + 40 * case_slice) / 32;
    if (case_first != 0) return beat < header_beat_total();
    return beat == 0 || beat == 1 || beat == own || beat == own + 1;
  endfunction

  task automatic check_header_reads();
    int     reads_of      [HeaderBeatsMax];
    longint relative;
    int     beat;
    int     total;
    logic   shape;
    total = 0;
    for (int b = 0; b < HeaderBeatsMax; b++) reads_of[b] = 0;
    foreach (header_requests[i]) begin
      relative = header_requests[i].address - case_address;
      total += header_requests[i].beats;
      if (case_first != 0) begin
        shape = relative % 64 == 0 && (header_requests[i].beats == 2 ||
                                       relative / 32 == header_beat_total() - 1);
        if (!shape) begin
          $error("tb_jk_bsfe: case %0d: first slice header read of %0d beats at %h", cases_run,
                 header_requests[i].beats, header_requests[i].address);
          errors++;
        end
      end
      for (int k = 0; k < header_requests[i].beats; k++) begin
        if (relative < 0 || relative / 32 + k >= HeaderBeatsMax) begin
          $error("tb_jk_bsfe: case %0d: header read at %h outside the header and table",
                 cases_run, header_requests[i].address);
          errors++;
        end else begin
          beat = int'(relative / 32) + k;
          reads_of[beat]++;
        end
      end
    end
    for (int b = 0; b < HeaderBeatsMax; b++) begin
      if (reads_of[b] != int'(expected_header_beat(b))) begin
        $error("tb_jk_bsfe: case %0d: header beat %0d read %0d times, expected %0d", cases_run,
               b, reads_of[b], expected_header_beat(b));
        errors++;
      end
    end
    if (total != header_beat_total() || header_returned != total) begin
      $error("tb_jk_bsfe: case %0d: %0d header beats requested and %0d returned, expected %0d",
             cases_run, total, header_returned, header_beat_total());
      errors++;
    end
    header_checked++;
  endtask

  // ===========================================================================
  // Consumers, one a partition
  // ===========================================================================
  longint consumed           [Streams];
  longint taken              [Streams];
  longint done_cycle         [Streams];
  longint busy_cycles        [Streams];
  longint empty_cycles       [Streams];
  logic   consuming;

  // Bits consumed as they stood before each of the last clock edges, the
  // newest first, and the cycles since the stream's last start
  longint history            [Streams] [RemainingLag+1];
  int     settle             [Streams];
  longint counts_checked = 0;

  function automatic int expected_kind(int p, longint position);
    longint byte_address;
    byte_address = case_address + entry_offset[p] + (position >> 3);
    return poison_kind[beat_index(byte_address)];
  endfunction

  function automatic logic expected_bit(int p, longint position);
    longint byte_address;
    byte_address = case_address + entry_offset[p] + (position >> 3);
    return memory_byte(byte_address) [7-(position&7)];
  endfunction

  // Every valid bit and flag is checked each cycle, then a random count taken
  always @(negedge clk) begin
    int     valid;
    int     count;
    longint position;
    longint limit;
    logic   expect_past;
    int     kind;
    for (int p = 0; p < Streams; p++) begin
      count = 0;
      if (consuming) begin
        valid = int'(bits_valid[6*p+:6]);
        limit = 8 * entry_length[p];
        if (valid > 32) begin
          $error("tb_jk_bsfe: stream %0d offers %0d bits", p, valid);
          errors++;
        end
        if (bits_length_zero[p] !== (entry_length[p] == 0)) begin
          $error("tb_jk_bsfe: stream %0d length_zero %0d with L %0d", p, bits_length_zero[p],
                 entry_length[p]);
          errors++;
        end
        if (settle[p] >= 2 &&
            bits_at_end[p] !== ((consumed[p] > limit - 8) && (consumed[p] <= limit))) begin
          $error("tb_jk_bsfe: stream %0d at_end %0d at bit %0d of %0d", p, bits_at_end[p],
                 consumed[p], limit);
          errors++;
        end
        for (int i = 0; i < valid && i < 32; i++) begin
          position    = consumed[p] + i;
          expect_past = position >= limit;
          kind        = expect_past ? 0 : expected_kind(p, position);
          if (bits_past_end[32*p+31-i] !== expect_past ||
              bits_window[32*p+31-i] !== (expect_past ? 1'b0 : expected_bit(
                  p, position
              )) || bits_poison_window[32*p+31-i] !== (kind == PoisonWindow) ||
                  bits_poison_read[32*p+31-i] !== (kind == PoisonRead)) begin
            $error("tb_jk_bsfe: stream %0d bit %0d: data %0d past_end %0d window %0d read %0d", p,
                   position, bits_window[32*p+31-i], bits_past_end[32*p+31-i],
                   bits_poison_window[32*p+31-i], bits_poison_read[32*p+31-i]);
            errors++;
          end
          bits_checked++;
        end
        if (consumed[p] < limit + TailBits) begin
          count = (mode == ModeThroughput) ? valid : random_below(valid + 1);
          if (random_below(16) == 0 && mode != ModeThroughput) count = 0;
        end
        if (consumed[p] < limit && consumed[p] + count >= limit) done_cycle[p] = cycle;
        if (consumed[p] < limit) begin
          busy_cycles[p]++;
          if (valid == 0) empty_cycles[p]++;
        end
        // The bit count takes each consume CountLag cycles late
        if (settle[p] >= SettleCycles &&
            longint'(stream_bit_count[32*p+:32]) != history[p][CountLag]) begin
          $error("tb_jk_bsfe: stream %0d bit count %0d, expected %0d", p,
                 stream_bit_count[32*p+:32], history[p][CountLag]);
          errors++;
        end
        counts_checked++;
      end
      bits_consume[6*p+:6] <= 6'(count);
      taken[p] = count;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < Streams; p++) begin
      consumed[p] += taken[p];
      for (int i = RemainingLag; i > 0; i--) history[p][i] = history[p][i-1];
      history[p][0] = consumed[p];
      if (settle[p] < SettleCycles) settle[p]++;
    end
  end

  // The remaining bits of every stream, 8 x L - C or zero past the end,
  // summed RemainingLag cycles late
  function automatic longint expected_remaining();
    longint total;
    longint left;
    total = 0;
    for (int p = 0; p < Streams; p++) begin
      left = 8 * entry_length[p] - history[p][RemainingLag];
      if (left > 0) total += left;
    end
    return total;
  endfunction

  task automatic check_remaining();
    logic ready;
    ready = 1'b1;
    for (int p = 0; p < Streams; p++) if (settle[p] < SettleCycles) ready = 1'b0;
    if (ready) begin
      if (longint'(stream_remaining_bits) != expected_remaining()) begin
        $error("tb_jk_bsfe: case %0d remaining bits %0d, expected %0d", cases_run,
               stream_remaining_bits, expected_remaining());
        errors++;
      end
      counts_checked++;
    end
  endtask

  // Positions of a stream that starts at bit C
  task automatic set_position(int p, longint count);
    consumed[p] = count;
    taken[p]    = 0;
    for (int i = 0; i <= RemainingLag; i++) history[p][i] = count;
    settle[p] = 0;
  endtask

  // ===========================================================================
  // One case
  // ===========================================================================
  task automatic run_case();
    longint start_cycle;
    longint header_cycle;
    logic   all_done;
    longint limit;

    // A new slice starts only with every read of the last one delivered
    while (!reads_idle) @(negedge clk);
    @(negedge clk);
    frame_address <= 40'(case_address);
    frame_length  <= 32'(case_length);
    slice_index   <= 3'(case_slice);
    slices_log2   <= 2'(case_slices_log2);
    rows          <= 7'(case_rows);
    first         <= case_first != 0;
    stream_resume <= resume != 0;
    start         <= 1'b1;
    restored = 1'b0;
    header_requests.delete();
    header_returned = 0;
    for (int p = 0; p < Streams; p++) begin
      set_position(p, 0);
      done_cycle[p]   = 0;
      busy_cycles[p]  = 0;
      empty_cycles[p] = 0;
      first_read[p]   = 1'b1;
    end
    @(negedge clk);
    start         <= 1'b0;
    first         <= 1'b0;
    stream_resume <= 1'b0;
    start_cycle = cycle;

    // Nothing remains before the length table is read
    while (!header_done) begin
      @(negedge clk);
      if (cycle - start_cycle > SettleCycles && stream_remaining_bits !== '0) begin
        $error("tb_jk_bsfe: case %0d: %0d bits remaining before the length table", cases_run,
               stream_remaining_bits);
        errors++;
      end
      if (cycle - start_cycle > HeaderCycles)
        $fatal(1, "tb_jk_bsfe: case %0d header hangs", cases_run);
    end
    header_cycle = cycle;
    if (header_error !== 1'(expect_error)) begin
      $error("tb_jk_bsfe: case %0d at %h slice %0d first %0d: header_error %0d, expected %0d",
             cases_run, case_address, case_slice, case_first, header_error, expect_error);
      errors++;
    end
    // The result covers every header beat, so none is still out
    if (header_returned != header_beat_total()) begin
      $error("tb_jk_bsfe: case %0d: header_done after %0d of %0d header beats", cases_run,
             header_returned, header_beat_total());
      errors++;
    end
    if (expect_error == 0 && (int'(width) != expect_width || int'(height) != expect_height ||
                              longint'(image_address) != expect_image)) begin
      $error("tb_jk_bsfe: case %0d: size %0dx%0d image %h, expected %0dx%0d %h", cases_run, width,
             height, image_address, expect_width, expect_height, expect_image);
      errors++;
    end
    if (expect_error != 0 || header_error) return;

    // Streams; a resumed slice's streams of nonzero length wait for the
    // restore with nothing offered, and then start at their bit counts
    consuming = 1'b1;
    all_done  = 1'b0;
    for (int p = 0; p < Streams; p++) settle[p] = 0;
    while (!all_done) begin
      @(negedge clk);
      if (abort_after != 0 && cycle - header_cycle == longint'(abort_after)) begin
        abort <= 1'b1;
        @(negedge clk);
        abort <= 1'b0;
        consuming = 1'b0;
        break;
      end
      if (resume != 0 && !restored) begin
        for (int p = 0; p < Streams; p++) begin
          if (entry_length[p] != 0) begin
            settle[p] = 0;
            if (bits_valid[6*p+:6] != 6'd0 || bits_consume[6*p+:6] != 6'd0) begin
              $error("tb_jk_bsfe: stream %0d offers bits before its restore", p);
              errors++;
            end
          end
        end
        if (cycle - header_cycle == longint'(restore_delay)) begin
          stream_restore_valid <= 1'b1;
          for (int p = 0; p < Streams; p++) begin
            stream_restore_bit_count[32*p+:32] <= 32'(restore_count[p]);
            if (entry_length[p] != 0) set_position(p, restore_count[p]);
          end
          restored = 1'b1;
          @(negedge clk);
          stream_restore_valid <= 1'b0;
          stream_restore_bit_count <= {5{next_random() [31:0]}};
        end
      end
      check_remaining();
      all_done = 1'b1;
      for (int p = 0; p < Streams; p++) begin
        if (consumed[p] < 8 * entry_length[p] + TailBits) all_done = 1'b0;
      end
      if (cycle - header_cycle > CaseCycles) begin
        $fatal(1, "tb_jk_bsfe: case %0d stalled at bits %0d %0d %0d %0d %0d", cases_run,
               consumed[0], consumed[1], consumed[2], consumed[3], consumed[4]);
      end
    end
    consuming = 1'b0;

    if (abort_after != 0) begin
      start_cycle = cycle;
      while (!reads_idle) begin
        @(negedge clk);
        if (cycle - start_cycle > IdleCycles) $fatal(1, "tb_jk_bsfe: reads not idle after abort");
      end
      repeat (4) @(negedge clk);
      if (bits_valid !== '0) begin
        $error("tb_jk_bsfe: case %0d: bits offered after abort", cases_run);
        errors++;
      end
    end

    if (mode == ModeThroughput) begin
      for (int p = 0; p < Streams; p++) begin
        limit = 8 * entry_length[p];
        if (limit > 0) begin
          $display(
              "tb_jk_bsfe: stream %0d: %0d bits in %0d cycles, %0d.%02d bits per cycle at %0d-cycle latency",
              p, limit, done_cycle[p] - header_cycle, limit / (done_cycle[p] - header_cycle),
              (100 * limit / (done_cycle[p] - header_cycle)) % 100, LatencyFixed);
          $display("tb_jk_bsfe: stream %0d: window empty in %0d of %0d busy cycles", p,
                   empty_cycles[p], busy_cycles[p]);
        end
      end
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  int case_total;
  int poison_total;

  initial begin
    int          poison_file;
    logic [63:0] beat;
    logic [63:0] kind;
    mode      = 0;
    consuming = 1'b0;
    for (int r = 0; r < Requesters; r++) beats_sent[r] = 0;
    for (int p = 0; p < Streams; p++) stream_out[p] = 0;
    for (int i = 0; i < MemoryBeats; i++) begin
      memory[i]      = '0;
      poison_kind[i] = 2'd0;
    end
    $readmemh("memory.hex", memory);
    poison_file = $fopen("poison.txt", "r");
    if (poison_file == 0) $fatal(1, "tb_jk_bsfe: poison.txt not found");
    if ($fscanf(poison_file, "%h", poison_total) != 1) $fatal(1, "tb_jk_bsfe: poison.txt empty");
    for (int i = 0; i < poison_total; i++) begin
      if ($fscanf(poison_file, "%h %h", beat, kind) != 2) $fatal(1, "tb_jk_bsfe: poison.txt short");
      poison_kind[int'(beat)] = 2'(kind);
    end
    $fclose(poison_file);

    file = $fopen("cases.txt", "r");
    if (file == 0) $fatal(1, "tb_jk_bsfe: cases.txt not found");
    case_total = int'(read_word());

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    for (int i = 0; i < case_total; i++) begin
      read_case();
      run_case();
      while (!reads_idle) @(negedge clk);
      check_header_reads();
      cases_run++;
    end
    $fclose(file);

    while (!reads_idle) @(negedge clk);
    $display("tb_jk_bsfe: %0d cases, %0d bits checked, %0d counts checked", cases_run,
             bits_checked, counts_checked);
    if (errors == 0 && cases_run == case_total && bits_checked > 0 && counts_checked > 0 &&
        header_checked == case_total) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

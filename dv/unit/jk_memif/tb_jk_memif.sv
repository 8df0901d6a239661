// =============================================================================
// tb_jk_memif.sv
// Unit testbench of the memory interface
// =============================================================================

`include "jk_defs.vh"

`ifndef JK_TB_ENGINES
`define JK_TB_ENGINES 8
`endif
`ifndef JK_TB_CHANNELS
`define JK_TB_CHANNELS 16
`endif

module tb_jk_memif;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================
  localparam int NE = `JK_TB_ENGINES;
  localparam int NC = `JK_TB_CHANNELS;
  localparam int LANES = NE + 1;
  localparam int STREAMS = `JK_PARTITIONS * NE;
  localparam int HEADER_BASE = 1;
  localparam int CONTEXT_BASE = 1 + NE;
  localparam int STREAM_BASE = 1 + 2 * NE;
  localparam int REQUESTERS = STREAM_BASE + STREAMS;
  localparam int IDS = 16;
  localparam int GRANULE_W = `JK_ADDR_W - 12;

  localparam longint WatchdogCycles = 1000000;
  localparam int LoadReads = 16;
  localparam int LoadBeats = 2 * LoadReads;
  localparam int LoadBoundCycles = 260;

  localparam logic [39:0] ReadArea = 40'h02_0000_0000;
  localparam int ReadAreaGranules = 64;
  localparam logic [39:0] WriteArea = 40'h03_0000_0000;
  localparam int LaneAreaBytes = 262144;
  localparam int LaneGranules = LaneAreaBytes / 4096;

  // ===========================================================================
  // Clock, reset and the interface
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Requesters
  logic [REQUESTERS-1:0] request_valid = '0;
  logic [REQUESTERS-1:0] request_beats = '0;
  logic [39:0] request_address[REQUESTERS];
  logic [3:0] request_channel[REQUESTERS];
  logic [NE-1:0] context_mask_drive[NE];

  logic descriptor_read_ready;
  logic [NE-1:0] header_read_ready;
  logic [NE-1:0] context_read_ready;
  logic [STREAMS-1:0] stream_read_ready;
  logic [NE*40-1:0] header_read_address, context_read_address;
  logic [NE*4-1:0] header_read_channel, context_read_channel;
  logic [NE*NE-1:0] context_read_mask;
  logic [STREAMS*40-1:0] stream_read_address;
  logic [STREAMS*4-1:0] stream_read_channel;
  logic [REQUESTERS-1:0] request_ready;

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      header_read_address[e*40+:40]  = request_address[HEADER_BASE+e];
      header_read_channel[e*4+:4]    = request_channel[HEADER_BASE+e];
      context_read_address[e*40+:40] = request_address[CONTEXT_BASE+e];
      context_read_channel[e*4+:4]   = request_channel[CONTEXT_BASE+e];
      context_read_mask[e*NE+:NE]    = context_mask_drive[e];
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_read_address[s*40+:40] = request_address[STREAM_BASE+s];
      stream_read_channel[s*4+:4]   = request_channel[STREAM_BASE+s];
    end
    request_ready = {
      stream_read_ready, context_read_ready, header_read_ready, descriptor_read_ready
    };
  end

  // Return bus
  logic                return_valid;
  logic [         2:0] return_kind;
  logic [      NE-1:0] return_engine_mask;
  logic [       255:0] return_data;
  logic                return_poison;
  logic                return_poison_window;
  logic [      NE-1:0] engine_reads_idle;

  // Write lanes
  logic [   LANES-1:0] write_valid = '0;
  logic [   LANES-1:0] write_ready;
  logic [        39:0] write_address_drive      [LANES];
  logic [        63:0] write_data_drive         [LANES];
  logic [         3:0] write_channel_drive      [LANES];
  logic [   LANES-1:0] write_flush = '0;
  logic [LANES*40-1:0] write_address;
  logic [LANES*64-1:0] write_data;
  logic [ LANES*4-1:0] write_channel;
  logic [   LANES-1:0] lane_idle;
  logic [   LANES-1:0] lane_failed;
  logic [   LANES-1:0] lane_clear = '0;
  logic                completion_answer_valid;
  logic                completion_answer_failed;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      write_address[l*40+:40] = write_address_drive[l];
      write_data[l*64+:64]    = write_data_drive[l];
      write_channel[l*4+:4]   = write_channel_drive[l];
    end
  end

  // Windows
  logic [GRANULE_W-1:0] window_base_table [16];
  logic [GRANULE_W-1:0] window_limit_table[16];
  logic [16*GRANULE_W-1:0] window_base, window_limit;
  always_comb begin
    for (int c = 0; c < 16; c++) begin
      window_base[c*GRANULE_W+:GRANULE_W]  = window_base_table[c];
      window_limit[c*GRANULE_W+:GRANULE_W] = window_limit_table[c];
    end
  end

  // AXI4
  logic         m_axi_arvalid;
  logic         m_axi_arready = 1'b0;
  logic [  3:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_rvalid = 1'b0;
  logic         m_axi_rready;
  logic [  3:0] m_axi_rid = '0;
  logic [255:0] m_axi_rdata = '0;
  logic [  1:0] m_axi_rresp = '0;
  logic         m_axi_rlast = 1'b0;
  logic         m_axi_awvalid;
  logic         m_axi_awready = 1'b0;
  logic [  3:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready = 1'b0;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_bready;
  logic [  3:0] m_axi_bid = '0;
  logic [  1:0] m_axi_bresp = '0;

  jk_memif #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(NC)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .descriptor_read_valid  (request_valid[0]),
      .descriptor_read_ready  (descriptor_read_ready),
      .descriptor_read_address(request_address[0]),
      .descriptor_read_beats  (request_beats[0]),
      .descriptor_read_channel(request_channel[0]),
      .header_read_valid      (request_valid[HEADER_BASE+:NE]),
      .header_read_ready      (header_read_ready),
      .header_read_address    (header_read_address),
      .header_read_beats      (request_beats[HEADER_BASE+:NE]),
      .header_read_channel    (header_read_channel),
      .context_read_valid     (request_valid[CONTEXT_BASE+:NE]),
      .context_read_ready     (context_read_ready),
      .context_read_address   (context_read_address),
      .context_read_beats     (request_beats[CONTEXT_BASE+:NE]),
      .context_read_channel   (context_read_channel),
      .context_read_mask      (context_read_mask),
      .stream_read_valid      (request_valid[STREAM_BASE+:STREAMS]),
      .stream_read_ready      (stream_read_ready),
      .stream_read_address    (stream_read_address),
      .stream_read_beats      (request_beats[STREAM_BASE+:STREAMS]),
      .stream_read_channel    (stream_read_channel),
      .return_valid           (return_valid),
      .return_kind            (return_kind),
      .return_engine_mask     (return_engine_mask),
      .return_data            (return_data),
      .return_poison          (return_poison),
      .return_poison_window   (return_poison_window),
      .engine_reads_idle      (engine_reads_idle),
      .write_valid            (write_valid),
      .write_ready            (write_ready),
      .write_address          (write_address),
      .write_data             (write_data),
      .write_channel          (write_channel),
      .write_flush            (write_flush),
      .lane_idle              (lane_idle),
      .lane_failed            (lane_failed),
      .lane_clear             (lane_clear),
      .completion_answer_valid(completion_answer_valid),
      .completion_answer_error(completion_answer_failed),
      .window_base            (window_base),
      .window_limit           (window_limit),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp)
  );

  // ===========================================================================
  // Random numbers and content
  // ===========================================================================
  // xorshift64*, one state per process so that the draws do not depend on
  // the order in which the simulator runs the processes
  localparam int DrawRequests = 0;
  localparam int DrawReads = 1;
  localparam int DrawWrites = 2;
  localparam int DrawMemory = 3;
  localparam int DrawSetup = 4;
  longint unsigned draw_state[5] = '{
      64'h0123_4567_89AB_CDEF,
      64'h1357_9BDF_2468_ACE0,
      64'h2468_1357_FEDC_BA98,
      64'hACE0_2468_1357_9BDF,
      64'hC0FF_EE00_1234_5678
  };

  function automatic int unsigned draw(input int stream);
    longint unsigned state;
    state = draw_state[stream];
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    draw_state[stream] = state;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned draw_range(input int stream, input int unsigned low,
                                             input int unsigned high);
    return low + draw(stream) % (high - low + 1);
  endfunction

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 31);
    x = x * 64'h7FB5_D329_728E_A185;
    x = x ^ (x >> 27);
    x = x * 64'h81DA_DEF4_BC2D_D44D;
    x = x ^ (x >> 33);
    return x;
  endfunction

  // Read data of a 32-byte beat
  function automatic logic [255:0] read_pattern(input logic [39:0] address);
    logic [255:0] data;
    for (int w = 0; w < 4; w++) data[w*64+:64] = mix({24'h5EED01, address + 40'(8 * w)});
    return data;
  endfunction

  // Initial content of a written byte
  function automatic logic [7:0] fill_byte(input logic [39:0] address);
    logic [63:0] word;
    word = mix({24'hF111ED, address & ~40'h7});
    return word[8*address[2:0]+:8];
  endfunction

  // Error responses of the memory
  localparam int ReadSlverr = 1;
  localparam int ReadDecerr = 2;
  function automatic int read_error(input logic [39:0] address);
    logic [63:0] hash;
    hash = mix({24'hE4404E, address >> 5});
    if (hash[7:0] < 8'd9) return ReadSlverr;
    if (hash[7:0] < 8'd16) return ReadDecerr;
    return 0;
  endfunction

  function automatic bit write_error(input logic [39:0] address);
    logic [63:0] hash;
    hash = mix({24'hBAD0BE, address >> 6});
    return hash[7:0] < 8'd10;
  endfunction

  // Mostly a channel whose window holds every area, else any channel
  function automatic logic [3:0] pick_channel(input int stream);
    if (draw_range(stream, 1, 100) <= 70) return 4'(4 * draw_range(stream, 0, (NC - 1) / 4));
    return 4'(draw_range(stream, 0, NC - 1));
  endfunction

  // A lane writes half the time through a wide channel, often through the
  // channel whose window lies on its own area
  function automatic logic [3:0] pick_write_channel(input int lane);
    int own;
    int choice;
    own = 2 * lane + 1;
    choice = draw_range(DrawWrites, 1, 100);
    if (choice <= 50) return 4'(4 * draw_range(DrawWrites, 0, (NC - 1) / 4));
    if (choice <= 80 && own < NC) return 4'(own);
    return 4'(draw_range(DrawWrites, 0, NC - 1));
  endfunction

  function automatic bit window_allows(input logic [3:0] channel, input logic [39:0] address);
    if (int'(channel) >= NC) return 1'b0;
    return address[39:12] >= window_base_table[channel] &&
        address[39:12] <= window_limit_table[channel];
  endfunction

  // ===========================================================================
  // Test control
  // ===========================================================================
  int errors = 0;

  // Memory timing
  bit fixed_latency = 1'b0;
  bit in_order = 1'b0;
  int latency_low = 50;
  int latency_high = 400;
  int ready_percent = 70;
  int gap_percent = 20;

  // Read traffic
  int stream_reads = 0;
  int header_reads = 0;
  int descriptor_reads = 0;
  int loads_per_engine = 0;
  int gang_size = 1;
  int issue_percent = 60;
  bit sparse = 1'b0;

  // Resume reads: context reads of one engine with its own mask alone
  localparam logic [39:0] ResumeArea = ReadArea + 40'h2_0000;
  int resume_reads_left[NE];
  bit resume_engine[NE];
  logic [39:0] resume_address[NE];
  int resume_beats = 0;

  // Write traffic

  // ===========================================================================
  // Read requesters and return checks
  // ===========================================================================
  typedef struct packed {
    logic [39:0] address;
    logic        poison;
    logic        window;
  } beat_t;

  beat_t expected_beats[REQUESTERS][$];
  int reads_left[REQUESTERS];
  int reserved[REQUESTERS];
  int buffered[REQUESTERS];
  int capacity[REQUESTERS];
  bit stalled[REQUESTERS];

  // Context loads
  int load_reads_left[NE];
  logic [39:0] load_address[NE];
  logic [3:0] load_channel[NE];
  logic [NE-1:0] load_mask[NE];
  int loads_left[NE];
  int delivering_engine = -1;
  int delivering_beats = 0;
  bit directed_load = 1'b0;
  longint load_start_cycle = 0;
  longint load_end_cycle = 0;
  int returned_beats = 0;
  int window_beats = 0;
  int error_beats = 0;

  function automatic int requester_of(input logic [2:0] kind, input logic [NE-1:0] mask);
    int engine;
    engine = -1;
    for (int e = NE - 1; e >= 0; e--) if (mask[e]) engine = e;
    case (kind)
      `JK_READ_DESCRIPTOR: return (mask == '0) ? 0 : -1;
      `JK_READ_HEADER: return ($onehot(mask)) ? HEADER_BASE + engine : -1;
      `JK_READ_CONTEXT: return (engine >= 0) ? CONTEXT_BASE + engine : -1;
      default: begin
        if (!$onehot(mask) || kind > 3'd7) return -1;
        return STREAM_BASE + `JK_PARTITIONS * engine + int'(kind - `JK_READ_STREAM_0);
      end
    endcase
  endfunction

  function automatic int engine_of(input int requester);
    if (requester == 0) return -1;
    if (requester < CONTEXT_BASE) return requester - HEADER_BASE;
    if (requester < STREAM_BASE) return requester - CONTEXT_BASE;
    return (requester - STREAM_BASE) / `JK_PARTITIONS;
  endfunction

  // One new read of requester r, or none
  task automatic plan_read(input int r);
    int beats;
    int bytes;
    logic [39:0] address;
    logic [3:0] channel;
    if (r >= CONTEXT_BASE && r < STREAM_BASE) begin
      int e;
      e = r - CONTEXT_BASE;
      if (resume_reads_left[e] != 0) begin
        beats = draw_range(DrawRequests, 1, 2);
        if (beats == 2) resume_address[e][5:0] = 6'd0;
        request_address[r] <= resume_address[e];
        request_beats[r] <= beats == 2;
        request_channel[r] <= 4'd0;
        context_mask_drive[e] <= NE'(1) << e;
        load_mask[e] = NE'(1) << e;
        resume_address[e] = resume_address[e] + 40'(32 * beats);
        resume_reads_left[e]--;
        reserved[r] += 32 * beats;
        request_valid[r] <= 1'b1;
        return;
      end
      if (load_reads_left[e] == 0) begin
        if (loads_left[e] == 0 || (e % gang_size) != 0) return;
        if (draw_range(DrawRequests, 1, 100) > 5) return;
        loads_left[e]--;
        load_reads_left[e] = LoadReads;
        load_address[e] = ReadArea +
            40'(draw_range(DrawRequests, 0, ReadAreaGranules * 64 - 17) * 64);
        load_channel[e] = directed_load ? 4'd0 : pick_channel(DrawRequests);
        load_mask[e] = '0;
        for (int g = 0; g < gang_size; g++) load_mask[e][e+g] = 1'b1;
      end
      request_address[r] <= load_address[e];
      request_beats[r] <= 1'b1;
      request_channel[r] <= load_channel[e];
      context_mask_drive[e] <= load_mask[e];
      load_address[e] = load_address[e] + 40'd64;
      load_reads_left[e]--;
      reserved[r] += 64;
      request_valid[r] <= 1'b1;
      return;
    end
    if (reads_left[r] == 0) return;
    if (draw_range(DrawRequests, 1, 100) > issue_percent) return;
    if (r == 0) beats = 1;
    else if (r < CONTEXT_BASE) beats = (draw_range(DrawRequests, 0, 3) == 0) ? 1 : 2;
    else beats = draw_range(DrawRequests, 1, 2);
    bytes = 32 * beats;
    if (capacity[r] - reserved[r] < bytes) return;
    address = ReadArea + 40'(draw_range(DrawRequests, 0, ReadAreaGranules * 128 - 2) * 32);
    if (beats == 2) address[5:0] = 6'd0;
    channel = pick_channel(DrawRequests);
    reads_left[r]--;
    reserved[r] += bytes;
    request_address[r] <= address;
    request_beats[r]   <= beats == 2;
    request_channel[r] <= channel;
    request_valid[r]   <= 1'b1;
  endtask

  // Beats expected for a read taken by the interface
  task automatic expect_read(input int r);
    bit allowed;
    int error;
    logic [39:0] address;
    allowed = window_allows(request_channel[r], request_address[r]);
    for (int b = 0; b <= int'(request_beats[r]); b++) begin
      beat_t beat;
      address = request_address[r] + 40'(32 * b);
      error = read_error(address);
      beat.address = address;
      beat.poison = !allowed || (error != 0);
      beat.window = !allowed;
      expected_beats[r].push_back(beat);
      if (!allowed) window_beats++;
      else if (error != 0) error_beats++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= '0;
    end else begin
      // Idle flags before this edge: a read waiting, taken or undelivered
      // keeps its engines busy
      for (int e = 0; e < NE; e++) begin
        bit busy;
        busy = 1'b0;
        for (int r = 1; r < REQUESTERS; r++) begin
          if (engine_of(r) == e && (request_valid[r] || expected_beats[r].size() != 0)) busy = 1;
        end
        for (int g = 0; g < NE; g++) begin
          if (load_mask[g][e] && (request_valid[CONTEXT_BASE+g] ||
                                  expected_beats[CONTEXT_BASE+g].size() != 0)) begin
            busy = 1;
          end
        end
        if (busy && engine_reads_idle[e]) begin
          $error("engine_reads_idle[%0d] while a read of the engine is outstanding", e);
          errors++;
        end
      end

      // Returned beat
      if (return_valid) begin
        int r;
        r = requester_of(return_kind, return_engine_mask);
        returned_beats++;
        if (r < 0) begin
          $error("return: kind %0d with engine mask %b names no requester", return_kind,
                 return_engine_mask);
          errors++;
        end else if (expected_beats[r].size() == 0) begin
          $error("return: unexpected beat for requester %0d", r);
          errors++;
        end else begin
          beat_t beat;
          logic [255:0] data;
          beat = expected_beats[r].pop_front();
          data = beat.window ? '0 : read_pattern(beat.address);
          if (return_data !== data || return_poison !== beat.poison ||
              return_poison_window !== beat.window) begin
            $error("return: requester %0d beat %h: data %s, poison %b/%b, expected %b/%b", r,
                   beat.address, (return_data === data) ? "matches" : "differs", return_poison,
                   return_poison_window, beat.poison, beat.window);
            errors++;
          end
          if (r >= CONTEXT_BASE && r < STREAM_BASE) begin
            int e;
            e = r - CONTEXT_BASE;
            if (return_engine_mask !== load_mask[e]) begin
              $error("return: context beat of engine %0d with mask %b, expected %b", e,
                     return_engine_mask, load_mask[e]);
              errors++;
            end
            if (delivering_engine >= 0 && delivering_engine != e) begin
              $error("return: context beat of engine %0d inside the load of engine %0d", e,
                     delivering_engine);
              errors++;
            end
            if (resume_engine[e]) begin
              resume_beats++;
            end else begin
              delivering_engine = e;
              delivering_beats++;
            end
            if (delivering_beats == LoadBeats) begin
              delivering_engine = -1;
              delivering_beats = 0;
              load_end_cycle = cycle;
            end
          end
          if (r >= STREAM_BASE) buffered[r] += 32;
          else reserved[r] -= 32;
        end
      end

      // Consumers of the stream buffers
      for (int r = STREAM_BASE; r < REQUESTERS; r++) begin
        if (!stalled[r] && buffered[r] >= 32 && draw_range(DrawRequests, 0, 1) == 1) begin
          buffered[r] -= 32;
          reserved[r] -= 32;
        end
      end

      // Taken reads and new ones
      for (int r = 0; r < REQUESTERS; r++) begin
        if (request_valid[r] && request_ready[r]) begin
          expect_read(r);
          request_valid[r] <= 1'b0;
          if (r >= CONTEXT_BASE && r < STREAM_BASE && load_start_cycle < 0) begin
            load_start_cycle = cycle;
          end
          plan_read(r);
        end else if (!request_valid[r]) begin
          plan_read(r);
        end
      end

    end
  end

  function automatic bit reads_done();
    for (int r = 0; r < REQUESTERS; r++) begin
      if (request_valid[r] || expected_beats[r].size() != 0) return 1'b0;
      if (!stalled[r] && reads_left[r] != 0) return 1'b0;
    end
    for (int e = 0; e < NE; e++) begin
      if (load_reads_left[e] != 0 || ((e % gang_size) == 0 && loads_left[e] != 0)) return 1'b0;
      if (resume_reads_left[e] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Memory: reads
  // ===========================================================================
  typedef struct {
    logic [39:0] address;
    int          beats;
    int          sent;
    longint      ready_cycle;
  } read_t;

  read_t pending_reads[IDS][$];
  int reads_outstanding = 0;
  int reads_outstanding_peak = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      // Address taken
      if (m_axi_arvalid && m_axi_arready) begin
        read_t read;
        if (m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01 || m_axi_arlen > 8'd1 ||
            m_axi_arcache != 4'b0011 || m_axi_arprot != 3'b000 ||
            m_axi_araddr[4:0] != 5'd0 || (m_axi_arlen == 8'd1 && m_axi_araddr[5])) begin
          $error("AR: bad read len %0d size %0d burst %0d at %h", m_axi_arlen, m_axi_arsize,
                 m_axi_arburst, m_axi_araddr);
          errors++;
        end
        read.address = m_axi_araddr;
        read.beats = int'(m_axi_arlen) + 1;
        read.sent = 0;
        read.ready_cycle = cycle +
            (fixed_latency ? 200 : draw_range(DrawReads, latency_low, latency_high));
        pending_reads[m_axi_arid].push_back(read);
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_peak) reads_outstanding_peak = reads_outstanding;
        if (reads_outstanding > `JK_READ_SLOTS) begin
          $error("AR: %0d reads outstanding", reads_outstanding);
          errors++;
        end
        if (pending_reads[m_axi_arid].size() > 2) begin
          $error("AR: %0d reads outstanding on ID %0d", pending_reads[m_axi_arid].size(),
                 m_axi_arid);
          errors++;
        end
      end
      m_axi_arready <= draw_range(DrawReads, 1, 100) <= ready_percent;

      // Beat taken
      if (m_axi_rvalid) begin
        if (!m_axi_rready) begin
          $error("R: rready low outside reset");
          errors++;
        end
        pending_reads[m_axi_rid][0].sent++;
        if (pending_reads[m_axi_rid][0].sent == pending_reads[m_axi_rid][0].beats) begin
          void'(pending_reads[m_axi_rid].pop_front());
          reads_outstanding--;
        end
      end

      // Next beat, from any ID whose oldest read is due, interleaved
      m_axi_rvalid <= 1'b0;
      if (draw_range(DrawReads, 1, 100) > gap_percent) begin
        int due[$];
        due.delete();
        for (int id = 0; id < IDS; id++) begin
          if (pending_reads[id].size() != 0 && pending_reads[id][0].ready_cycle <= cycle) begin
            due.push_back(id);
          end
        end
        if (due.size() != 0) begin
          int id;
          logic [39:0] address;
          int error;
          id = due[draw_range(DrawReads, 0, due.size()-1)];
          if (in_order) begin
            foreach (due[i]) begin
              if (pending_reads[due[i]][0].ready_cycle < pending_reads[id][0].ready_cycle) begin
                id = due[i];
              end
            end
          end
          address = pending_reads[id][0].address + 40'(32 * pending_reads[id][0].sent);
          error   = read_error(address);
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= 4'(id);
          m_axi_rdata <= read_pattern(address);
          m_axi_rresp <= (error == ReadSlverr) ? 2'b10 : (error == ReadDecerr) ? 2'b11 : 2'b00;
          m_axi_rlast <= pending_reads[id][0].sent + 1 == pending_reads[id][0].beats;
        end
      end
    end
  end

  // ===========================================================================
  // Write lanes and the combining model
  // ===========================================================================
  typedef struct packed {
    logic [39:0] address;
    logic        len;
    logic [31:0] strobe0;
    logic [31:0] strobe1;
  } write_t;

  write_t        expected_writes   [LANES]          [$];
  int            refused_lines = 0;
  int            error_lines = 0;
  logic   [63:0] expected_words    [logic   [39:0]];
  int            responses_due     [LANES];
  bit            failure_due       [LANES];

  // Answers of the completion lane, one per line in the order they close
  bit            answers_expected  [    $];
  int            answers_seen = 0;

  // Open line of each lane in the model
  bit            model_open        [LANES];
  logic   [39:0] model_line        [LANES];
  logic   [ 3:0] model_channel     [LANES];
  logic   [ 7:0] model_mask        [LANES];
  logic   [63:0] model_words       [LANES]          [8];
  int            model_next        [LANES];

  // Generator state
  logic   [39:0] lane_next_address [LANES];
  int            lane_run_left     [LANES];
  logic   [ 3:0] lane_run_channel  [LANES];
  bit            lane_run_flush    [LANES];
  int            writes_left       [LANES];

  task automatic close_line(input int l);
    bit allowed;
    bit failed;
    allowed = window_allows(model_channel[l], model_line[l]);
    failed  = !allowed || write_error(model_line[l]);
    if (failed) failure_due[l] = 1'b1;
    if (!allowed) refused_lines++;
    else if (failed) error_lines++;
    if (l == NE) answers_expected.push_back(failed);
    if (allowed) begin
      write_t write;
      if (model_mask[l] == 8'hFF) begin
        write.address = model_line[l];
        write.len = 1'b1;
        write.strobe0 = '1;
        write.strobe1 = '1;
        expected_writes[l].push_back(write);
        responses_due[l]++;
      end else begin
        for (int half = 0; half < 2; half++) begin
          if (model_mask[l][4*half+:4] != 4'd0) begin
            write.address = model_line[l] + 40'(32 * half);
            write.len = 1'b0;
            for (int w = 0; w < 4; w++) begin
              write.strobe0[8*w+:8] = {8{model_mask[l][4*half+w]}};
            end
            write.strobe1 = '0;
            expected_writes[l].push_back(write);
            responses_due[l]++;
          end
        end
      end
    end
    if (!failed) begin
      for (int w = 0; w < 8; w++) begin
        if (model_mask[l][w]) expected_words[model_line[l]+40'(8*w)] = model_words[l][w];
      end
    end
    model_open[l] = 1'b0;
  endtask

  task automatic model_write(input int l, input logic [39:0] address, input logic [63:0] data,
                             input logic [3:0] channel, input bit flush);
    int word;
    word = int'(address[5:3]);
    if (model_open[l] && (address[39:6] != model_line[l][39:6] || word != model_next[l] ||
                          channel != model_channel[l])) begin
      close_line(l);
    end
    if (!model_open[l]) begin
      model_open[l] = 1'b1;
      model_line[l] = {address[39:6], 6'd0};
      model_channel[l] = channel;
      model_mask[l] = '0;
    end
    model_mask[l][word] = 1'b1;
    model_words[l][word] = data;
    model_next[l] = word + 1;
    if (word == 7 || flush) close_line(l);
  endtask

  // Directed writes go ahead of the random ones
  typedef struct packed {
    logic [39:0] address;
    logic [63:0] data;
    logic [3:0]  channel;
    logic        flush;
  } directed_t;

  directed_t directed_writes[LANES][$];

  task automatic plan_write(input int l);
    if (directed_writes[l].size() != 0) begin
      directed_t write;
      write = directed_writes[l].pop_front();
      write_address_drive[l] <= write.address;
      write_data_drive[l] <= write.data;
      write_channel_drive[l] <= write.channel;
      write_flush[l] <= write.flush;
      write_valid[l] <= 1'b1;
      return;
    end
    if (writes_left[l] == 0) return;
    if (draw_range(DrawWrites, 1, 100) > 70) return;
    if (lane_run_left[l] == 0) begin
      int gap;
      gap = (draw_range(DrawWrites, 1, 100) <= 20) ? 0 : draw_range(DrawWrites, 1, 20);
      lane_next_address[l] = lane_next_address[l] + 40'(8 * gap);
      lane_run_left[l] = draw_range(DrawWrites, 1, 24);
      lane_run_channel[l] = pick_write_channel(l);
      lane_run_flush[l] = draw_range(DrawWrites, 0, 1) == 1;
    end
    write_address_drive[l] <= lane_next_address[l];
    write_data_drive[l] <= {draw(DrawWrites), draw(DrawWrites)};
    write_channel_drive[l] <= lane_run_channel[l];
    write_flush[l] <= (lane_run_left[l] == 1 && lane_run_flush[l]) || writes_left[l] == 1;
    write_valid[l] <= 1'b1;
    lane_next_address[l] = lane_next_address[l] + 40'd8;
    lane_run_left[l]--;
    writes_left[l]--;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        // Status against the model, before this edge's write is counted
        if ((model_open[l] || responses_due[l] != 0) && lane_idle[l]) begin
          $error("lane_idle[%0d] with writes buffered or awaiting responses", l);
          errors++;
        end
        if (lane_failed[l] && !failure_due[l]) begin
          $error("lane_failed[%0d] without a failed write", l);
          errors++;
        end

        if (l == NE && completion_answer_valid) begin
          if (answers_expected.size() == 0) begin
            $error("completion answer with no line closed");
            errors++;
          end else begin
            bit failed;
            failed = answers_expected.pop_front();
            answers_seen++;
            if (completion_answer_failed !== failed) begin
              $error("completion answer %0d failed %b, expected %b", answers_seen,
                     completion_answer_failed, failed);
              errors++;
            end
          end
        end

        if (write_valid[l] && write_ready[l]) begin
          model_write(l, write_address_drive[l], write_data_drive[l], write_channel_drive[l],
                      write_flush[l]);
          write_valid[l] <= 1'b0;
          plan_write(l);
        end else if (!write_valid[l]) begin
          plan_write(l);
        end
      end
    end
  end

  function automatic bit writes_done();
    for (int l = 0; l < LANES; l++) begin
      if (writes_left[l] != 0 || write_valid[l] || model_open[l] || responses_due[l] != 0 ||
          directed_writes[l].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Memory: writes
  // ===========================================================================
  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] address;
    logic        len;
  } address_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } data_t;

  typedef struct {
    logic [1:0] resp;
    longint     ready_cycle;
  } response_t;

  address_t write_addresses[$];
  data_t write_beats[$];
  response_t pending_responses[IDS][$];
  logic [7:0] memory_bytes[logic [39:0]];
  int write_transactions = 0;

  task automatic complete_write();
    address_t address;
    data_t beat[2];
    write_t expected;
    bit error;
    int lane;
    response_t response;
    address = write_addresses.pop_front();
    for (int b = 0; b <= int'(address.len); b++) beat[b] = write_beats.pop_front();
    lane = int'(address.id);
    write_transactions++;
    if (beat[int'(address.len)].last !== 1'b1 || (address.len && beat[0].last !== 1'b0)) begin
      $error("W: wlast misplaced in the write at %h", address.address);
      errors++;
    end
    if (lane >= LANES || address.address < WriteArea ||
        (address.address - WriteArea) / LaneAreaBytes != 40'(lane)) begin
      $error("AW: write at %h with ID %0d outside that lane's area", address.address, lane);
      errors++;
      return;
    end
    if (expected_writes[lane].size() == 0) begin
      $error("AW: unexpected write of lane %0d at %h", lane, address.address);
      errors++;
      return;
    end
    expected = expected_writes[lane].pop_front();
    if (address.address !== expected.address || address.len !== expected.len ||
        beat[0].strobe !== expected.strobe0 ||
        (address.len && beat[1].strobe !== expected.strobe1)) begin
      $error("W: lane %0d wrote %h len %0d strobes %h, expected %h len %0d strobes %h", lane,
             address.address, address.len, beat[0].strobe, expected.address, expected.len,
             expected.strobe0);
      errors++;
    end
    error = write_error(address.address);
    if (!error) begin
      for (int b = 0; b <= int'(address.len); b++) begin
        for (int i = 0; i < 32; i++) begin
          if (beat[b].strobe[i]) begin
            memory_bytes[address.address+40'(32*b+i)] = beat[b].data[8*i+:8];
          end
        end
      end
    end
    response.resp = error ? ((draw_range(DrawMemory, 0, 1) == 0) ? 2'b10 : 2'b11) : 2'b00;
    response.ready_cycle = cycle +
        (fixed_latency ? 200 : draw_range(DrawMemory, latency_low, latency_high));
    pending_responses[address.id].push_back(response);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        address_t address;
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awlen > 8'd1 ||
            m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000 ||
            m_axi_awaddr[4:0] != 5'd0 || (m_axi_awlen == 8'd1 && m_axi_awaddr[5])) begin
          $error("AW: bad write len %0d size %0d burst %0d at %h", m_axi_awlen, m_axi_awsize,
                 m_axi_awburst, m_axi_awaddr);
          errors++;
        end
        address.id = m_axi_awid;
        address.address = m_axi_awaddr;
        address.len = m_axi_awlen[0];
        write_addresses.push_back(address);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        data_t beat;
        beat.data   = m_axi_wdata;
        beat.strobe = m_axi_wstrb;
        beat.last   = m_axi_wlast;
        write_beats.push_back(beat);
      end
      while (write_addresses.size() != 0 && write_beats.size() > int'(write_addresses[0].len)) begin
        complete_write();
      end
      m_axi_awready <= draw_range(DrawMemory, 1, 100) <= ready_percent;
      m_axi_wready  <= draw_range(DrawMemory, 1, 100) <= ready_percent;

      // Responses in order per ID
      if (m_axi_bvalid) begin
        int lane;
        lane = int'(m_axi_bid);
        if (!m_axi_bready) begin
          $error("B: bready low outside reset");
          errors++;
        end
        void'(pending_responses[m_axi_bid].pop_front());
        if (lane < LANES) responses_due[lane]--;
      end
      m_axi_bvalid <= 1'b0;
      if (draw_range(DrawMemory, 1, 100) > gap_percent) begin
        int due[$];
        due.delete();
        for (int id = 0; id < IDS; id++) begin
          if (pending_responses[id].size() != 0 &&
              pending_responses[id][0].ready_cycle <= cycle) begin
            due.push_back(id);
          end
        end
        if (due.size() != 0) begin
          int id;
          id = due[draw_range(DrawMemory, 0, due.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= 4'(id);
          m_axi_bresp <= pending_responses[id][0].resp;
        end
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Channel c with c mod 4 = 0 sees every area, c mod 4 = 2 a few granules of
  // the read area, and an odd channel a few granules of the area of lane
  // (c - 1) / 2, where that lane's writes fall
  task automatic set_windows();
    for (int c = 0; c < 16; c++) begin
      if (c % 4 == 0) begin
        window_base_table[c] = ReadArea[39:12] - 28'(draw_range(DrawSetup, 0, 3));
        window_limit_table[c] = WriteArea[39:12] +
            28'(LANES * LaneGranules + draw_range(DrawSetup, 0, 3));
      end else if (c % 4 == 2) begin
        window_base_table[c]  = ReadArea[39:12] + 28'(draw_range(DrawSetup, 0, 40));
        window_limit_table[c] = window_base_table[c] + 28'(draw_range(DrawSetup, 0, 30));
      end else begin
        window_base_table[c] = WriteArea[39:12] +
            28'(LaneGranules * ((c - 1) / 2) + draw_range(DrawSetup, 0, 8));
        window_limit_table[c] = window_base_table[c] + 28'(draw_range(DrawSetup, 0, 4));
        if (c == 15) window_limit_table[c] = window_base_table[c] - 28'd1;
      end
    end
  endtask

  task automatic start_reads(input int streams, input int headers, input int descriptors,
                             input int loads, input int gang, input bit with_stalls);
    gang_size = (gang < NE) ? gang : NE;
    for (int r = 0; r < REQUESTERS; r++) begin
      reserved[r] -= buffered[r];
      buffered[r] = 0;
      stalled[r]  = 1'b0;
      if (r == 0) begin
        reads_left[r] = descriptors;
        capacity[r]   = sparse ? 1024 : 64;
      end else if (r < CONTEXT_BASE) begin
        reads_left[r] = headers;
        capacity[r]   = sparse ? 1024 : 128;
      end else if (r < STREAM_BASE) begin
        reads_left[r] = 0;
        capacity[r]   = 1024;
      end else begin
        reads_left[r] = streams;
        capacity[r] = 64;
        stalled[r] = with_stalls && ((r - STREAM_BASE) % 7 == 3);
      end
    end
    for (int e = 0; e < NE; e++) loads_left[e] = (e % gang_size == 0) ? loads : 0;
  endtask

  task automatic start_writes(input int count);
    for (int l = 0; l < LANES; l++) writes_left[l] = count;
  endtask

  task automatic wait_quiet(input string phase);
    while (!(reads_done() && writes_done())) @(posedge clk);
    repeat (4) @(posedge clk);
    if (engine_reads_idle !== '1) begin
      $error("%s: engine_reads_idle %b after every read was delivered", phase, engine_reads_idle);
      errors++;
    end
    if (lane_idle !== '1) begin
      $error("%s: lane_idle %b after every write was answered", phase, lane_idle);
      errors++;
    end
    if (answers_expected.size() != 0) begin
      $error("%s: %0d completion lines never answered", phase, answers_expected.size());
      errors++;
    end
    for (int l = 0; l < LANES; l++) begin
      if (lane_failed[l] !== failure_due[l]) begin
        $error("%s: lane_failed[%0d] is %b, expected %b", phase, l, lane_failed[l], failure_due[l]);
        errors++;
      end
    end
    // Clear the sticky failures for the next phase
    lane_clear <= '1;
    @(posedge clk);
    lane_clear <= '0;
    @(posedge clk);
    for (int l = 0; l < LANES; l++) failure_due[l] = 1'b0;
    if (lane_failed !== '0) begin
      $error("%s: lane_failed %b after lane_clear", phase, lane_failed);
      errors++;
    end
    $display("%s: cycle %0d, %0d beats returned (%0d refused, %0d with errors), %0d writes", phase,
             cycle, returned_beats, window_beats, error_beats, write_transactions);
    $display(
        "%s: %0d lines refused, %0d with errors, peak %0d reads outstanding, %0d completion lines answered",
        phase, refused_lines, error_lines, reads_outstanding_peak, answers_seen);
  endtask

  logic [39:0] check_start[LANES];

  // Every byte of each lane's area from check_start to the last write
  // Reset in the middle of traffic: the memory model forgets every transfer,
  // as the integrator resets it together with the block, and each lane goes
  // on in a fresh part of its area
  task automatic reset_in_traffic(input int after_cycles);
    repeat (after_cycles) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    for (int r = 0; r < REQUESTERS; r++) begin
      expected_beats[r].delete();
      reads_left[r] = 0;
      reserved[r] = 0;
      buffered[r] = 0;
      stalled[r] = 1'b0;
    end
    for (int e = 0; e < NE; e++) begin
      load_reads_left[e] = 0;
      loads_left[e] = 0;
    end
    delivering_engine = -1;
    delivering_beats  = 0;
    for (int id = 0; id < IDS; id++) begin
      pending_reads[id].delete();
      pending_responses[id].delete();
    end
    reads_outstanding = 0;
    write_addresses.delete();
    write_beats.delete();
    answers_expected.delete();
    for (int l = 0; l < LANES; l++) begin
      expected_writes[l].delete();
      model_open[l] = 1'b0;
      responses_due[l] = 0;
      failure_due[l] = 1'b0;
      writes_left[l] = 0;
      lane_run_left[l] = 0;
      lane_next_address[l] = {lane_next_address[l][39:6] + 34'd2, 6'd0};
      check_start[l] = lane_next_address[l];
    end
    repeat (3) @(posedge clk);
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || return_valid) begin
      $error("reset: a valid output is high in reset");
      errors++;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (engine_reads_idle !== '1 || lane_idle !== '1 || lane_failed !== '0) begin
      $error("reset: idle %b, lane idle %b, lane failed %b after reset", engine_reads_idle,
             lane_idle, lane_failed);
      errors++;
    end
  endtask

  task automatic check_memory();
    int checked;
    checked = 0;
    for (int l = 0; l < LANES; l++) begin
      for (logic [39:0] a = check_start[l]; a < lane_next_address[l] + 40'd64; a = a + 40'd1) begin
        logic [ 7:0] actual;
        logic [ 7:0] expected;
        logic [39:0] word;
        word = {a[39:3], 3'd0};
        actual = memory_bytes.exists(a) ? memory_bytes[a] : fill_byte(a);
        expected = expected_words.exists(word) ? expected_words[word][8*a[2:0]+:8] : fill_byte(a);
        checked++;
        if (actual !== expected) begin
          $error("memory: byte %h of lane %0d is %h, expected %h", a, l, actual, expected);
          errors++;
          if (errors > 20) $fatal(1, "too many errors");
        end
      end
    end
    $display("memory: %0d bytes checked", checked);
  endtask

  // ===========================================================================
  // Directed writes and resume reads
  // ===========================================================================
  // Words of lane l from word first of the line at address, each a run that
  // ends with a flush when asked
  task automatic direct_run(input int l, input logic [39:0] line, input int first, input int count,
                            input logic [3:0] channel, input bit flush,
                            inout logic [39:0] lines[$]);
    for (int w = 0; w < count; w++) begin
      directed_t write;
      write.address = line + 40'(8 * (first + w));
      write.data = {draw(DrawWrites), draw(DrawWrites)};
      write.channel = channel;
      write.flush = flush && w == count - 1;
      directed_writes[l].push_back(write);
      lines.push_back({write.address[39:6], 6'd0});
    end
  endtask

  task automatic check_lines(input string phase, input logic [39:0] lines[$]);
    foreach (lines[i]) begin
      for (int b = 0; b < 64; b++) begin
        logic [39:0] a;
        logic [39:0] word;
        logic [ 7:0] actual;
        logic [ 7:0] expected;
        a = lines[i] + 40'(b);
        word = {a[39:3], 3'd0};
        actual = memory_bytes.exists(a) ? memory_bytes[a] : fill_byte(a);
        expected = expected_words.exists(word) ? expected_words[word][8*a[2:0]+:8] : fill_byte(a);
        if (actual !== expected) begin
          $error("%s: byte %h is %h, expected %h", phase, a, actual, expected);
          errors++;
          if (errors > 20) $fatal(1, "too many errors");
        end
      end
    end
  endtask

  // A write line inside the window of its channel, at its last granule, one
  // granule past it and one granule below its first, on the channel whose
  // window lies on lane 0's area; then partial lines of each shape on lane 1
  // through a channel that sees every area
  task automatic directed_writes_phase();
    logic [39:0] lines[$];
    logic [27:0] base;
    logic [27:0] limit;
    int refused_before;
    int refused_expected;
    logic [39:0] area[2];
    area[0] = WriteArea + 40'(LaneAreaBytes - 16 * 4096);
    area[1] = WriteArea + 40'(LaneAreaBytes + LaneAreaBytes - 16 * 4096);
    base = area[0][39:12] + 28'd4;
    limit = base + 28'd2;
    window_base_table[1] = base;
    window_limit_table[1] = limit;
    refused_before = refused_lines;
    refused_expected = 0;

    // Inside, at the limit's last line, one granule past, one below
    direct_run(0, {base, 12'h000}, 0, 8, 4'd1, 1'b0, lines);
    direct_run(0, {base + 28'd1, 12'h400}, 2, 3, 4'd1, 1'b1, lines);
    direct_run(0, {limit, 12'hFC0}, 0, 8, 4'd1, 1'b0, lines);
    direct_run(0, {limit + 28'd1, 12'h000}, 0, 8, 4'd1, 1'b0, lines);
    direct_run(0, {limit + 28'd1, 12'h040}, 5, 2, 4'd1, 1'b1, lines);
    direct_run(0, {base - 28'd1, 12'hFC0}, 0, 8, 4'd1, 1'b0, lines);
    direct_run(0, {limit, 12'hF80}, 3, 2, 4'd1, 1'b1, lines);
    refused_expected = 3;

    // Partial lines on lane 1 through channel 0
    begin
      logic [39:0] line;
      line = area[1];
      direct_run(1, line, 3, 3, 4'd0, 1'b1, lines);
      direct_run(1, line + 40'h40, 0, 1, 4'd0, 1'b1, lines);
      direct_run(1, line + 40'h80, 4, 4, 4'd0, 1'b0, lines);
      direct_run(1, line + 40'hC0, 0, 8, 4'd0, 1'b0, lines);
      direct_run(1, line + 40'h100, 6, 2, 4'd0, 1'b0, lines);
      direct_run(1, line + 40'h140, 0, 3, 4'd0, 1'b1, lines);
      direct_run(1, line + 40'h180, 2, 1, 4'd0, 1'b0, lines);
      direct_run(1, line + 40'h180, 5, 1, 4'd0, 1'b1, lines);
      direct_run(1, line + 40'h1C0, 7, 1, 4'd0, 1'b1, lines);
      direct_run(1, line + 40'h200, 0, 4, 4'd0, 1'b1, lines);
      direct_run(1, line + 40'h240, 1, 6, 4'd0, 1'b1, lines);
      // The resumed half of a line whose first half was written above
      direct_run(1, line + 40'h200, 4, 4, 4'd0, 1'b0, lines);
    end

    wait_quiet("directed writes");
    if (refused_lines - refused_before != refused_expected) begin
      $error("directed writes: %0d lines refused, expected %0d", refused_lines - refused_before,
             refused_expected);
      errors++;
    end
    check_lines("directed writes", lines);
  endtask

  // Resume reads of one engine, with the engine's own mask alone, in numbers
  // that are not a multiple of a load, then a context load of another engine
  // that must not wait for them
  task automatic resume_reads_phase();
    longint start;
    int reader;
    int loader;
    reader = NE - 1;
    loader = 0;
    fixed_latency = 1'b0;
    ready_percent = 70;
    gap_percent = 20;
    issue_percent = 100;
    start_reads(0, 0, 0, 0, 1, 1'b0);
    for (int e = 0; e < NE; e++) begin
      resume_engine[e]  = e != loader;
      resume_address[e] = ResumeArea + 40'(e * 4096);
    end
    resume_reads_left[reader] = 17;
    start = cycle;
    while (resume_reads_left[reader] != 0 || request_valid[CONTEXT_BASE+reader] ||
           expected_beats[CONTEXT_BASE+reader].size() != 0) begin
      @(posedge clk);
    end
    loads_left[loader] = 1;
    while (!reads_done()) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        $fatal(1, "resume reads: context load of engine %0d waits after 17 resume reads", loader);
      end
    end
    wait_quiet("resume reads alone");

    // Every engine but the loader reading at once, the loader loading twice
    start_reads(0, 0, 0, 2, 1, 1'b0);
    for (int e = 1; e < NE; e++) loads_left[e] = 0;
    for (int e = 0; e < NE; e++) begin
      if (e != loader) resume_reads_left[e] = (e % 2 == 1) ? 33 : 17;
    end
    start = cycle;
    while (!reads_done()) begin
      @(posedge clk);
      if (cycle - start > 40000) $fatal(1, "resume reads: reads not done with loads among them");
    end
    wait_quiet("resume reads with loads");
    $display("resume reads: %0d beats to one-engine masks", resume_beats);
    for (int e = 0; e < NE; e++) resume_engine[e] = 1'b0;
  endtask

  initial begin
    for (int r = 0; r < REQUESTERS; r++) begin
      request_address[r] = '0;
      request_channel[r] = '0;
      reads_left[r] = 0;
      reserved[r] = 0;
      buffered[r] = 0;
      capacity[r] = 0;
      stalled[r] = 1'b0;
    end
    for (int e = 0; e < NE; e++) begin
      context_mask_drive[e] = '0;
      load_reads_left[e] = 0;
      loads_left[e] = 0;
      load_mask[e] = '0;
      resume_reads_left[e] = 0;
      resume_engine[e] = 1'b0;
      resume_address[e] = ResumeArea;
    end
    for (int l = 0; l < LANES; l++) begin
      write_address_drive[l] = '0;
      write_data_drive[l] = '0;
      write_channel_drive[l] = '0;
      lane_next_address[l] = WriteArea + 40'(l * LaneAreaBytes);
      check_start[l] = lane_next_address[l];
      lane_run_left[l] = 0;
      writes_left[l] = 0;
      responses_due[l] = 0;
      failure_due[l] = 1'b0;
      model_open[l] = 1'b0;
    end
    set_windows();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Random latency, backpressure, streams that stop draining
    fixed_latency = 1'b0;
    ready_percent = 70;
    gap_percent   = 20;
    start_reads(120, 20, 80, 4, 2, 1'b1);
    start_writes(1500);
    wait_quiet("random latency");

    // Fixed latency, every engine loading its own image
    fixed_latency = 1'b1;
    start_reads(60, 10, 40, 3, 1, 1'b0);
    start_writes(800);
    wait_quiet("fixed latency");

    // One gang of every engine, with more stalled streams
    fixed_latency = 1'b0;
    ready_percent = 50;
    gap_percent   = 40;
    start_reads(60, 10, 40, 4, NE, 1'b1);
    start_writes(800);
    wait_quiet("whole gang");

    // One context load alone at a fixed 200-cycle latency, in order and
    // without backpressure
    fixed_latency = 1'b1;
    in_order = 1'b1;
    ready_percent = 100;
    gap_percent = 0;
    issue_percent = 100;
    load_start_cycle = -1;
    directed_load = 1'b1;
    start_reads(0, 0, 0, 1, NE, 1'b0);
    wait_quiet("context load");
    directed_load = 1'b0;
    in_order = 1'b0;
    $display("context load: %0d cycles from the first read taken to the last beat",
             load_end_cycle - load_start_cycle);
    if (load_end_cycle - load_start_cycle > LoadBoundCycles) begin
      $error("context load took %0d cycles, bound %0d", load_end_cycle - load_start_cycle,
             LoadBoundCycles);
      errors++;
    end

    // Rare reads from requesters with room for many, at a short latency, so
    // that a read is often granted just as the one before it leaves
    fixed_latency = 1'b0;
    latency_low = 50;
    latency_high = 60;
    ready_percent = 100;
    gap_percent = 0;
    issue_percent = 3;
    sparse = 1'b1;
    start_reads(0, 120, 300, 0, 1, 1'b0);
    wait_quiet("sparse");
    sparse = 1'b0;
    latency_high = 400;

    check_memory();

    // Reset with reads and writes in flight, then traffic from the first
    // cycle after it
    fixed_latency = 1'b0;
    ready_percent = 70;
    gap_percent   = 20;
    issue_percent = 60;
    start_reads(40, 10, 20, 2, 2, 1'b0);
    start_writes(400);
    reset_in_traffic(700);
    start_reads(40, 10, 20, 2, 2, 1'b0);
    start_writes(400);
    wait_quiet("after reset");
    check_memory();

    // Window edges and partial lines of writes, then resume reads
    directed_writes_phase();
    resume_reads_phase();

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule

// =============================================================================
// tb_jk_cabac.sv
// Top-level test of jk_cabac against the reference model
// =============================================================================

`include "jk_defs.vh"

module tb_jk_cabac;

`include "jk_tb_build.svh"

  localparam [1:0] OKAY = 2'b00;
  localparam int PAGE_BASE = 'h100;
  localparam int PAGE_BYTES = 'h80;
  localparam int MAX_ERROR_LINES = 20;

  // Register offsets
  localparam int REG_VERSION = int'(`JK_REG_VERSION);
  localparam int REG_PARAMS = int'(`JK_REG_PARAMS);
  localparam int REG_IRQ_STATUS = int'(`JK_REG_IRQ_STATUS);
  localparam int REG_IRQ_ENABLE = int'(`JK_REG_IRQ_ENABLE);
  localparam int REG_WATCHDOG_LIMIT = int'(`JK_REG_WATCHDOG_LIMIT);
  localparam int REG_ENGINE_BUSY = int'(`JK_REG_ENGINE_BUSY);
  localparam int CH_STATUS = int'(`JK_CH_STATUS);
  localparam int CH_DESC_PRODUCER = int'(`JK_CH_DESC_PRODUCER);
  localparam int CH_DESC_BASE_LO = int'(`JK_CH_DESC_BASE_LO);
  localparam int CH_DESC_BASE_HI = int'(`JK_CH_DESC_BASE_HI);
  localparam int CH_DESC_SIZE = int'(`JK_CH_DESC_SIZE);
  localparam int CH_DESC_CONSUMER = int'(`JK_CH_DESC_CONSUMER);
  localparam int CH_OUT_BASE_LO = int'(`JK_CH_OUT_BASE_LO);
  localparam int CH_OUT_BASE_HI = int'(`JK_CH_OUT_BASE_HI);
  localparam int CH_OUT_SIZE = int'(`JK_CH_OUT_SIZE);
  localparam int CH_OUT_PRODUCER = int'(`JK_CH_OUT_PRODUCER);
  localparam int CH_OUT_CONSUMER = int'(`JK_CH_OUT_CONSUMER);
  localparam int CH_FRAMES_LO = int'(`JK_CH_FRAMES_LO);
  localparam int CH_FAILED_LO = int'(`JK_CH_FAILED_LO);
  localparam int CH_BINS_LO = int'(`JK_CH_BINS_LO);
  localparam int CH_CYCLES_LO = int'(`JK_CH_CYCLES_LO);
  localparam longint INDEX_MASK = 64'hFFFF_FFFF;

  // ===========================================================================
  // Clock, reset and cycle watchdog
  // ===========================================================================
  // The ports close at the edge after the first one that samples rst_n low,
  // the first handshake completes RESET_OPEN_EDGES edges after the first one
  // that samples it high, and irq is low RESET_IRQ_EDGES edges after every
  // low sample (interface specification, Reset Timing).
  localparam int RESET_CLOSE_EDGES = 1;
  localparam int RESET_OPEN_EDGES = 2;
  localparam int RESET_IRQ_EDGES = 3;
  localparam int RESET_SHORTEST_CYCLES = 1;

  reg     clk;
  reg     rst_n = 1'b0;
  longint cycle;
  longint cycle_limit = 1_000_000;
  int     errors = 0;
  int     epoch = 0;
  int     frames_checked = 0;
  int     visible_total = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle % 100_000 == 0) $display("cycle %0d: %0d frames checked", cycle, frames_checked);
      if (cycle > cycle_limit) begin
        $fatal(1, "watchdog: no end after %0d cycles (frames seen %0d of %0d)", cycle_limit,
               frames_checked, visible_total);
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================
`include "jk_tb_dut.svh"

  jk_tb_axi_memory u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp)
  );

  jk_tb_reset_monitor #(
      .CLOSE_EDGES(RESET_CLOSE_EDGES),
      .OPEN_EDGES (RESET_OPEN_EDGES),
      .IRQ_EDGES  (RESET_IRQ_EDGES)
  ) u_reset_monitor (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq)
  );

  // Left out where only the ports are seen, as on a flat netlist
`ifndef JK_TB_PORTS_ONLY
  // The units see rst_n two edges late, through the block's input register
  // and their own copy, so the monitors at unit ports follow this delay
  reg unit_rst_n_sample = 1'b0;
  reg unit_rst_n = 1'b0;

  always @(posedge clk) begin
    unit_rst_n_sample <= rst_n;
    unit_rst_n        <= unit_rst_n_sample;
  end

  jk_tb_load_monitor #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_load_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n)
  );

  // ===========================================================================
  // Monitors at the scheduler and slice-engine ports
  // ===========================================================================
  wire         steady;
  wire [ 63:0] engine_bins         [NUM_ENGINES];
  wire [319:0] engine_work         [NUM_ENGINES];
  wire [319:0] engine_window_stall [NUM_ENGINES];
  wire [319:0] engine_output_stall [NUM_ENGINES];

  jk_tb_sched_monitor #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sched_monitor (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .start_valid       (u_dut.sched.start_valid),
      .start_channel     (u_dut.sched.start_channel),
      .start_slices_log2 (u_dut.sched.start_slices_log2),
      .start_gang_base   (u_dut.sched.start_gang_base),
      .engine_busy       (u_dut.sched.engine_busy),
      .region_valid      (u_dut.sched.region_valid),
      .region_channel    (u_dut.sched.region_channel),
      .region_offset     (u_dut.sched.region_offset),
      .header_error      (u_dut.sched.header_error),
      .error_valid       (u_dut.sched.error_valid),
      .slice_done        (u_dut.sched.slice_done),
      .lane_done         (u_dut.sched.lane_done),
      .lane_failed       (u_dut.sched.lane_failed),
      .completion_valid  (u_dut.sched.completion_valid),
      .completion_ready  (u_dut.sched.completion_ready),
      .completion_channel(u_dut.sched.completion_channel),
      .completion_offset (u_dut.sched.completion_offset),
      .completion_done   (u_dut.sched.completion_done),
      .completion_failed (u_dut.sched.completion_failed),
      .take_valid        (u_dut.sched.slot_allocate && u_dut.sched.slot_allocate_desc),
      .take_channel      (u_dut.sched.slot_allocate_channel),
      .take_offset       (u_dut.sched.slot_allocate_start),
      .retire_valid      (u_dut.sched.retire_valid),
      .retire_channel    (u_dut.sched.retire_channel),
      .visible_valid     (u_dut.sched.visible_valid),
      .visible_channel   (u_dut.sched.visible_channel),
      .read_valid        (u_dut.sched.m_read_valid),
      .read_ready        (u_dut.sched.m_read_ready),
      .read_channel      (u_dut.sched.m_read_channel),
      .return_valid      (u_dut.sched.return_valid),
      .return_kind       (u_dut.sched.return_kind),
      .return_data       (u_dut.sched.return_data),
      .return_poison     (u_dut.sched.return_poison),
      .head_valid        (u_dut.sched.head_valid),
      .head_channel      (u_dut.sched.head_channel),
      .head_slices_log2  (u_dut.sched.head_slices_log2),
      .reserve_valid     (u_dut.sched.reserve_valid),
      .reserve_channel   (u_dut.sched.reserve_channel),
      .reserve_engines   (u_dut.sched.reserve_engines),
      .desc_take_valid   (u_dut.sched.desc_take_valid),
      .desc_take_channel (u_dut.sched.desc_take_channel),
      .steady            (steady)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_monitor
    jk_tb_engine_monitor u_engine_monitor (
        .clk               (clk),
        .rst_n             (unit_rst_n),
        .steady            (steady),
        .start_valid       (u_dut.gen_engine[e].engine.start_valid),
        .bins_decoded      (u_dut.gen_engine[e].engine.bins_decoded),
        .bits_valid        (u_dut.gen_engine[e].engine.bsfe.bits_valid),
        .bits_consume      (u_dut.gen_engine[e].engine.bsfe.bits_consume),
        .bits_at_end       (u_dut.gen_engine[e].engine.bsfe.bits_at_end),
        .bits_length_zero  (u_dut.gen_engine[e].engine.bsfe.bits_length_zero),
        .partition_done    ({
          u_dut.gen_engine[e].engine.level.slice_done,
          u_dut.gen_engine[e].engine.tu.significance_slice_done,
          u_dut.gen_engine[e].engine.tu.transform_slice_done,
          u_dut.gen_engine[e].engine.tree.prediction_slice_done,
          u_dut.gen_engine[e].engine.tree.mode_slice_done
        }),
        .output_blocked    ({
          u_dut.gen_engine[e].engine.level.m_record_valid &&
              !u_dut.gen_engine[e].engine.level.m_record_ready,
          {2{u_dut.gen_engine[e].engine.tu.m_token_valid &&
              !u_dut.gen_engine[e].engine.tu.m_token_ready}},
          {2{(u_dut.gen_engine[e].engine.tree.m_cu_valid &&
              !u_dut.gen_engine[e].engine.tree.m_cu_ready) ||
              (u_dut.gen_engine[e].engine.tree.m_record_valid &&
              !u_dut.gen_engine[e].engine.tree.m_record_ready)}}
        }),
        .bins_count        (engine_bins[e]),
        .work_count        (engine_work[e]),
        .window_stall_count(engine_window_stall[e]),
        .output_stall_count(engine_output_stall[e])
    );
  end

  // Bins of every slice that each engine starts, in start order. Bins seen
  // before an engine's first start are counted apart.
  wire    [   NUM_ENGINES-1:0] engine_start;
  wire    [ 6*NUM_ENGINES-1:0] engine_bins_decoded;
  longint                      engine_run_bins     [NUM_ENGINES][$];
  longint                      engine_stray_bins   [NUM_ENGINES];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_bins
    assign engine_start[e] = u_dut.gen_engine[e].engine.start_valid;
    assign engine_bins_decoded[6*e+:6] = u_dut.gen_engine[e].engine.bins_decoded;
  end

  always @(posedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!unit_rst_n) begin
        engine_run_bins[e].delete();
        engine_stray_bins[e] = 0;
      end else begin
        if (engine_start[e]) engine_run_bins[e].push_back(0);
        if (engine_run_bins[e].size() == 0) begin
          engine_stray_bins[e] += longint'(engine_bins_decoded[6*e+:6]);
        end else begin
          engine_run_bins[e][$] += longint'(engine_bins_decoded[6*e+:6]);
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Options: tb.cfg of the case, then +name=value plusargs
  // ===========================================================================
  longint option[string];

  function automatic void read_options();
    int fd;
    string line;
    string key;
    longint value;
    fd = $fopen("tb.cfg", "r");
    if (fd == 0) $fatal(1, "tb.cfg is missing from the case folder");
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s %d", key, value) == 2) option[key] = value;
      else if ($sscanf(line, "%s", key) == 1) $fatal(1, "tb.cfg: cannot read the line %s", line);
    end
    $fclose(fd);
    foreach (option[name]) begin
      if ($value$plusargs({name, "=%d"}, value)) option[name] = value;
    end
  endfunction

  function automatic longint get(string name);
    if (!option.exists(name)) $fatal(1, "option %s is missing from tb.cfg", name);
    return option[name];
  endfunction

  // ===========================================================================
  // Case files
  // ===========================================================================
  logic   [ 63:0] params            [int];
  logic   [ 43:0] poison_list       [int];
  logic   [ 39:0] failing_list      [int];
  logic   [ 47:0] register_writes   [int];
  logic   [255:0] frames            [int];
  logic   [ 63:0] records           [int];
  logic   [103:0] expected_words    [int];
  logic   [ 47:0] registers_expected[int];
  logic   [511:0] entries           [int];
  logic   [255:0] regions           [int];
  logic   [ 63:0] frame_bins        [int];

  longint         memory_base;
  int             frame_total;
  int             record_start      [int];
  int             channel_frames    [int] [$];
  int             channel_count;

  // Channel set-up, taken from the register writes of the case
  longint         out_base          [int];
  int             out_log2          [int];
  longint         out_start         [int];
  longint         desc_base         [int];
  int             desc_log2         [int];
  int             desc_start        [int];

  // Descriptors, held back from memory until the host submits them
  logic   [ 63:0] descriptors       [int] [int];

  // Files of the reference run carry this prefix
  string          case_prefix = "";

  function automatic void clear_case();
    params.delete();
    poison_list.delete();
    failing_list.delete();
    register_writes.delete();
    frames.delete();
    records.delete();
    expected_words.delete();
    registers_expected.delete();
    entries.delete();
    regions.delete();
    frame_bins.delete();
    record_start.delete();
    channel_frames.delete();
    descriptors.delete();
    u_memory.words.delete();
    u_memory.poison.delete();
    u_memory.failing_lines.delete();
    u_memory.ring_base.delete();
    u_memory.ring_bytes.delete();
  endfunction

  function automatic int param(int index);
    if (!params.exists(index)) $fatal(1, "params.hex has no value %0d", index);
    return int'(params[index]);
  endfunction

  function automatic void expect_count(string file, int loaded, int declared);
    if (loaded != declared) begin
      $fatal(1, "%s holds %0d values where params.hex declares %0d", file, loaded, declared);
    end
  endfunction

  function automatic logic [31:0] frame_word(int frame, int word);
    return frames[frame][32*word+:32];
  endfunction

  function automatic logic [31:0] entry_word(int frame, int word);
    return entries[frame][32*word+:32];
  endfunction

  function automatic int frame_channel(int frame);
    return int'(frame_word(frame, 7) & 32'hFF);
  endfunction

  function automatic bit frame_visible(int frame);
    return (frame_word(frame, 7) & 32'h100) != 0;
  endfunction

  function automatic longint descriptor_address(int channel, int index);
    int slot = index & ((1 << desc_log2[channel]) - 1);
    return desc_base[channel] + longint'(32 * slot);
  endfunction

  function automatic longint ring_address(int channel, longint index);
    return out_base[channel] + (index & ((longint'(1) << out_log2[channel]) - 1));
  endfunction

  task automatic load_case();
    int records_before;
    clear_case();
    $readmemh({case_prefix, "params.hex"}, params);
    if (params.num() != 12) $fatal(1, "params.hex holds %0d values, not 12", params.num());
    memory_base = longint'(params[0]);
    $readmemh({case_prefix, "poison.hex"}, poison_list);
    $readmemh({case_prefix, "write_fail.hex"}, failing_list);
    $readmemh({case_prefix, "registers.hex"}, register_writes);
    $readmemh({case_prefix, "frames.hex"}, frames);
    $readmemh({case_prefix, "records.hex"}, records);
    $readmemh({case_prefix, "expected.hex"}, expected_words);
    $readmemh({case_prefix, "registers_expected.hex"}, registers_expected);
    $readmemh({case_prefix, "entries.hex"}, entries);
    $readmemh({case_prefix, "regions.hex"}, regions);
    $readmemh({case_prefix, "bins.hex"}, frame_bins);
    expect_count("poison.hex", poison_list.num(), param(2));
    expect_count("registers.hex", register_writes.num(), param(3));
    expect_count("expected.hex", expected_words.num(), param(4));
    expect_count("frames.hex", frames.num(), param(5));
    expect_count("records.hex", records.num(), param(6));
    expect_count("registers_expected.hex", registers_expected.num(), param(7));
    expect_count("write_fail.hex", failing_list.num(), param(11));
    expect_count("entries.hex", entries.num(), param(5));
    expect_count("regions.hex", regions.num(), param(5));
    expect_count("bins.hex", frame_bins.num(), param(5));
    if (param(8) != NUM_ENGINES) begin
      $fatal(1, "the case is for NUM_ENGINES %0d, the build has %0d", param(8), NUM_ENGINES);
    end
    if (param(9) != MAX_WIDTH) begin
      $fatal(1, "the case is for MAX_WIDTH %0d, the build has %0d", param(9), MAX_WIDTH);
    end
    channel_count = param(10);
    if (channel_count > NUM_CHANNELS) begin
      $fatal(1, "the case has %0d channels, the build has %0d", channel_count, NUM_CHANNELS);
    end
    frame_total   = param(5);

    // Memory image, faults
    u_memory.load({case_prefix, "memory.hex"}, memory_base);
    foreach (poison_list[k])
      u_memory.add_poison(longint'(poison_list[k][39:0]), int'(poison_list[k][43:40]));
    foreach (failing_list[k]) u_memory.add_failing_line(longint'(failing_list[k]));

    // Channel set-up
    foreach (register_writes[k]) begin
      int offset = int'(register_writes[k][47:32]);
      longint value = longint'(register_writes[k][31:0]);
      if (offset >= PAGE_BASE) begin
        int channel = (offset - PAGE_BASE) / PAGE_BYTES;
        case ((offset - PAGE_BASE) % PAGE_BYTES)
          CH_OUT_BASE_LO: out_base[channel] = (out_base[channel] & ~INDEX_MASK) | value;
          CH_OUT_BASE_HI: out_base[channel] = (out_base[channel] & INDEX_MASK) | value << 32;
          CH_OUT_SIZE: out_log2[channel] = int'(value);
          CH_OUT_PRODUCER: out_start[channel] = value;
          CH_DESC_BASE_LO: desc_base[channel] = (desc_base[channel] & ~INDEX_MASK) | value;
          CH_DESC_BASE_HI: desc_base[channel] = (desc_base[channel] & INDEX_MASK) | value << 32;
          CH_DESC_SIZE: desc_log2[channel] = int'(value);
          CH_DESC_CONSUMER: desc_start[channel] = int'(value);
          default: ;
        endcase
      end
    end
    for (int c = 0; c < channel_count; c++)
      u_memory.add_ring(out_base[c], longint'(1) << out_log2[c]);

    // Take every submitted descriptor out of memory
    foreach (register_writes[k]) begin
      int offset = int'(register_writes[k][47:32]);
      if (offset >= PAGE_BASE && (offset - PAGE_BASE) % PAGE_BYTES == CH_DESC_PRODUCER) begin
        int channel = (offset - PAGE_BASE) / PAGE_BYTES;
        int count = (int'(register_writes[k][15:0]) - desc_start[channel]) & 32'hFFFF;
        for (int i = 0; i < count; i++) begin
          longint address = descriptor_address(channel, desc_start[channel] + i);
          for (int w = 0; w < 4; w++) begin
            descriptors[channel][4*i+w] = u_memory.read_word(address + longint'(8 * w));
            u_memory.write_word(address + longint'(8 * w), 64'd0);
          end
        end
      end
    end

    // Frames by channel, and where each frame's records start in records.hex
    records_before = 0;
    visible_total  = 0;
    for (int f = 0; f < frame_total; f++) begin
      channel_frames[frame_channel(f)].push_back(f);
      record_start[f] = records_before;
      if (frame_visible(f)) begin
        visible_total++;
        for (int s = 0; s < 8; s++) records_before += int'(entry_word(f, 4 + s)) / 8;
      end
    end
    if (records_before != records.num()) begin
      $fatal(1, "entries.hex counts %0d records, records.hex holds %0d", records_before,
             records.num());
    end
    preempt_load();
  endtask

  function automatic void configure_memory();
    u_memory.read_latency_min = int'(get("read_latency_min"));
    u_memory.read_latency_max = int'(get("read_latency_max"));
    u_memory.write_latency_min = int'(get("write_latency_min"));
    u_memory.write_latency_max = int'(get("write_latency_max"));
    u_memory.fixed_latency = int'(get("fixed_latency"));
    u_memory.backpressure = int'(get("backpressure"));
    u_memory.write_backpressure = int'(get("write_backpressure"));
    u_memory.hold_address = get("hold_address");
    u_memory.hold_bytes = get("hold_bytes");
    u_memory.hold_cycles = int'(get("hold_cycles"));
    u_memory.stop_at = get("stop_at");
    u_memory.stop_cycles = get("stop_cycles");
    u_memory.write_error_id = int'(get("write_error_id"));
    u_memory.write_error_index = int'(get("write_error_index"));
    if (get("read_error_address") != 0) u_memory.add_poison(get("read_error_address"), 4);
    if (get("write_error_address") != 0) u_memory.add_failing_line(get("write_error_address"));
    u_memory.unread_base.delete();
    u_memory.unread_bytes.delete();
    if (option.exists("unread_ranges")) begin
      for (int k = 0; k < int'(get("unread_ranges")); k++) begin
        u_memory.add_unread(get($sformatf("unread_base_%0d", k)),
                            get($sformatf("unread_bytes_%0d", k)));
      end
    end
  endfunction

  // ===========================================================================
  // AXI4-Lite manager: one write and one read at a time, each to its response
  // ===========================================================================
  bit write_busy = 1'b0;
  bit read_busy = 1'b0;
  int lite_backpressure = 0;

  function automatic bit lite_draw();
    return lite_backpressure == 0 || int'($urandom_range(99, 0)) >= lite_backpressure;
  endfunction

  // done is 0 when a reset or the end of the caller's run cut the transfer
  task automatic lite_write(input int address, input logic [31:0] data, output logic [1:0] response,
                            output bit done);
    int my_epoch = epoch;
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int data_delay = lite_backpressure == 0 ? 0 : int'($urandom_range(2, 0));
    response = 2'bxx;
    done = 1'b0;
    if (address < 0 || address >= 1 << `JK_REG_ADDR_W) $fatal(1, "register address %0h", address);
    while (write_busy) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    write_busy = 1'b1;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address[`JK_REG_ADDR_W-1:0];
    s_axil_wdata   <= data;
    if (data_delay == 0) s_axil_wvalid <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        write_busy = 1'b0;
        return;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (!data_done && !s_axil_wvalid) begin
        if (data_delay > 0) data_delay--;
        if (data_delay == 0) s_axil_wvalid <= 1'b1;
      end
    end
    s_axil_bready <= lite_draw();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        write_busy = 1'b0;
        return;
      end
      if (s_axil_bvalid && s_axil_bready) break;
      s_axil_bready <= lite_draw();
    end
    response = s_axil_bresp;
    done = 1'b1;
    s_axil_bready <= 1'b0;
    write_busy = 1'b0;
  endtask

  task automatic lite_read(input int address, output logic [31:0] data, output logic [1:0] response,
                           output bit done);
    int my_epoch = epoch;
    data = 'x;
    response = 2'bxx;
    done = 1'b0;
    if (address < 0 || address >= 1 << `JK_REG_ADDR_W) $fatal(1, "register address %0h", address);
    while (read_busy) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    read_busy = 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address[`JK_REG_ADDR_W-1:0];
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        read_busy = 1'b0;
        return;
      end
      if (s_axil_arvalid && s_axil_arready) break;
    end
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= lite_draw();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        read_busy = 1'b0;
        return;
      end
      if (s_axil_rvalid && s_axil_rready) break;
      s_axil_rready <= lite_draw();
    end
    data = s_axil_rdata;
    response = s_axil_rresp;
    done = 1'b1;
    s_axil_rready <= 1'b0;
    read_busy = 1'b0;
  endtask

  // Register access with its response checked; the data of a cut read is x
  task automatic register_write(int address, logic [31:0] data);
    logic [1:0] response;
    bit done;
    lite_write(address, data, response, done);
    if (done && response !== OKAY) begin
      $error("register write %03h = %08h: response %b, expected OKAY", address, data, response);
      errors++;
    end
  endtask

  task automatic register_read(int address, output logic [31:0] data);
    logic [1:0] response;
    bit done;
    lite_read(address, data, response, done);
    if (done && response !== OKAY) begin
      $error("register read %03h: response %b, expected OKAY", address, response);
      errors++;
    end
  endtask

  function automatic int page(int channel, int offset);
    return PAGE_BASE + PAGE_BYTES * channel + offset;
  endfunction

  // 64-bit counter, low word first
  task automatic read_counter(int channel, int offset, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    register_read(page(channel, offset), low);
    register_read(page(channel, offset + 4), high);
    value = longint'({high, low});
  endtask

  // ===========================================================================
  // Reset, with a register access in the first cycle after it
  // ===========================================================================
  // rst_n and the first transfers change on the falling edge, so that sampled
  // and current values agree at every rising edge. A caller already at a
  // falling edge passes at_this_edge, so that the reset meets this cycle.
  // The first access is offered offer_edge edges after rst_n rises.
  task automatic reset_block(int cycles, bit at_this_edge = 1'b0, int offer_edge = 0);
    epoch++;
    if (!at_this_edge) @(negedge clk);
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b0;
    repeat (cycles) @(posedge clk);
    write_busy = 1'b1;
    read_busy  = 1'b1;
    first_access(offer_edge);
    write_busy = 1'b0;
    read_busy  = 1'b0;
  endtask

  // Control outputs in the first cycle in which the ports are open again, by
  // the reset values of the interface specification; data outputs are free
  // while not valid
  function automatic void first_cycle_outputs();
    if (s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0) begin
      $error("first cycle after reset: bvalid %b rvalid %b, expected 0", s_axil_bvalid,
             s_axil_rvalid);
      errors++;
    end
    if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0) begin
      $error("first cycle after reset: arvalid %b awvalid %b wvalid %b, expected 0",
             m_axi_arvalid, m_axi_awvalid, m_axi_wvalid);
      errors++;
    end
    if (m_axi_rready !== 1'b1 || $isunknown(m_axi_bready)) begin
      $error("first cycle after reset: rready %b bready %b, expected 1 and a known value",
             m_axi_rready, m_axi_bready);
      errors++;
    end
    if (irq !== 1'b0) begin
      $error("first cycle after reset: irq %b, expected 0", irq);
      errors++;
    end
  endfunction

  // A read of ID and a write of IRQ_ENABLE, offered together offer_edge edges
  // after rst_n rises (0: as it rises). Each of AR, AW and W must wait while
  // the ports are closed and be taken at the first edge that it can.
  task automatic first_access(int offer_edge = 0);
    bit address_taken = 1'b0;
    bit data_taken = 1'b0;
    bit read_done = 1'b0;
    bit write_done = 1'b0;
    int high_edge = offer_edge;
    int taken_edge = offer_edge > RESET_OPEN_EDGES ? offer_edge : RESET_OPEN_EDGES;
    int waited = 0;
    if (offer_edge > RESET_OPEN_EDGES) $fatal(1, "first access offered after the ports open");

    // Edge 0 is the first that samples rst_n high
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (offer_edge) begin
      @(posedge clk);
      @(negedge clk);
    end
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= `JK_REG_ID;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= `JK_REG_IRQ_ENABLE;
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= 32'd0;
    @(posedge clk);
    forever begin
      if (high_edge == RESET_OPEN_EDGES) first_cycle_outputs();
      if (high_edge < taken_edge && (s_axil_arready || s_axil_awready || s_axil_wready)) begin
        $error("edge %0d after rst_n rose, offered at edge %0d: arready %b awready %b wready %b, expected 0 until edge %0d",
               high_edge, offer_edge, s_axil_arready, s_axil_awready, s_axil_wready, taken_edge);
        errors++;
      end
      if (high_edge == taken_edge && !(s_axil_arready && s_axil_awready && s_axil_wready)) begin
        $error("edge %0d after rst_n rose, offered at edge %0d: arready %b awready %b wready %b, expected all 1",
               high_edge, offer_edge, s_axil_arready, s_axil_awready, s_axil_wready);
        errors++;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_arvalid <= 1'b0;
        s_axil_rready  <= 1'b1;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        address_taken = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_taken = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (address_taken && data_taken && !write_done) s_axil_bready <= 1'b1;
      if (s_axil_rvalid && s_axil_rready) begin
        read_done = 1'b1;
        s_axil_rready <= 1'b0;
        if (s_axil_rdata !== `JK_REG_ID_VALUE || s_axil_rresp !== OKAY) begin
          $error("first read after reset: ID %08h response %b, expected %08h OKAY", s_axil_rdata,
                 s_axil_rresp, `JK_REG_ID_VALUE);
          errors++;
        end
      end
      if (s_axil_bvalid && s_axil_bready) begin
        write_done = 1'b1;
        s_axil_bready <= 1'b0;
        if (s_axil_bresp !== OKAY) begin
          $error("first write after reset: response %b, expected OKAY", s_axil_bresp);
          errors++;
        end
      end
      if (read_done && write_done && high_edge >= RESET_OPEN_EDGES) break;
      if (++waited > 1000) $fatal(1, "first register accesses after reset never completed");
      @(posedge clk);
      high_edge++;
    end
  endtask

  // ===========================================================================
  // Interrupt handler: reads and clears IRQ_STATUS
  // ===========================================================================
  logic [31:0] irq_seen;

  task automatic interrupt_handler(int my_epoch);
    logic [31:0] status;
    logic [31:0] enable;
    forever begin
      @(posedge clk);
      if (epoch != my_epoch) return;
      if (irq === 1'b1) begin
        register_read(REG_IRQ_STATUS, status);
        register_read(REG_IRQ_ENABLE, enable);
        if (epoch != my_epoch) return;
        if ((status & enable) == 0) begin
          $error("irq high while IRQ_STATUS %08h and IRQ_ENABLE %08h share no bit", status, enable);
          errors++;
        end
        irq_seen |= status;
        register_write(REG_IRQ_STATUS, status);
        // irq follows IRQ_STATUS one cycle later
        repeat (3) @(posedge clk);
      end
    end
  endtask

  // ===========================================================================
  // Consumers and scoreboard
  // ===========================================================================
  int frames_consumed = 0;
  int consumers_done = 0;
  bit scoreboard_off = 1'b0;
  longint consumer_written[int];
  longint channel_last_visible[int];
  longint first_doorbell_cycle = 0;
  longint last_visible_cycle = 0;
  int error_lines = 0;

  function automatic void report(string text);
    errors++;
    if (error_lines < MAX_ERROR_LINES) $error("%s", text);
    else if (error_lines == MAX_ERROR_LINES) $error("further mismatches are counted, not printed");
    error_lines++;
  endfunction

  // Whether the producer index can point at this ring index: the start of a
  // visible frame, or the end of the last one
  function automatic bit frame_boundary(int channel, longint index);
    longint position = out_start[channel];
    if ((index & INDEX_MASK) == (position & INDEX_MASK)) return 1'b1;
    for (int k = 0; k < channel_frames[channel].size(); k++) begin
      int f = channel_frames[channel][k];
      if (!frame_visible(f)) continue;
      position = (position + longint'(frame_word(f, 3))) & INDEX_MASK;
      if ((index & INDEX_MASK) == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Entry and committed records of one frame against the model
  function automatic void check_frame(int channel, int f, longint consumer_index);
    longint entry_address = longint'({frame_word(f, 1), frame_word(f, 0)});
    string where;
    int mismatches = 0;
    int next_record = record_start[f];
    where =
        $sformatf("channel %0d frame %0d (tag %08h)", channel, frame_word(f, 4), frame_word(f, 5));
    if ((longint'(frame_word(f, 2)) & INDEX_MASK) != (consumer_index & INDEX_MASK)) begin
      report($sformatf(
             "%s: entry expected at ring index %08h, the consumer is at %08h",
             where,
             frame_word(
                 f, 2
             ),
             consumer_index
             ));
    end
    for (int k = 0; k < 16; k++) begin
      int offset = 8 * (k / 2);
      logic [63:0] pair = u_memory.read_word(entry_address + longint'(offset));
      logic [31:0] seen = pair[32*(k%2)+:32];
      if (seen !== entry_word(f, k)) begin
        if (mismatches == 0) begin
          report($sformatf(
                 "completion: %s: entry word %0d expected %08h seen %08h",
                 where,
                 k,
                 entry_word(
                     f, k
                 ),
                 seen
                 ));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) return;
    for (int s = 0; s < 8; s++) begin
      int count = int'(entry_word(f, 4 + s)) / 8;
      longint start = longint'(regions[f][32*s+:32]);
      for (int j = 0; j < count; j++) begin
        logic [63:0] seen = u_memory.read_word(ring_address(channel, start + 8 * j));
        if (seen !== records[next_record]) begin
          if (mismatches == 0) begin
            report($sformatf(
                   "%s: slice %0d record %0d at %h expected %016h seen %016h",
                   where,
                   s,
                   j,
                   ring_address(
                       channel, start + 8 * j
                   ),
                   records[next_record],
                   seen
                   ));
          end
          mismatches++;
        end
        next_record++;
      end
    end
    if (mismatches > 1) begin
      report($sformatf("%s: %0d records differ in all", where, mismatches));
    end
  endfunction

  // Engines seen owned by gangs while frames run
  logic [31:0] engines_used;
  int engines_busy_most;

  task automatic sample_engines();
    logic [31:0] busy;
    register_read(REG_ENGINE_BUSY, busy);
    if ($isunknown(busy)) return;
    engines_used |= busy;
    if ($countones(busy) > engines_busy_most) engines_busy_most = $countones(busy);
  endtask

  task automatic consumer(int channel, int my_epoch);
    longint index = out_start[channel];
    logic [31:0] producer;
    consumer_written[channel] = index;
    while (cycle < get(
        "consumer_start"
    )) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    for (int k = 0; k < channel_frames[channel].size(); k++) begin
      int f = channel_frames[channel][k];
      if (!frame_visible(f)) continue;
      `JK_TB_MONITORED(consumer_pause(channel, my_epoch);)
      if (epoch != my_epoch) return;
      forever begin
        register_read(page(channel, CH_OUT_PRODUCER), producer);
        if (epoch != my_epoch) return;
        sample_engines();
        if (epoch != my_epoch) return;
        if (!frame_boundary(channel, longint'(producer))) begin
          report(
              $sformatf(
              "channel %0d: OUT_PRODUCER %08h is not the end of a visible frame", channel, producer
              ));
        end
        if (longint'(producer) != (index & INDEX_MASK)) break;
        repeat (int'(get("poll_interval"))) @(posedge clk);
        if (epoch != my_epoch) return;
      end
      last_visible_cycle = cycle;
      channel_last_visible[channel] = cycle;
      if (!scoreboard_off) begin
        preempt_frame_visible(channel, f);
        check_frame(channel, f, index);
        frames_checked++;
      end
      frames_consumed++;
      repeat (int'(get("consumer_delay"))) @(posedge clk);
      if (epoch != my_epoch) return;
      index = (index + longint'(frame_word(f, 3))) & INDEX_MASK;
      `JK_TB_MONITORED(consumer_hold(channel, my_epoch);)
      if (epoch != my_epoch) return;
      consumer_written[channel] = index;
      register_write(page(channel, CH_OUT_CONSUMER), index[31:0]);
      if (epoch != my_epoch) return;
    end
    consumers_done++;
  endtask

  // ===========================================================================
  // Host: set-up, doorbells, and the traffic of one run
  // ===========================================================================
  // Descriptors are written through the backdoor before each doorbell, in
  // steps of doorbell_step (0 for all at once) doorbell_delay cycles apart.
  // The backlog channel rings all of its descriptors at once.
  task automatic doorbells(int channel, int producer, int my_epoch);
    int step = longint'(channel) == get("backlog_channel") ? 0 : int'(get("doorbell_step"));
    int submitted = 0;
    int count = (producer - desc_start[channel]) & 32'hFFFF;
    while (submitted < count) begin
      int next = step == 0 || submitted + step > count ? count : submitted + step;
      for (int i = submitted; i < next; i++) begin
        longint address = descriptor_address(channel, desc_start[channel] + i);
        for (int w = 0; w < 4; w++) begin
          u_memory.write_word(address + longint'(8 * w), descriptors[channel][4*i+w]);
        end
      end
      if (first_doorbell_cycle == 0) first_doorbell_cycle = cycle;
      register_write(page(channel, CH_DESC_PRODUCER), (desc_start[channel] + next) & 32'hFFFF);
      if (epoch != my_epoch) return;
      `JK_TB_MONITORED(note_doorbells(channel, next - submitted);)
      submitted = next;
      if (submitted < count) begin
        repeat (int'(get("doorbell_delay"))) @(posedge clk);
        if (epoch != my_epoch) return;
      end
    end
  endtask

  task automatic host(int my_epoch);
    foreach (register_writes[k]) begin
      int offset = int'(register_writes[k][47:32]);
      if (offset >= PAGE_BASE && (offset - PAGE_BASE) % PAGE_BYTES == CH_DESC_PRODUCER) begin
        fork
          automatic int channel = (offset - PAGE_BASE) / PAGE_BYTES;
          automatic int producer = int'(register_writes[k][15:0]);
          doorbells(channel, producer, my_epoch);
        join_none
      end else begin
        register_write(offset, register_writes[k][31:0]);
      end
      if (epoch != my_epoch) return;
    end
  endtask

  task automatic start_traffic();
    int my_epoch = epoch;
    irq_seen = '0;
    engines_used = '0;
    engines_busy_most = 0;
    frames_consumed = 0;
    consumers_done = 0;
    frames_checked = 0;
    first_doorbell_cycle = 0;
    `JK_TB_MONITORED(forget_doorbells();)
    fork
      host(my_epoch);
      interrupt_handler(my_epoch);
    join_none
    if (get("disable_channel") >= 0) begin
      fork
        `JK_TB_MONITORED(disable_scenario(my_epoch);)
      join_none
    end
    if (get("stop_admission") != 0) begin
      fork
        `JK_TB_MONITORED(stop_admission(my_epoch);)
      join_none
    end
    `JK_TB_MONITORED(start_scenarios(my_epoch);)
    if (get("suspension_scenario") != 0) begin
      fork
        preempt_scenarios(my_epoch);
      join_none
    end
    for (int c = 0; c < channel_count; c++) begin
      fork
        automatic int channel = c;
        consumer(channel, my_epoch);
      join_none
    end
  endtask

  // ===========================================================================
  // End of test: registers, ring images, counters
  // ===========================================================================
  function automatic logic [31:0] expected_register(int offset, output bit given);
    foreach (registers_expected[k]) begin
      if (int'(registers_expected[k][47:32]) == offset) begin
        given = 1'b1;
        return registers_expected[k][31:0];
      end
    end
    given = 1'b0;
    return '0;
  endfunction

  task automatic final_checks();
    logic [31:0] value;
    logic [31:0] status;
    bit given;
    int waited;

    // Channels settle into their final state
    for (int c = 0; c < channel_count; c++) begin
      logic [31:0] expected_status = expected_register(page(c, CH_STATUS), given);
      if (!given) continue;
      waited = 0;
      forever begin
        register_read(page(c, CH_STATUS), status);
        if (status === expected_status || waited > 200) break;
        waited++;
        repeat (50) @(posedge clk);
      end
    end

    // Registers of the model
    foreach (registers_expected[k]) begin
      int offset = int'(registers_expected[k][47:32]);
      logic [31:0] expected = registers_expected[k][31:0];
      if (offset == REG_IRQ_STATUS) continue;
      register_read(offset, value);
      if (value !== expected) begin
        report($sformatf("registers: %03h expected %08h read %08h", offset, expected, value));
      end
      if (offset >= PAGE_BASE && (offset - PAGE_BASE) % PAGE_BYTES inside {CH_FRAMES_LO,
          CH_FAILED_LO, CH_BINS_LO}) begin
        register_read(offset + 4, value);
        if (value !== 32'd0)
          report($sformatf("registers: %03h expected 0 read %08h", offset + 4, value));
      end
    end

    // Interrupts: what the handler cleared and what is left
    register_read(REG_IRQ_STATUS, value);
    irq_seen |= value;
    value = expected_register(REG_IRQ_STATUS, given);
    if (given && irq_seen !== value) begin
      report($sformatf("IRQ_STATUS bits set during the test %08h, expected %08h", irq_seen, value));
    end
    register_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) report("irq still high after every IRQ_STATUS bit was cleared");

    register_read(REG_ENGINE_BUSY, value);
    if (value !== 32'd0) report($sformatf("ENGINE_BUSY %08h after the last frame", value));
    if (engines_busy_most < int'(get("engines_busy_least"))) begin
      report($sformatf(
             "at most %0d engines were seen busy at once, expected at least %0d",
             engines_busy_most,
             get(
                 "engines_busy_least"
             )
             ));
    end

    // Output rings
    waited = 0;
    foreach (expected_words[k]) begin
      longint address = longint'(expected_words[k][103:64]);
      logic [63:0] seen = u_memory.read_word(address);
      if (seen !== expected_words[k][63:0]) begin
        if (waited == 0) begin
          report($sformatf(
                 "output ring: word at %h expected %016h seen %016h",
                 address,
                 expected_words[k][63:0],
                 seen
                 ));
        end
        waited++;
      end
    end
    if (waited > 1) report($sformatf("output ring: %0d words differ in all", waited));
  endtask

  task automatic report_rates();
    longint frames_done;
    longint bin_count;
    longint engine_cycles;
    longint span = last_visible_cycle - first_doorbell_cycle;
    for (int c = 0; c < channel_count; c++) begin
      read_counter(c, CH_FRAMES_LO, frames_done);
      read_counter(c, CH_BINS_LO, bin_count);
      read_counter(c, CH_CYCLES_LO, engine_cycles);
      $display("channel %0d: %0d frames, %0d bins, %0d engine-cycles, %0.3f bins per engine-cycle",
               c, frames_done, bin_count, engine_cycles,
               engine_cycles == 0 ? 0.0 : real'(bin_count) / real'(engine_cycles));
    end
    $display("frames visible from cycle %0d to %0d (%0d cycles)", first_doorbell_cycle,
             last_visible_cycle, span);
    $display("engines seen busy: %08h, at most %0d at once", engines_used, engines_busy_most);
    $display(
        "memory: %0d read bursts, %0d read beats (%0d SLVERR or DECERR), %0d write bursts, %0d write beats (%0d failed), %0d held",
        u_memory.read_bursts, u_memory.read_beats, u_memory.read_errors, u_memory.write_bursts,
        u_memory.write_beats, u_memory.write_errors, u_memory.held_reads);
  endtask

`ifdef JK_TB_PORTS_ONLY
`include "jk_tb_port_checks.svh"
`else
`include "jk_tb_system_checks.svh"

  // ===========================================================================
  // Reset at the first cycle that meets a busy block
  // ===========================================================================
  // The reset falls in the first cycle with a context load, a completion
  // retry and a head-of-line reservation in progress together. While it
  // waits, the next completion write is failed with SLVERR whenever a load
  // and a reservation are seen together and no retry is open, at most
  // reset_busy_write_errors times. The retry then succeeds, so the model's
  // results stand.
  task automatic reset_when_busy();
    longint limit = cycle + get("reset_busy_limit");
    int completion_id = NUM_ENGINES;
    int armed = 0;
    int armed_index = -1;
    forever begin
      @(negedge clk);
      if (u_load_monitor.busy_point()) break;
      if (cycle >= limit) begin
        $fatal(1, "%0d cycles met no context load, completion retry and reservation together (%s)",
               get("reset_busy_limit"), u_load_monitor.overlaps_seen());
      end
      if (armed < int'(get("reset_busy_write_errors")) && u_load_monitor.load_in_progress()
          && u_load_monitor.reservation_held() && !u_load_monitor.retry_waiting()
          && u_memory.writes_of_id[completion_id] > armed_index
          && u_load_monitor.retries_answered == armed) begin
        armed_index = u_memory.writes_of_id[completion_id];
        u_memory.write_error_id = completion_id;
        u_memory.write_error_index = armed_index;
        armed++;
        $display("cycle %0d: SLVERR set for completion write %0d", cycle, armed_index);
      end
    end
    $display("cycle %0d: busy point reached after %0d frames, reset follows", cycle,
             frames_consumed);
    reset_block(int'(get("reset_cycles")), 1'b1);
    u_memory.write_error_id = int'(get("write_error_id"));
    u_memory.write_error_index = int'(get("write_error_index"));
  endtask
`endif

`include "jk_tb_preempt_checks.svh"
`include "jk_tb_abort_checks.svh"
`include "jk_tb_reset_traffic.svh"
`include "jk_tb_reset_sweep.svh"

  // ===========================================================================
  // Static register checks, right after reset
  // ===========================================================================
  task automatic identity_checks();
    logic [31:0] value;
    logic [31:0] expected;
    expected = (MAX_WIDTH << 16) | (NUM_CHANNELS << 8) | NUM_ENGINES;
    register_read(REG_VERSION, value);
    if (value !== `JK_REG_VERSION_VALUE) report($sformatf("VERSION read %08h", value));
    register_read(REG_PARAMS, value);
    if (value !== expected) report($sformatf("PARAMS read %08h, expected %08h", value, expected));
    register_read(REG_WATCHDOG_LIMIT, value);
    if (value !== `JK_REG_WATCHDOG_RESET)
      report($sformatf("WATCHDOG_LIMIT read %08h after reset", value));
    for (int c = 0; c < channel_count; c++) begin
      register_read(page(c, CH_STATUS), value);
      if (value !== 32'h4)
        report($sformatf("channel %0d STATUS read %08h after reset, expected 4", c, value));
    end
  endtask

  // ===========================================================================
  // First access after resets of the shortest and the usual length
  // ===========================================================================
  // Each length is taken once for each edge at which the access can be
  // offered, from the rise of rst_n to the first edge that can take it. Two
  // shortest pulses one edge apart follow, and the ports must stay closed
  // from the first to the opening after the second.
  task automatic reset_first_access();
    int lengths[2] = '{RESET_SHORTEST_CYCLES, int'(get("reset_cycles"))};
    foreach (lengths[k]) begin
      for (int offer = 0; offer <= RESET_OPEN_EDGES; offer++) begin
        $display("cycle %0d: reset of %0d cycles, first access offered at edge %0d after the rise",
                 cycle, lengths[k], offer);
        reset_block(lengths[k], 1'b0, offer);
      end
    end

    $display("cycle %0d: two resets of %0d cycles, one edge apart", cycle, RESET_SHORTEST_CYCLES);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (RESET_SHORTEST_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_block(RESET_SHORTEST_CYCLES);
    identity_checks();
  endtask

  // ===========================================================================
  // Short resets while transfers wait on both ports
  // ===========================================================================
  // Even pulses are the shortest and fall while a memory read address and a
  // register read response are held, odd ones last reset_pulse_cycles and
  // fall while a memory write and a register response are held. The register
  // manager and the memory are reset with the block, and the case is laid out
  // in memory again, so that nothing written before the reset is read after.
  task automatic reset_pulses();
    for (int k = 0; k < int'(get("reset_pulses")); k++) begin
      int length = k % 2 == 0 ? RESET_SHORTEST_CYCLES : int'(get("reset_pulse_cycles"));
      longint limit;
      longint memory_seen = 0;
      longint register_seen = 0;
      bit memory_held;
      bit register_held;
      string held;
      start_traffic();
      while (longint'(frames_consumed) < get("reset_after_frames")) @(posedge clk);
      limit = cycle + get("reset_pulse_limit");
      forever begin
        @(negedge clk);
        if (k % 2 == 0) begin
          memory_held   = m_axi_arvalid && !m_axi_arready;
          register_held = s_axil_rvalid && !s_axil_rready;
        end else begin
          memory_held   = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready);
          register_held = (s_axil_rvalid && !s_axil_rready) || (s_axil_bvalid && !s_axil_bready);
        end
        if (memory_held) memory_seen++;
        if (register_held) register_seen++;
        if (memory_held && register_held) break;
        if (cycle >= limit || frames_consumed >= visible_total) begin
          $fatal(1, "pulse %0d: no cycle held a transfer on both ports (memory in %0d cycles, registers in %0d, %0d frames seen)",
                 k, memory_seen, register_seen, frames_consumed);
        end
      end
      if (k % 2 == 0) held = "a memory read address and a register read response";
      else held = "a memory write and a register response";
      $display("cycle %0d: reset pulse of %0d cycles after %0d frames, with %s held", cycle,
               length, frames_consumed, held);
      reset_block(length, 1'b1);
      identity_checks();
      relay_case();
    end
  endtask

  // The host lays the case out in memory again after a reset in mid-traffic,
  // so that nothing written before the reset can pass a check after it
  task automatic relay_case();
    load_case();
    configure_memory();
  endtask

`include "jk_tb_reset_answer.svh"

  // ===========================================================================
  // Register script: accesses in order, each against the model
  // ===========================================================================
  // Each line of register_script.hex is {kind[87:84], response[81:80],
  // offset[79:64], data[63:32], mask[31:0]}. A write sends data, a read
  // compares the bits of mask with data, and a poll repeats the read until
  // they agree, for state that settles some cycles after a write. A reset
  // line resets the block as at the start of the test.
  localparam int SCRIPT_WRITE = 0;
  localparam int SCRIPT_READ = 1;
  localparam int SCRIPT_POLL = 2;
  localparam int SCRIPT_RESET = 3;
  localparam int SCRIPT_POLL_READS = 100;
  localparam int SCRIPT_POLL_CYCLES = 20;

  logic [87:0] script_lines[int];

  task automatic register_script();
    $readmemh("register_script.hex", script_lines);
    expect_count("register_script.hex", script_lines.num(), int'(get("register_script")));
    foreach (script_lines[k]) begin
      int kind = int'(script_lines[k][87:84]);
      logic [1:0] expected_response = script_lines[k][81:80];
      int offset = int'(script_lines[k][79:64]);
      logic [31:0] data = script_lines[k][63:32];
      logic [31:0] mask = script_lines[k][31:0];
      logic [31:0] value;
      logic [1:0] response;
      bit done;
      int reads = 0;
      case (kind)
        SCRIPT_WRITE: begin
          lite_write(offset, data, response, done);
          if (!done || response !== expected_response) begin
            report($sformatf("register script: line %0d, write %03h = %08h: response %b, expected %b",
                             k, offset, data, response, expected_response));
          end
        end
        SCRIPT_READ, SCRIPT_POLL: begin
          forever begin
            lite_read(offset, value, response, done);
            reads++;
            if (!done || kind == SCRIPT_READ || reads >= SCRIPT_POLL_READS) break;
            if (response === expected_response && (value & mask) === (data & mask)) break;
            repeat (SCRIPT_POLL_CYCLES) @(posedge clk);
          end
          if (!done || response !== expected_response || (value & mask) !== (data & mask)) begin
            report($sformatf(
                   "register script: line %0d, read %03h: %08h response %b, expected %08h (bits %08h) response %b",
                   k, offset, value, response, data, mask, expected_response));
          end
        end
        SCRIPT_RESET: begin
          reset_block(int'(get("reset_cycles")));
          identity_checks();
        end
        default: $fatal(1, "register_script.hex line %0d: kind %0d", k, kind);
      endcase
    end
    $display("register script: %0d accesses done", script_lines.num());
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int seed;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b0;

    read_options();
    seed = int'(get("seed"));
    `JK_TB_MONITORED(if (get("reference_run") != 0) reference_run();)
    void'($urandom(seed));
    if (get("engines") != longint'(NUM_ENGINES)) begin
      $fatal(1, "tb.cfg is for NUM_ENGINES %0d, the build has %0d", get("engines"), NUM_ENGINES);
    end
    cycle_limit = get("cycle_limit");
    lite_backpressure = int'(get("lite_backpressure"));
    load_case();
    monitor_expectations();
    configure_memory();
    $display("case: %0d channels, %0d frames (%0d visible), %0d records, NUM_ENGINES %0d",
             channel_count, frame_total, visible_total, records.num(), NUM_ENGINES);

    reset_block(int'(get("reset_cycles")));
    identity_checks();
    if (get("reset_first_access") != 0) reset_first_access();
    if (get("register_script") != 0) register_script();

    // Reset in mid-traffic, then everything again from a fresh start
    if (get("reset_pulses") > 0) begin
      reset_pulses();
    end else if (get("reset_after_answer") > 0) begin
      reset_after_answer();
    end else if (get("reset_busy") != 0) begin
      start_traffic();
      `JK_TB_MONITORED(reset_when_busy();)
      identity_checks();
      relay_case();
    end else if (get("reset_traffic") != 0) begin
      reset_traffic();
    end else if (get("reset_sweep") > 0) begin
      reset_sweep();
    end else if (get("reset_after_frames") > 0) begin
      start_traffic();
      while (longint'(frames_consumed) < get("reset_after_frames")) @(posedge clk);
      repeat (int'(get("reset_delay"))) @(posedge clk);
      $display("reset at cycle %0d after %0d frames", cycle, frames_consumed);
      reset_block(int'(get("reset_cycles")));
      identity_checks();
      relay_case();
    end

    start_traffic();
    while (consumers_done < channel_count `JK_TB_MONITORED(&& !admitted_frames_done())) @(posedge clk);
    epoch++;
    system_checks();
    preempt_final_checks();
    write_abort_checks();
    `JK_TB_MONITORED(isolation_checks();)
    if (u_memory.errors != 0) errors += u_memory.errors;
    errors += u_reset_monitor.errors;
    if (frames_checked == 0) report("scoreboard: no frame was checked");
    $display("%0d frames checked, %0d errors, %0d cycles", frames_checked, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

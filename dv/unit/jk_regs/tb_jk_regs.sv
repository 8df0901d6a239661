// =============================================================================
// tb_jk_regs.sv
// Register map, locks, enable checks, preemption, counters and interrupt
// =============================================================================

`include "jk_defs.vh"

module tb_jk_regs;

  localparam NE = 8;
  localparam NC = 16;
  localparam longint CYCLE_LIMIT = 200000;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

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
  // Device under test
  // ---------------------------------------------------------------------------
  reg              awvalid;
  wire             awready;
  reg  [     11:0] awaddr;
  reg              wvalid;
  wire             wready;
  reg  [     31:0] wdata;
  wire             bvalid;
  reg              bready;
  wire [      1:0] bresp;
  reg              arvalid;
  wire             arready;
  reg  [     11:0] araddr;
  wire             rvalid;
  reg              rready;
  wire [     31:0] rdata;
  wire [      1:0] rresp;
  wire             irq;

  wire             run;
  wire [   NC-1:0] channel_enable;
  wire [     31:0] watchdog_limit;
  wire [ NC*8-1:0] weight;
  wire [NC*20-1:0] bin_cap;
  wire [NC*40-1:0] desc_base;
  wire [ NC*4-1:0] desc_size_log2;
  wire [NC*16-1:0] desc_producer;
  wire [NC*32-1:0] out_consumer;
  wire [   NC-1:0] desc_consumer_write;
  wire [   NC-1:0] out_producer_write;
  wire [     31:0] config_write_value;
  wire [16*28-1:0] window_base;
  wire [16*28-1:0] window_limit;
  wire [16*40-1:0] ring_base;
  wire [ 16*5-1:0] ring_size_log2;
  reg  [NC*16-1:0] desc_consumer;
  reg  [NC*32-1:0] out_producer;
  reg  [   NC-1:0] channel_busy;
  reg  [   NC-1:0] channel_stopped;
  reg  [   NE-1:0] engine_busy;
  reg              retire_valid;
  reg  [      3:0] retire_channel;
  reg              retire_failed;
  reg              visible_valid;
  reg  [      3:0] visible_channel;
  reg  [     31:0] visible_tag;
  reg  [     31:0] visible_status;
  reg              stop_valid;
  reg  [      3:0] stop_channel;
  reg  [     31:0] stop_tag;
  reg  [     31:0] stop_status;
  reg  [ NC*9-1:0] count_bins;
  reg  [ NC*4-1:0] count_engines;
  reg  [   NC-1:0] suspend_count_increment;
  wire [   NC-1:0] channel_preempt;
  wire [16*28-1:0] save_base;
  wire [     31:0] preempt_threshold;

  jk_regs #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(NC),
      .MAX_WIDTH   (8192)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_awaddr      (awaddr),
      .s_axil_awprot      (3'd0),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (4'hF),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_bresp       (bresp),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_araddr      (araddr),
      .s_axil_arprot      (3'd0),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .irq                (irq),
      .run                (run),
      .channel_enable     (channel_enable),
      .watchdog_limit     (watchdog_limit),
      .weight             (weight),
      .bin_cap            (bin_cap),
      .desc_base          (desc_base),
      .desc_size_log2     (desc_size_log2),
      .desc_producer      (desc_producer),
      .out_consumer       (out_consumer),
      .desc_consumer_write(desc_consumer_write),
      .out_producer_write (out_producer_write),
      .config_write_value (config_write_value),
      .window_base        (window_base),
      .window_limit       (window_limit),
      .ring_base          (ring_base),
      .ring_size_log2     (ring_size_log2),
      .channel_preempt    (channel_preempt),
      .save_base          (save_base),
      .preempt_threshold  (preempt_threshold),
      .desc_consumer      (desc_consumer),
      .out_producer       (out_producer),
      .channel_busy       (channel_busy),
      .channel_stopped    (channel_stopped),
      .engine_busy        (engine_busy),
      .retire_valid       (retire_valid),
      .retire_channel     (retire_channel),
      .retire_failed      (retire_failed),
      .visible_valid      (visible_valid),
      .visible_channel    (visible_channel),
      .visible_tag        (visible_tag),
      .visible_status     (visible_status),
      .stop_valid         (stop_valid),
      .stop_channel       (stop_channel),
      .stop_tag           (stop_tag),
      .stop_status        (stop_status),
      .count_bins         (count_bins),
      .count_engines      (count_engines),
      .suspend_count_increment(suspend_count_increment)
  );

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam [11:0] ID = 12'h000, VERSION = 12'h004, PARAMS = 12'h008, CONTROL = 12'h00C;
  localparam [11:0] IRQ_STATUS = 12'h010, IRQ_ENABLE = 12'h014, WATCHDOG_LIMIT = 12'h018;
  localparam [11:0] ENGINE_BUSY = 12'h01C, PREEMPT_THRESHOLD = 12'h020;
  localparam [6:0] CH_CONTROL = 7'h00, CH_STATUS = 7'h04, CH_WEIGHT = 7'h08, CH_BIN_CAP = 7'h0C;
  localparam [6:0] CH_WINDOW_BASE = 7'h10, CH_WINDOW_LIMIT = 7'h14, CH_DESC_BASE_LO = 7'h18;
  localparam [6:0] CH_DESC_BASE_HI = 7'h1C, CH_DESC_SIZE = 7'h20, CH_DESC_PRODUCER = 7'h24;
  localparam [6:0] CH_DESC_CONSUMER = 7'h28, CH_OUT_BASE_LO = 7'h2C, CH_OUT_BASE_HI = 7'h30;
  localparam [6:0] CH_OUT_SIZE = 7'h34, CH_OUT_CONSUMER = 7'h38, CH_OUT_PRODUCER = 7'h3C;
  localparam [6:0] CH_FRAMES_LO = 7'h40, CH_FRAMES_HI = 7'h44, CH_FAILED_LO = 7'h48;
  localparam [6:0] CH_FAILED_HI = 7'h4C, CH_BINS_LO = 7'h50, CH_BINS_HI = 7'h54;
  localparam [6:0] CH_CYCLES_LO = 7'h58, CH_CYCLES_HI = 7'h5C, CH_LAST_TAG = 7'h60;
  localparam [6:0] CH_LAST_STATUS = 7'h64, CH_SAVE_BASE = 7'h68, CH_SUSPENDS = 7'h6C;

  function automatic [11:0] channel_address(int c, bit [6:0] offset);
    return 12'h100 + 12'h80 * c + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite manager
  // ---------------------------------------------------------------------------
  int write_order = 0;
  int response_delay = 0;

  // Write with the address first, the data first, or both together
  task automatic write(bit [11:0] address, bit [31:0] data, output bit [1:0] response);
    bit address_done;
    bit data_done;
    int gap;
    address_done = 0;
    data_done = 0;
    gap = $urandom_range(0, 3);
    @(negedge clk);
    case (write_order % 3)
      0: begin
        awvalid = 1;
        awaddr  = address;
        wvalid  = 1;
        wdata   = data;
      end
      1: begin
        awvalid = 1;
        awaddr  = address;
      end
      default: begin
        wvalid = 1;
        wdata  = data;
      end
    endcase
    while (!address_done || !data_done) begin
      @(posedge clk);
      if (awvalid && awready) address_done = 1;
      if (wvalid && wready) data_done = 1;
      @(negedge clk);
      if (address_done) awvalid = 0;
      if (data_done) wvalid = 0;
      if (gap > 0) gap--;
      else begin
        if (!address_done && !awvalid) begin
          awvalid = 1;
          awaddr  = address;
        end
        if (!data_done && !wvalid) begin
          wvalid = 1;
          wdata  = data;
        end
      end
    end
    repeat (response_delay) @(negedge clk);
    bready = 1;
    do @(posedge clk); while (!bvalid);
    response = bresp;
    @(negedge clk);
    bready = 0;
    write_order++;
  endtask

  task automatic read(bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
    @(negedge clk);
    arvalid = 1;
    araddr  = address;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 0;
    repeat (response_delay) @(negedge clk);
    rready = 1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    response = rresp;
    @(negedge clk);
    rready = 0;
  endtask

  task automatic write_ok(bit [11:0] address, bit [31:0] data);
    bit [1:0] response;
    write(address, data, response);
    if (response != OKAY) begin
      $error("write of %h: response %0d", address, response);
      errors++;
    end
  endtask

  task automatic expect_read(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] data;
    bit [ 1:0] response;
    read(address, data, response);
    if (response != OKAY || data !== expected) begin
      $error("%s: read %h gave %h (response %0d), expected %h", what, address, data, response,
             expected);
      errors++;
    end
  endtask

  task automatic expect_status(int c, bit [31:0] expected, string what);
    expect_read(channel_address(c, CH_STATUS), expected, what);
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler side
  // ---------------------------------------------------------------------------
  task automatic pulse_visible(int c, bit [31:0] tag, bit [31:0] status);
    @(negedge clk);
    visible_valid = 1;
    visible_channel = c;
    visible_tag = tag;
    visible_status = status;
    @(negedge clk);
    visible_valid = 0;
  endtask

  task automatic pulse_retire(int c, bit failed);
    @(negedge clk);
    retire_valid   = 1;
    retire_channel = c;
    retire_failed  = failed;
    @(negedge clk);
    retire_valid = 0;
  endtask

  task automatic pulse_stop(int c, bit [31:0] tag, bit [31:0] status);
    @(negedge clk);
    stop_valid = 1;
    stop_channel = c;
    stop_tag = tag;
    stop_status = status;
    @(negedge clk);
    stop_valid = 0;
  endtask

  // Valid window and rings for channel c: window of 16 granules at 1 MB x (c + 1)
  task automatic configure(int c);
    write_ok(channel_address(c, CH_WINDOW_BASE), 32'h100 * (c + 1));
    write_ok(channel_address(c, CH_WINDOW_LIMIT), 32'h100 * (c + 1) + 32'hF);
    write_ok(channel_address(c, CH_DESC_BASE_LO), 32'h10_0000 * (c + 1));
    write_ok(channel_address(c, CH_DESC_BASE_HI), 0);
    write_ok(channel_address(c, CH_DESC_SIZE), 4);
    write_ok(channel_address(c, CH_OUT_BASE_LO), 32'h10_0000 * (c + 1) + 32'h8000);
    write_ok(channel_address(c, CH_OUT_BASE_HI), 0);
    write_ok(channel_address(c, CH_OUT_SIZE), 15);
  endtask

  task automatic try_enable(int c, bit expect_enabled, string what);
    write_ok(channel_address(c, CH_CONTROL), 1);
    if (channel_enable[c] != expect_enabled) begin
      $error("%s: channel %0d enable %0d, expected %0d", what, c, channel_enable[c],
             expect_enabled);
      errors++;
    end
    if (!expect_enabled) begin
      expect_status(c, 32'h0000_0204, {what, " refused"});
      write_ok(channel_address(c, CH_STATUS), 32'h0000_0200);
    end else begin
      write_ok(channel_address(c, CH_CONTROL), 0);
    end
  endtask

  // One enable or PREEMPT case: the channel starts disabled with its
  // configuration, is enabled if the case starts so, and takes the written
  // CONTROL value
  task automatic preempt_case(int line, bit [3:0] c, bit [27:0] window_base,
                              bit [27:0] window_limit, bit [39:0] desc_base, bit [3:0] desc_size,
                              bit [39:0] out_base, bit [4:0] out_size, bit [27:0] save_base,
                              bit [1:0] start_control, bit [1:0] control,
                              bit [1:0] expected_control, bit [31:0] expected_status);
    string what;
    what = $sformatf("preemption case %0d", line);
    write_ok(channel_address(c, CH_CONTROL), {30'd0, start_control[1], 1'b0});
    write_ok(channel_address(c, CH_WINDOW_BASE), window_base);
    write_ok(channel_address(c, CH_WINDOW_LIMIT), window_limit);
    write_ok(channel_address(c, CH_DESC_BASE_LO), desc_base[31:0]);
    write_ok(channel_address(c, CH_DESC_BASE_HI), desc_base[39:32]);
    write_ok(channel_address(c, CH_DESC_SIZE), desc_size);
    write_ok(channel_address(c, CH_OUT_BASE_LO), out_base[31:0]);
    write_ok(channel_address(c, CH_OUT_BASE_HI), out_base[39:32]);
    write_ok(channel_address(c, CH_OUT_SIZE), out_size);
    write_ok(channel_address(c, CH_SAVE_BASE), save_base);
    if (start_control[0]) write_ok(channel_address(c, CH_CONTROL), start_control);
    expect_read(channel_address(c, CH_CONTROL), start_control, {what, " start"});
    write_ok(channel_address(c, CH_STATUS), 32'h0000_0700);
    write_ok(channel_address(c, CH_CONTROL), ($urandom & 32'hFFFF_FFFC) | control);
    expect_read(channel_address(c, CH_CONTROL), expected_control, {what, " CONTROL"});
    expect_status(c, expected_status, {what, " STATUS"});
    expect_read(channel_address(c, CH_SAVE_BASE), save_base, {what, " SAVE_BASE"});
    if (channel_enable[c] != expected_control[0]) begin
      $error("%s: channel %0d enable output %0d", what, c, channel_enable[c]);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  int resets_file;
  bit [31:0] reset_address;
  bit [31:0] reset_value;
  bit [31:0] data;
  bit [1:0] response;
  longint expected_bins;
  int checked_channels[2] = '{3, 15};
  int map_file;
  bit [31:0] map_address;
  int map_mapped;
  int mapped_words;
  int unmapped_words;
  int cases_file;
  int case_line;
  int suspend_cases;
  int suspends_file;
  bit [31:0] suspend_field[0:4];
  bit [31:0] suspend_expected[NC];
  bit [63:0] case_field[12];

  // One SUSPENDS case: the count loaded with its start value, then the
  // completions one a cycle or every other cycle
  task automatic suspend_case(int c, bit [31:0] start, int completions, bit spaced,
                              bit [31:0] expected);
    @(negedge clk);
    // The checker's copy of the count is loaded too, because it checks every
    // step of the count
    dut.suspends_reg[c] = start;
    dut.assertions.suspend_count_last_reg[c*32+:32] = start;
    for (int k = 0; k < completions; k++) begin
      suspend_count_increment[c] = 1;
      @(negedge clk);
      suspend_count_increment[c] = 0;
      if (spaced) @(negedge clk);
    end
    expect_read(channel_address(c, CH_SUSPENDS), expected, "SUSPENDS");
    expect_read(channel_address(c, CH_SUSPENDS), expected, "SUSPENDS read again");
  endtask

  // Reset of the unit alone, with the port idle
  task automatic reset_unit();
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < NC; c++) begin
      if (dut.suspends_reg[c] != 0) begin
        $error("SUSPENDS of channel %0d not cleared by reset", c);
        errors++;
      end
    end
    rst_n = 1;
  endtask

  initial begin
    awvalid = 0;
    awaddr = 0;
    wvalid = 0;
    wdata = 0;
    bready = 0;
    arvalid = 0;
    araddr = 0;
    rready = 0;
    desc_consumer = 0;
    out_producer = 0;
    channel_busy = 0;
    channel_stopped = 0;
    engine_busy = 0;
    retire_valid = 0;
    retire_channel = 0;
    retire_failed = 0;
    visible_valid = 0;
    visible_channel = 0;
    visible_tag = 0;
    visible_status = 0;
    stop_valid = 0;
    stop_channel = 0;
    stop_tag = 0;
    stop_status = 0;
    count_bins = 0;
    count_engines = 0;
    suspend_count_increment = 0;

    // Nothing is accepted in reset, even with requests waiting
    repeat (3) @(negedge clk);
    awvalid = 1;
    awaddr  = IRQ_ENABLE;
    wvalid  = 1;
    wdata   = 32'h0001_0001;
    arvalid = 1;
    araddr  = ID;
    repeat (4) begin
      @(posedge clk);
      if (awready || wready || arready || bvalid || rvalid) begin
        $error("register port active in reset");
        errors++;
      end
    end

    // Accepted in the first cycle after reset
    @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    if (!awready || !wready || !arready) begin
      $error("register port not ready in the first cycle after reset");
      errors++;
    end
    @(negedge clk);
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 1;
    rready  = 1;
    do @(posedge clk); while (!(bvalid && rvalid) && cycle < 100);
    if (rdata != `JK_REG_ID_VALUE || bresp != OKAY) begin
      $error("first accesses after reset: ID %h, write response %0d", rdata, bresp);
      errors++;
    end
    @(negedge clk);
    bready = 0;
    rready = 0;
    expect_read(IRQ_ENABLE, 32'h0001_0001, "write in the first cycle after reset");
    write_ok(IRQ_ENABLE, 0);

    // Reset values from the register table
    resets_file = $fopen("resets.txt", "r");
    if (resets_file == 0) $fatal(1, "resets.txt not found");
    while ($fscanf(
        resets_file, "%h %h", reset_address, reset_value
    ) == 2) begin
      expect_read(reset_address[11:0], reset_value, "reset value");
    end
    $fclose(resets_file);

    // Every word of the register space against the table's map
    map_file = $fopen("map.txt", "r");
    if (map_file == 0) $fatal(1, "map.txt not found");
    mapped_words   = 0;
    unmapped_words = 0;
    while ($fscanf(
        map_file, "%h %d", map_address, map_mapped
    ) == 2) begin
      bit [11:0] address;
      address = map_address[11:0];
      read(address, data, response);
      if (map_mapped != 0) begin
        mapped_words++;
        if (response != OKAY) begin
          $error("mapped read %h: response %0d", address, response);
          errors++;
        end
      end else begin
        unmapped_words++;
        if (response != SLVERR || data != 0) begin
          $error("unmapped read %h: %h response %0d", address, data, response);
          errors++;
        end
        write(address, 32'hFFFF_FFFF, response);
        if (response != SLVERR) begin
          $error("unmapped write %h: response %0d", address, response);
          errors++;
        end
      end
    end
    $fclose(map_file);
    if (mapped_words == 0 || unmapped_words == 0) $fatal(1, "map.txt holds no map");
    expect_read(ID, `JK_REG_ID_VALUE, "read-only ID after unmapped writes");
    write_ok(ID, 0);
    write_ok(PARAMS, 0);
    expect_read(ID, `JK_REG_ID_VALUE, "read-only ID");
    expect_read(PARAMS, 32'h2000_1008, "read-only PARAMS");

    // Read and write of every writable field, with slow responses
    response_delay = 3;
    write_ok(CONTROL, 32'hFFFF_FFFF);
    expect_read(CONTROL, 1, "CONTROL");
    if (!run) begin
      $error("RUN not passed on");
      errors++;
    end
    write_ok(WATCHDOG_LIMIT, 32'hDEAD_BEEF);
    expect_read(WATCHDOG_LIMIT, 32'hDEAD_BEEF, "WATCHDOG_LIMIT");
    if (watchdog_limit != 32'hDEAD_BEEF) begin
      $error("watchdog limit not passed on");
      errors++;
    end
    write_ok(PREEMPT_THRESHOLD, 32'hA5C3_0F01);
    expect_read(PREEMPT_THRESHOLD, 32'hA5C3_0F01, "PREEMPT_THRESHOLD");
    if (preempt_threshold != 32'hA5C3_0F01) begin
      $error("PREEMPT_THRESHOLD not passed on");
      errors++;
    end
    write_ok(PREEMPT_THRESHOLD, 32'h0000_0000);
    expect_read(PREEMPT_THRESHOLD, 32'h0000_0000, "PREEMPT_THRESHOLD cleared");
    response_delay = 0;
    foreach (checked_channels[i]) begin
      int c;
      c = checked_channels[i];
      write_ok(channel_address(c, CH_WEIGHT), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_BIN_CAP), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_WINDOW_BASE), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_WINDOW_LIMIT), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_DESC_BASE_LO), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_DESC_BASE_HI), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_DESC_SIZE), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_DESC_PRODUCER), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_OUT_BASE_LO), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_OUT_BASE_HI), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_OUT_SIZE), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_OUT_CONSUMER), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_SAVE_BASE), 32'hFFFF_FFFF);
      write_ok(channel_address(c, CH_SUSPENDS), 32'hFFFF_FFFF);
      expect_read(channel_address(c, CH_SAVE_BASE), 32'h0FFF_FFFF, "SAVE_BASE");
      expect_read(channel_address(c, CH_SUSPENDS), 32'h0000_0000, "SUSPENDS after a write");
      write_ok(channel_address(c, CH_SAVE_BASE), 32'hA5A5_A5A5);
      expect_read(channel_address(c, CH_SAVE_BASE), 32'h05A5_A5A5, "SAVE_BASE pattern");
      if (save_base[c*28+:28] != 28'h5A5_A5A5) begin
        $error("channel %0d SAVE_BASE not passed on", c);
        errors++;
      end
      write_ok(channel_address(c, CH_CONTROL), 32'hFFFF_FFFE);
      expect_read(channel_address(c, CH_CONTROL), 32'h0000_0002, "CONTROL with PREEMPT alone");
      if (channel_preempt != (1 << c)) begin
        $error("channel %0d PREEMPT not passed on: %b", c, channel_preempt);
        errors++;
      end
      if (channel_enable[c]) begin
        $error("channel %0d enabled by a write of ENABLE 0", c);
        errors++;
      end
      write_ok(channel_address(c, CH_CONTROL), 32'h0000_0000);
      expect_read(channel_address(c, CH_CONTROL), 32'h0000_0000, "CONTROL cleared");
      expect_read(channel_address(c, CH_WEIGHT), 32'h0000_00FF, "WEIGHT");
      expect_read(channel_address(c, CH_BIN_CAP), 32'h000F_FFFF, "BIN_CAP");
      expect_read(channel_address(c, CH_WINDOW_BASE), 32'h0FFF_FFFF, "WINDOW_BASE");
      expect_read(channel_address(c, CH_WINDOW_LIMIT), 32'h0FFF_FFFF, "WINDOW_LIMIT");
      expect_read(channel_address(c, CH_DESC_BASE_LO), 32'hFFFF_FFE0, "DESC_BASE_LO");
      expect_read(channel_address(c, CH_DESC_BASE_HI), 32'h0000_00FF, "DESC_BASE_HI");
      expect_read(channel_address(c, CH_DESC_SIZE), 32'h0000_000F, "DESC_SIZE");
      expect_read(channel_address(c, CH_DESC_PRODUCER), 32'h0000_FFFF, "DESC_PRODUCER");
      expect_read(channel_address(c, CH_OUT_BASE_LO), 32'hFFFF_FFC0, "OUT_BASE_LO");
      expect_read(channel_address(c, CH_OUT_BASE_HI), 32'h0000_00FF, "OUT_BASE_HI");
      expect_read(channel_address(c, CH_OUT_SIZE), 32'h0000_001F, "OUT_SIZE");
      expect_read(channel_address(c, CH_OUT_CONSUMER), 32'hFFFF_FFFF, "OUT_CONSUMER");
      if (weight[c*8+:8] != 8'hFF || bin_cap[c*20+:20] != 20'hFFFFF ||
          window_base[c*28+:28] != 28'hFFF_FFFF || window_limit[c*28+:28] != 28'hFFF_FFFF ||
          desc_base[c*40+:40] != 40'hFF_FFFF_FFE0 || desc_size_log2[c*4+:4] != 4'hF ||
          desc_producer[c*16+:16] != 16'hFFFF || ring_base[c*40+:40] != 40'hFF_FFFF_FFC0 ||
          ring_size_log2[c*5+:5] != 5'h1F || out_consumer[c*32+:32] != 32'hFFFF_FFFF) begin
        $error("channel %0d configuration not passed on", c);
        errors++;
      end
    end

    // Block-owned indices: reads show the scheduler, writes go to it
    desc_consumer[5*16+:16] = 16'h1234;
    out_producer[5*32+:32]  = 32'h8765_4321;
    expect_read(channel_address(5, CH_DESC_CONSUMER), 32'h0000_1234, "DESC_CONSUMER");
    expect_read(channel_address(5, CH_OUT_PRODUCER), 32'h8765_4321, "OUT_PRODUCER");
    fork
      write_ok(channel_address(5, CH_OUT_PRODUCER), 32'h0000_4000);
      begin
        while (!out_producer_write[5]) @(posedge clk);
        if (config_write_value != 32'h0000_4000 || $countones(
                out_producer_write
            ) != 1 || desc_consumer_write != 0) begin
          $error("OUT_PRODUCER write not passed on");
          errors++;
        end
      end
    join
    fork
      write_ok(channel_address(5, CH_DESC_CONSUMER), 32'h0000_0042);
      begin
        while (!desc_consumer_write[5]) @(posedge clk);
        if (config_write_value[15:0] != 16'h0042 || $countones(desc_consumer_write) != 1) begin
          $error("DESC_CONSUMER write not passed on");
          errors++;
        end
      end
    join

    // Configuration lock while busy or enabled
    channel_busy[3] = 1;
    write_ok(channel_address(3, CH_WEIGHT), 32'h12);
    expect_read(channel_address(3, CH_WEIGHT), 32'hFF, "WEIGHT written while busy");
    expect_status(3, 32'h0000_0102, "LOCKED after a write while busy");
    write_ok(channel_address(3, CH_DESC_PRODUCER), 32'h77);
    write_ok(channel_address(3, CH_OUT_CONSUMER), 32'h88);
    expect_read(channel_address(3, CH_DESC_PRODUCER), 32'h77, "doorbell while busy");
    expect_read(channel_address(3, CH_OUT_CONSUMER), 32'h88, "consumer while busy");
    fork
      write_ok(channel_address(3, CH_OUT_PRODUCER), 32'h1);
      repeat (12) begin
        @(posedge clk);
        if (out_producer_write[3]) begin
          $error("locked OUT_PRODUCER write passed on");
          errors++;
        end
      end
    join
    write_ok(channel_address(3, CH_STATUS), 32'h0000_0100);
    expect_status(3, 32'h0000_0002, "LOCKED cleared");
    write_ok(channel_address(3, CH_SAVE_BASE), 32'h0000_0123);
    expect_read(channel_address(3, CH_SAVE_BASE), 32'h05A5_A5A5, "SAVE_BASE written while busy");
    expect_status(3, 32'h0000_0102, "LOCKED after a SAVE_BASE write while busy");
    write_ok(channel_address(3, CH_STATUS), 32'h0000_0100);
    channel_busy[3] = 0;

    configure(3);
    try_enable(3, 1, "valid configuration");
    write_ok(channel_address(3, CH_CONTROL), 1);
    write_ok(channel_address(3, CH_OUT_SIZE), 12);
    expect_read(channel_address(3, CH_OUT_SIZE), 15, "OUT_SIZE written while enabled");
    expect_status(3, 32'h0000_0101, "LOCKED after a write while enabled");
    write_ok(channel_address(3, CH_STATUS), 32'h0000_0100);
    write_ok(channel_address(3, CH_SAVE_BASE), 32'h0000_0456);
    expect_read(channel_address(3, CH_SAVE_BASE), 32'h05A5_A5A5, "SAVE_BASE written while enabled");
    expect_status(3, 32'h0000_0101, "LOCKED after a SAVE_BASE write while enabled");
    write_ok(channel_address(3, CH_STATUS), 32'h0000_0700);
    write_ok(channel_address(3, CH_CONTROL), 0);
    expect_status(3, 32'h0000_0004, "disabled and idle");

    // Enable checks, each from a valid configuration
    configure(7);
    try_enable(7, 1, "rings inside the window");
    write_ok(channel_address(7, CH_WINDOW_LIMIT), 32'h100 * 8 - 1);
    try_enable(7, 0, "window base above its limit");
    configure(7);
    write_ok(channel_address(7, CH_DESC_BASE_LO), 32'h10_0000 * 8 - 32);
    try_enable(7, 0, "descriptor ring below the window");
    configure(7);
    write_ok(channel_address(7, CH_DESC_BASE_LO), 32'h10_0000 * 8 + 32'h1_0000 - 32 * 16 + 32);
    try_enable(7, 0, "descriptor ring past the window");
    write_ok(channel_address(7, CH_DESC_BASE_LO), 32'h10_0000 * 8 + 32'h1_0000 - 32 * 16);
    try_enable(7, 1, "descriptor ring ending at the window end");
    configure(7);
    write_ok(channel_address(7, CH_OUT_SIZE), 11);
    try_enable(7, 0, "output ring below 4 KB");
    configure(7);
    write_ok(channel_address(7, CH_OUT_SIZE), 16);
    try_enable(7, 0, "output ring past the window");
    write_ok(channel_address(7, CH_OUT_BASE_LO), 32'h10_0000 * 8);
    try_enable(7, 1, "output ring filling the window");
    write_ok(channel_address(7, CH_OUT_BASE_LO), 32'h10_0000 * 8 - 64);
    try_enable(7, 0, "output ring below the window");
    configure(7);
    write_ok(channel_address(7, CH_DESC_BASE_HI), 1);
    try_enable(7, 0, "descriptor ring above the window");
    configure(7);
    channel_stopped[7] = 1;
    write_ok(channel_address(7, CH_CONTROL), 1);
    if (channel_enable[7]) begin
      $error("stopped channel enabled");
      errors++;
    end
    expect_status(7, 32'h0000_020C, "stopped channel refused");
    channel_stopped[7] = 0;
    write_ok(channel_address(7, CH_STATUS), 32'h0000_0200);
    try_enable(7, 1, "channel after the stop");

    // Enable and PREEMPT rules, from the generated cases
    cases_file = $fopen("preempt.txt", "r");
    if (cases_file == 0) $fatal(1, "preempt.txt not found");
    case_line = 0;
    while ($fscanf(
        cases_file,
        "%h %h %h %h %h %h %h %h %h %h %h %h",
        case_field[0],
        case_field[1],
        case_field[2],
        case_field[3],
        case_field[4],
        case_field[5],
        case_field[6],
        case_field[7],
        case_field[8],
        case_field[9],
        case_field[10],
        case_field[11]
    ) == 12) begin
      case_line++;
      preempt_case(case_line, case_field[0][3:0], case_field[1][27:0], case_field[2][27:0],
                   case_field[3][39:0], case_field[4][3:0], case_field[5][39:0], case_field[6][4:0],
                   case_field[7][27:0], case_field[8][1:0], case_field[9][1:0], case_field[10][1:0],
                   case_field[11][31:0]);
    end
    $fclose(cases_file);
    if (case_line == 0) $fatal(1, "preempt.txt holds no case");
    for (int c = 0; c < NC; c++) begin
      write_ok(channel_address(c, CH_CONTROL), 0);
      write_ok(channel_address(c, CH_STATUS), 32'h0000_0700);
      expect_status(c, 32'h0000_0004, "channel after the preemption cases");
    end

    // Interrupt status, enable and level
    write_ok(IRQ_ENABLE, 32'hFFFF_FFFF);
    pulse_visible(2, 32'hAAAA_0001, 32'h0000_0070);
    pulse_visible(9, 32'hBBBB_0002, 32'h0000_0305);
    expect_read(IRQ_STATUS, 32'h0200_0204, "IRQ_STATUS after two frames");
    expect_read(channel_address(9, CH_LAST_TAG), 32'hBBBB_0002, "LAST_TAG");
    expect_read(channel_address(9, CH_LAST_STATUS), 32'h0000_0305, "LAST_STATUS");
    @(posedge clk);
    if (!irq) begin
      $error("interrupt low with status set");
      errors++;
    end
    write_ok(IRQ_ENABLE, 32'h0000_0004);
    @(posedge clk);
    @(posedge clk);
    if (!irq) begin
      $error("interrupt low with channel 2 complete enabled");
      errors++;
    end
    write_ok(IRQ_STATUS, 32'h0000_0004);
    @(posedge clk);
    @(posedge clk);
    if (irq) begin
      $error("interrupt high after clearing its status");
      errors++;
    end
    expect_read(IRQ_STATUS, 32'h0200_0200, "IRQ_STATUS after a clear");
    // A set in the cycle of its clear keeps the bit
    fork
      write_ok(IRQ_STATUS, 32'hFFFF_FFFF);
      begin
        while (!dut.write_fire) @(negedge clk);
        visible_valid = 1;
        visible_channel = 11;
        visible_tag = 32'h1111;
        visible_status = 0;
        @(negedge clk);
        visible_valid = 0;
      end
    join
    expect_read(IRQ_STATUS, 32'h0000_0800, "set in the cycle of a clear");
    write_ok(IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(IRQ_ENABLE, 0);

    // Stop after a failed completion write
    configure(4);
    try_enable(4, 1, "channel 4");
    write_ok(channel_address(4, CH_CONTROL), 1);
    channel_busy[4] = 1;
    pulse_stop(4, 32'hCAFE_0004, 32'h0000_006A);
    channel_stopped[4] = 1;
    if (channel_enable[4]) begin
      $error("stop left channel 4 enabled");
      errors++;
    end
    expect_status(4, 32'h0000_040A, "stopped channel");
    expect_read(channel_address(4, CH_LAST_TAG), 32'hCAFE_0004, "LAST_TAG of the failed frame");
    expect_read(channel_address(4, CH_LAST_STATUS), 32'h0000_006A, "LAST_STATUS WRITE");
    expect_read(IRQ_STATUS, 32'h0010_0000, "error interrupt of the stop");
    write_ok(channel_address(4, CH_CONTROL), 1);
    if (channel_enable[4]) begin
      $error("stopped channel enabled");
      errors++;
    end
    channel_busy[4] = 0;
    channel_stopped[4] = 0;
    write_ok(channel_address(4, CH_STATUS), 32'hFFFF_FFFF);
    expect_status(4, 32'h0000_0004, "flags cleared");

    // Counters and the high-word latch
    engine_busy = 8'hA5;
    expect_read(ENGINE_BUSY, 32'h0000_00A5, "ENGINE_BUSY");
    repeat (5) pulse_retire(6, 0);
    repeat (3) pulse_retire(6, 1);
    expect_read(channel_address(6, CH_FRAMES_LO), 8, "FRAMES");
    expect_read(channel_address(6, CH_FRAMES_HI), 0, "FRAMES high");
    expect_read(channel_address(6, CH_FAILED_LO), 3, "FAILED");
    @(negedge clk);
    expected_bins = 0;
    for (int k = 0; k < 40; k++) begin
      count_bins[6*9+:9] = 9'd500 - k;
      count_engines[6*4+:4] = k % 9;
      expected_bins += 500 - k;
      @(negedge clk);
    end
    count_bins = 0;
    count_engines = 0;
    expect_read(channel_address(6, CH_BINS_LO), expected_bins, "BINS");
    expect_read(channel_address(6, CH_CYCLES_LO), 4 * 36 + 0 + 1 + 2 + 3, "CYCLES");
    dut.counter_low_reg[2*NC+6]   = 32'hFFFF_FFFF;
    dut.counter_high_reg[2*NC+6]  = 32'h0000_0005;
    dut.counter_carry_reg[2*NC+6] = 1'b0;
    expect_read(channel_address(6, CH_BINS_LO), 32'hFFFF_FFFF, "BINS low before the carry");
    @(negedge clk);
    count_bins[6*9+:9] = 1;
    @(negedge clk);
    count_bins = 0;
    expect_read(channel_address(6, CH_BINS_HI), 32'h0000_0005,
                "BINS high latched before the carry");
    expect_read(channel_address(6, CH_BINS_LO), 32'h0000_0000, "BINS low after the carry");
    expect_read(channel_address(6, CH_BINS_HI), 32'h0000_0006, "BINS high after the carry");
    dut.counter_low_reg[3*NC+6]   = 32'h0000_0010;
    dut.counter_high_reg[3*NC+6]  = 32'h0000_0009;
    dut.counter_carry_reg[3*NC+6] = 1'b0;
    expect_read(channel_address(6, CH_CYCLES_LO), 32'h0000_0010, "CYCLES low");
    expect_read(channel_address(6, CH_FRAMES_LO), 8, "FRAMES low replaces the latch");
    expect_read(channel_address(6, CH_CYCLES_HI), 32'h0000_0000, "latch holds the last low read");

    // SUSPENDS, from the generated cases
    suspends_file = $fopen("suspends.txt", "r");
    if (suspends_file == 0) $fatal(1, "suspends.txt not found");
    suspend_cases = 0;
    while ($fscanf(
        suspends_file,
        "%h %h %h %h %h",
        suspend_field[0],
        suspend_field[1],
        suspend_field[2],
        suspend_field[3],
        suspend_field[4]
    ) == 5) begin
      suspend_cases++;
      suspend_case(suspend_field[0], suspend_field[1], suspend_field[2], suspend_field[3],
                   suspend_field[4]);
      suspend_expected[suspend_field[0]] = suspend_field[4];
    end
    $fclose(suspends_file);
    if (suspend_cases == 0) $fatal(1, "suspends.txt holds no case");

    // A SUSPENDS read leaves the high-word latch alone
    expect_read(channel_address(6, CH_CYCLES_LO), 32'h0000_0010, "CYCLES low again");
    expect_read(channel_address(6, CH_SUSPENDS), suspend_expected[6],
                "SUSPENDS between LO and HI");
    expect_read(channel_address(6, CH_CYCLES_HI), 32'h0000_0009,
                "latch kept across a SUSPENDS read");

    // Only reset clears SUSPENDS, and every channel counts at once
    reset_unit();
    @(negedge clk);
    suspend_count_increment = {NC{1'b1}};
    repeat (3) @(negedge clk);
    suspend_count_increment = 0;
    suspends_file = $fopen("suspends_all.txt", "r");
    if (suspends_file == 0) $fatal(1, "suspends_all.txt not found");
    for (int c = 0; c < NC; c++) begin
      if ($fscanf(suspends_file, "%h", suspend_field[0]) != 1) begin
        $fatal(1, "suspends_all.txt ends at channel %0d", c);
      end
      expect_read(channel_address(c, CH_SUSPENDS), suspend_field[0], "SUSPENDS of every channel");
    end
    $fclose(suspends_file);

    $display("%0d mapped and %0d unmapped words, %0d preemption cases, %0d SUSPENDS cases, %0d cycles",
             mapped_words, unmapped_words, case_line, suspend_cases, cycle);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

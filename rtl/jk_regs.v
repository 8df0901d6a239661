// =============================================================================
// jk_regs.v
// AXI4-Lite register file, counters and interrupt
// =============================================================================

`include "jk_defs.vh"

module jk_regs #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter MAX_WIDTH    = 8192
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [`JK_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    input  wire [              31:0] s_axil_wdata,
    input  wire [               3:0] s_axil_wstrb,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    output wire [               1:0] s_axil_bresp,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    input  wire [`JK_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire [              31:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,

    output wire irq,

    // Configuration to the scheduler
    output wire                                  run,
    output wire [              NUM_CHANNELS-1:0] channel_enable,
    output wire [                          31:0] watchdog_limit,
    output wire [ NUM_CHANNELS*`JK_WEIGHT_W-1:0] weight,
    output wire [NUM_CHANNELS*`JK_BIN_CAP_W-1:0] bin_cap,
    output wire [           NUM_CHANNELS*40-1:0] desc_base,
    output wire [            NUM_CHANNELS*4-1:0] desc_size_log2,
    output wire [           NUM_CHANNELS*16-1:0] desc_producer,
    output wire [           NUM_CHANNELS*32-1:0] out_consumer,
    output wire [              NUM_CHANNELS-1:0] desc_consumer_write,
    output wire [              NUM_CHANNELS-1:0] out_producer_write,
    output wire [                          31:0] config_write_value,

    // Window and ring tables, sixteen entries
    output wire [`JK_MAX_CHANNELS*28-1:0] window_base,
    output wire [`JK_MAX_CHANNELS*28-1:0] window_limit,
    output wire [`JK_MAX_CHANNELS*40-1:0] ring_base,
    output wire [ `JK_MAX_CHANNELS*5-1:0] ring_size_log2,

    // Preemption controls
    output wire [       NUM_CHANNELS-1:0] channel_preempt,
    output wire [`JK_MAX_CHANNELS*28-1:0] save_base,
    output wire [                   31:0] preempt_threshold,

    // State from the scheduler
    input wire [NUM_CHANNELS*16-1:0] desc_consumer,
    input wire [NUM_CHANNELS*32-1:0] out_producer,
    input wire [   NUM_CHANNELS-1:0] channel_busy,
    input wire [   NUM_CHANNELS-1:0] channel_stopped,
    input wire [    NUM_ENGINES-1:0] engine_busy,

    // Frame events from the scheduler
    input wire                      retire_valid,
    input wire [ `JK_CHANNEL_W-1:0] retire_channel,
    input wire                      retire_failed,
    input wire                      visible_valid,
    input wire [ `JK_CHANNEL_W-1:0] visible_channel,
    input wire [              31:0] visible_tag,
    input wire [              31:0] visible_status,
    input wire                      stop_valid,
    input wire [ `JK_CHANNEL_W-1:0] stop_channel,
    input wire [              31:0] stop_tag,
    input wire [              31:0] stop_status,
    input wire [NUM_CHANNELS*9-1:0] count_bins,
    input wire [NUM_CHANNELS*4-1:0] count_engines,
    input wire [  NUM_CHANNELS-1:0] suspend_count_increment
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam [1:0] RESPONSE_OKAY = 2'b00;
  localparam [1:0] RESPONSE_SLVERR = 2'b10;
  localparam [31:0] PARAMS_VALUE = (NUM_ENGINES & 32'hF) | ((NUM_CHANNELS & 32'h1F) << 8) |
      ((MAX_WIDTH & 32'h3FFF) << 16);
  localparam integer MAP_END_VALUE = 256 + 128 * NUM_CHANNELS;
  localparam [`JK_REG_ADDR_W-1:0] MAP_END = MAP_END_VALUE[`JK_REG_ADDR_W-1:0];
  localparam [6:0] CHANNEL_LAST_OFFSET = `JK_CH_SUSPENDS;
  localparam [`JK_REG_ADDR_W-1:0] GLOBAL_LAST_OFFSET = `JK_REG_PREEMPT_THRESHOLD;
  localparam [4:0] OUT_SIZE_MIN = 5'd12;
  localparam [4:0] OUT_SIZE_RESET = 5'd12;
  localparam [`JK_BIN_CAP_W-1:0] BIN_CAP_RESET = {`JK_BIN_CAP_W{1'b1}};
  localparam [`JK_WEIGHT_W-1:0] WEIGHT_RESET = 1;

  // 4 KB granules of the address space
  localparam integer GRANULE_W = `JK_ADDR_W - 12;
  localparam [GRANULE_W:0] SAVE_SPAN = `JK_SAVE_GRANULES - 1;

  // Channel STATUS bits
  localparam STATUS_LOCKED = 8;
  localparam STATUS_REFUSED = 9;
  localparam STATUS_WRITE_FAILED = 10;

  // Copies of the read offset, each for four channels
  localparam READ_OFFSET_COPIES = (NUM_CHANNELS + 3) / 4;

  integer c;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  function automatic address_mapped;
    input [`JK_REG_ADDR_W-1:0] address;
    begin
      if (address < `JK_CHANNEL_PAGE_BASE) begin
        address_mapped = ({address[`JK_REG_ADDR_W-1:2], 2'b00} <= GLOBAL_LAST_OFFSET);
      end else begin
        address_mapped = (address < MAP_END) && ({address[6:2], 2'b00} <= CHANNEL_LAST_OFFSET);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  reg aw_held_reg;
  reg [`JK_REG_ADDR_W-1:0] aw_address_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // An enable write holds the port while its configuration is checked, as
  // does a PREEMPT request on an enabled channel
  reg [3:0] check_stage_reg;
  reg [3:0] preempt_stage_reg;
  wire check_busy = |check_stage_reg || |preempt_stage_reg;
  wire enable_start;
  wire preempt_start;
  wire check_start = enable_start || preempt_start;
  reg [`JK_CHANNEL_W-1:0] check_channel_reg;
  reg [27:0] check_window_base_reg;
  reg [27:0] check_window_limit_reg;
  reg [39:0] check_desc_base_reg;
  reg [3:0] check_desc_size_reg;
  reg [39:0] check_out_base_reg;
  reg [4:0] check_out_size_reg;
  reg check_bounds_reg;
  reg check_bounds_late_reg;
  reg [20:0] check_desc_low_reg;
  reg [20:0] check_out_low_reg;
  reg [19:0] check_desc_high_reg;
  reg [19:0] check_out_high_reg;
  reg [20:0] check_desc_step_reg;
  reg [20:0] check_out_step_reg;
  reg [40:0] check_window_late_reg;
  reg [40:0] check_desc_end_reg;
  reg [40:0] check_out_end_reg;
  reg [40:0] check_window_end_reg;
  reg check_preempt_reg;
  reg [GRANULE_W-1:0] check_save_base_reg;
  reg check_save_low_reg;
  reg [GRANULE_W:0] check_save_end_reg;
  reg check_save_fits_reg;
  reg check_save_ok_reg;
  reg check_ok_reg;
  wire write_fire = aw_held_reg && w_held_reg && !bvalid_reg && !check_busy;
  wire write_mapped = address_mapped(aw_address_reg);
  wire write_global = write_fire && write_mapped && (aw_address_reg < `JK_CHANNEL_PAGE_BASE);
  wire write_channel_page = write_fire && write_mapped && (aw_address_reg >= `JK_CHANNEL_PAGE_BASE);
  // Channel pages start at page 2 of 128 bytes
  wire [`JK_CHANNEL_W-1:0] write_channel = aw_address_reg[10:7] - 4'd2;
  wire [`JK_REG_ADDR_W-1:0] write_global_offset = {aw_address_reg[`JK_REG_ADDR_W-1:2], 2'b00};
  wire [6:0] write_offset = {aw_address_reg[6:2], 2'b00};

  assign s_axil_awready = rst_n && !aw_held_reg && !bvalid_reg && !check_busy;
  assign s_axil_wready  = rst_n && !w_held_reg && !bvalid_reg && !check_busy;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg    <= 1'b0;
      aw_address_reg <= {`JK_REG_ADDR_W{1'b0}};
      w_held_reg     <= 1'b0;
      w_data_reg     <= 32'd0;
      bvalid_reg     <= 1'b0;
      bresp_reg      <= RESPONSE_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg    <= 1'b1;
        aw_address_reg <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
      end
      if (write_fire) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= !check_start;
        bresp_reg   <= write_mapped ? RESPONSE_OKAY : RESPONSE_SLVERR;
      end else if (check_stage_reg[3] || preempt_stage_reg[3]) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // Per-channel write strobes
  wire [`JK_MAX_CHANNELS-1:0] write_channel_onehot = {{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << write_channel;
  reg [NUM_CHANNELS-1:0] write_hit;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      write_hit[c] = write_channel_page && write_channel_onehot[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  reg                      read_pending_reg;
  reg [`JK_REG_ADDR_W-1:0] read_address_reg;
  reg                      rvalid_reg;
  reg [              31:0] rdata_reg;
  reg [               1:0] rresp_reg;

  assign s_axil_arready = rst_n && !read_pending_reg && !rvalid_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  wire read_fire = read_pending_reg;
  wire read_mapped = address_mapped(read_address_reg);
  wire read_channel_page = read_mapped && (read_address_reg >= `JK_CHANNEL_PAGE_BASE);
  wire [`JK_CHANNEL_W-1:0] read_channel = read_address_reg[10:7] - 4'd2;
  /* verilator lint_off UNUSEDSIGNAL */  // the channel registers read copies of the offset
  wire [6:0] read_offset = {read_address_reg[6:2], 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_counter_low = read_fire && read_channel_page && (read_offset[6:5] == 2'b10) &&
      !read_offset[2];

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  reg run_reg;
  reg [31:0] irq_status_reg;
  reg [31:0] irq_enable_reg;
  reg [31:0] watchdog_limit_reg;
  reg [31:0] preempt_threshold_reg;
  reg irq_reg;

  wire [`JK_MAX_CHANNELS-1:0] channel_exists;
  genvar g;
  generate
    for (g = 0; g < `JK_MAX_CHANNELS; g = g + 1) begin : gen_exists
      assign channel_exists[g] = (g < NUM_CHANNELS);
    end
  endgenerate
  wire [31:0] irq_mask = {channel_exists, channel_exists};

  // Interrupt set events
  wire visible_error = visible_valid &&
      (visible_status[`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] != `JK_STATUS_OK);
  wire [`JK_MAX_CHANNELS-1:0] visible_hit = visible_valid ? ({{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << visible_channel) : {`JK_MAX_CHANNELS{1'b0}};
  wire [`JK_MAX_CHANNELS-1:0] visible_error_hit = visible_error ? ({{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << visible_channel) : {`JK_MAX_CHANNELS{1'b0}};
  wire [`JK_MAX_CHANNELS-1:0] stop_hit = stop_valid ? ({{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << stop_channel) : {`JK_MAX_CHANNELS{1'b0}};
  wire [`JK_MAX_CHANNELS-1:0] retire_hit = retire_valid ? ({{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << retire_channel) : {`JK_MAX_CHANNELS{1'b0}};

  // The read channel is decoded as the address is taken, and the offset is
  // held in one copy per group of channels, so that the read data select
  // starts from registers that each reach only part of the multiplexers.
  // The attribute keeps synthesis from joining the equal copies.
  reg [`JK_MAX_CHANNELS-1:0] read_channel_onehot_reg;
  (* dont_touch = "true" *)
  reg [READ_OFFSET_COPIES*5-1:0] read_offset_copies_reg;
  wire [`JK_CHANNEL_W-1:0] taken_channel = s_axil_araddr[10:7] - 4'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_channel_onehot_reg <= {{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << (4'd0 - 4'd2);
      read_offset_copies_reg  <= {(READ_OFFSET_COPIES * 5) {1'b0}};
    end else if (s_axil_arvalid && s_axil_arready) begin
      read_channel_onehot_reg <= {{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << taken_channel;
      read_offset_copies_reg  <= {READ_OFFSET_COPIES{s_axil_araddr[6:2]}};
    end
  end

  wire [`JK_MAX_CHANNELS-1:0] read_channel_onehot = read_channel_onehot_reg;
  wire [31:0] irq_set = {visible_error_hit | stop_hit, visible_hit};

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg               <= 1'b0;
      irq_status_reg        <= 32'd0;
      irq_enable_reg        <= 32'd0;
      watchdog_limit_reg    <= `JK_REG_WATCHDOG_RESET;
      preempt_threshold_reg <= `JK_REG_THRESHOLD_RESET;
      irq_reg               <= 1'b0;
    end else begin
      if (write_global && write_global_offset == `JK_REG_CONTROL) begin
        run_reg <= w_data_reg[0];
      end
      if (write_global && write_global_offset == `JK_REG_IRQ_ENABLE) begin
        irq_enable_reg <= w_data_reg & irq_mask;
      end
      if (write_global && write_global_offset == `JK_REG_WATCHDOG_LIMIT) begin
        watchdog_limit_reg <= w_data_reg;
      end
      if (write_global && write_global_offset == `JK_REG_PREEMPT_THRESHOLD) begin
        preempt_threshold_reg <= w_data_reg;
      end
      // A set in the same cycle as a clear keeps the bit
      if (write_global && write_global_offset == `JK_REG_IRQ_STATUS) begin
        irq_status_reg <= ((irq_status_reg & ~w_data_reg) | irq_set) & irq_mask;
      end else begin
        irq_status_reg <= (irq_status_reg | irq_set) & irq_mask;
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;
  assign run = run_reg;
  assign watchdog_limit = watchdog_limit_reg;

  // ---------------------------------------------------------------------------
  // Channel registers
  // ---------------------------------------------------------------------------
  reg enable_reg[0:NUM_CHANNELS-1];
  reg [2:0] status_flags_reg[0:NUM_CHANNELS-1];
  reg [`JK_WEIGHT_W-1:0] weight_reg[0:NUM_CHANNELS-1];
  reg [`JK_BIN_CAP_W-1:0] bin_cap_reg[0:NUM_CHANNELS-1];
  reg [27:0] window_base_reg[0:NUM_CHANNELS-1];
  reg [27:0] window_limit_reg[0:NUM_CHANNELS-1];
  reg [39:5] desc_base_reg[0:NUM_CHANNELS-1];
  reg [3:0] desc_size_reg[0:NUM_CHANNELS-1];
  reg [15:0] desc_producer_reg[0:NUM_CHANNELS-1];
  reg [39:6] out_base_reg[0:NUM_CHANNELS-1];
  reg [4:0] out_size_reg[0:NUM_CHANNELS-1];
  reg [31:0] out_consumer_reg[0:NUM_CHANNELS-1];
  reg [31:0] last_tag_reg[0:NUM_CHANNELS-1];
  reg [31:0] last_status_reg[0:NUM_CHANNELS-1];
  reg [31:0] high_latch_reg[0:NUM_CHANNELS-1];
  // Packed, so that the checker can see every channel
  reg [NUM_CHANNELS-1:0] preempt_reg;
  reg [NUM_CHANNELS*GRANULE_W-1:0] save_base_reg;

  // A low-word read captures the high half and its pending carry, which are
  // added in the next cycle, before any high-word read can follow
  reg latch_valid_reg;
  reg [`JK_CHANNEL_W-1:0] latch_channel_reg;
  reg [31:0] latch_high_reg;
  reg latch_carry_reg;
  wire [`JK_MAX_CHANNELS-1:0] latch_channel_onehot = {{(`JK_MAX_CHANNELS - 1) {1'b0}}, 1'b1} <<
      latch_channel_reg;
  // Counters in two halves: frames, failed, bins, cycles, each NUM_CHANNELS
  // long. A carry out of the low half reaches the high half a cycle later.
  localparam COUNTERS = 4 * NUM_CHANNELS;
  reg [            31:0] counter_low_reg  [0:COUNTERS-1];
  reg [            31:0] counter_high_reg [0:COUNTERS-1];
  reg                    counter_carry_reg[0:COUNTERS-1];

  // Lock and configuration write decode
  reg [NUM_CHANNELS-1:0] config_write;
  reg [NUM_CHANNELS-1:0] config_taken;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      case (write_offset)
        `JK_CH_WEIGHT, `JK_CH_BIN_CAP, `JK_CH_WINDOW_BASE, `JK_CH_WINDOW_LIMIT,
        `JK_CH_DESC_BASE_LO, `JK_CH_DESC_BASE_HI, `JK_CH_DESC_SIZE, `JK_CH_DESC_CONSUMER,
        `JK_CH_OUT_BASE_LO, `JK_CH_OUT_BASE_HI, `JK_CH_OUT_SIZE, `JK_CH_OUT_PRODUCER,
        `JK_CH_SAVE_BASE:
        config_write[c] = write_hit[c];
        default: config_write[c] = 1'b0;
      endcase
      config_taken[c] = config_write[c] && !enable_reg[c] && !channel_busy[c];
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        enable_reg[c]        <= 1'b0;
        status_flags_reg[c]  <= 3'd0;
        weight_reg[c]        <= WEIGHT_RESET;
        bin_cap_reg[c]       <= BIN_CAP_RESET;
        window_base_reg[c]   <= 28'd0;
        window_limit_reg[c]  <= 28'd0;
        desc_base_reg[c]     <= 35'd0;
        desc_size_reg[c]     <= 4'd0;
        desc_producer_reg[c] <= 16'd0;
        out_base_reg[c]      <= 34'd0;
        out_size_reg[c]      <= OUT_SIZE_RESET;
        out_consumer_reg[c]  <= 32'd0;
        last_tag_reg[c]      <= 32'd0;
        last_status_reg[c]   <= 32'd0;
        high_latch_reg[c]    <= 32'd0;
      end else begin
        // Enable, with the configuration check; a stop always wins
        if (stop_hit[c]) begin
          enable_reg[c] <= 1'b0;
        end else if (write_hit[c] && write_offset == `JK_CH_CONTROL && !w_data_reg[0]) begin
          enable_reg[c] <= 1'b0;
        end else if (check_stage_reg[3] && check_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
          enable_reg[c] <= check_ok_reg && !channel_stopped[c];
        end

        // Sticky flags, a set beating a clear
        if (write_hit[c] && write_offset == `JK_CH_STATUS) begin
          status_flags_reg[c] <= status_flags_reg[c] & ~w_data_reg[STATUS_WRITE_FAILED:STATUS_LOCKED];
        end
        if (config_write[c] && !config_taken[c]) begin
          status_flags_reg[c][STATUS_LOCKED-8] <= 1'b1;
        end
        if (check_stage_reg[3] && check_channel_reg == c[`JK_CHANNEL_W-1:0] &&
            !(check_ok_reg && !channel_stopped[c]) && !stop_hit[c]) begin
          status_flags_reg[c][STATUS_REFUSED-8] <= 1'b1;
        end
        if (preempt_stage_reg[3] && check_channel_reg == c[`JK_CHANNEL_W-1:0] &&
            !check_save_ok_reg) begin
          status_flags_reg[c][STATUS_REFUSED-8] <= 1'b1;
        end
        if (stop_hit[c]) begin
          status_flags_reg[c][STATUS_WRITE_FAILED-8] <= 1'b1;
        end

        // Configuration
        if (config_taken[c]) begin
          case (write_offset)
            `JK_CH_WEIGHT:       weight_reg[c] <= w_data_reg[`JK_WEIGHT_W-1:0];
            `JK_CH_BIN_CAP:      bin_cap_reg[c] <= w_data_reg[`JK_BIN_CAP_W-1:0];
            `JK_CH_WINDOW_BASE:  window_base_reg[c] <= w_data_reg[27:0];
            `JK_CH_WINDOW_LIMIT: window_limit_reg[c] <= w_data_reg[27:0];
            `JK_CH_DESC_BASE_LO: desc_base_reg[c][31:5] <= w_data_reg[31:5];
            `JK_CH_DESC_BASE_HI: desc_base_reg[c][39:32] <= w_data_reg[7:0];
            `JK_CH_DESC_SIZE:    desc_size_reg[c] <= w_data_reg[3:0];
            `JK_CH_OUT_BASE_LO:  out_base_reg[c][31:6] <= w_data_reg[31:6];
            `JK_CH_OUT_BASE_HI:  out_base_reg[c][39:32] <= w_data_reg[7:0];
            `JK_CH_OUT_SIZE:     out_size_reg[c] <= w_data_reg[4:0];
            default:             ;
          endcase
        end

        // Doorbells
        if (write_hit[c] && write_offset == `JK_CH_DESC_PRODUCER) begin
          desc_producer_reg[c] <= w_data_reg[15:0];
        end
        if (write_hit[c] && write_offset == `JK_CH_OUT_CONSUMER) begin
          out_consumer_reg[c] <= w_data_reg;
        end

        // Last reported frame
        if (stop_hit[c]) begin
          last_tag_reg[c]    <= stop_tag;
          last_status_reg[c] <= stop_status;
        end else if (visible_hit[c]) begin
          last_tag_reg[c]    <= visible_tag;
          last_status_reg[c] <= visible_status;
        end

        // High-word latch on a low-word read
        if (latch_valid_reg && latch_channel_onehot[c]) begin
          high_latch_reg[c] <= latch_high_reg + {31'd0, latch_carry_reg};
        end
      end
    end
  end

  // Preemption controls
  always @(posedge clk) begin
    if (!rst_n) begin
      preempt_reg   <= {NUM_CHANNELS{1'b0}};
      save_base_reg <= {(NUM_CHANNELS * GRANULE_W) {1'b0}};
    end else begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        // PREEMPT goes with the ENABLE written beside it. A rise on an
        // enabled channel waits for the save-area check.
        if (write_hit[c] && write_offset == `JK_CH_CONTROL && !check_start) begin
          preempt_reg[c] <= w_data_reg[`JK_CONTROL_PREEMPT];
        end else if (check_stage_reg[3] && check_channel_reg == c[`JK_CHANNEL_W-1:0] &&
                     check_ok_reg && !channel_stopped[c] && !stop_hit[c]) begin
          preempt_reg[c] <= check_preempt_reg;
        end else if (preempt_stage_reg[3] && check_channel_reg == c[`JK_CHANNEL_W-1:0] &&
                     check_save_ok_reg) begin
          preempt_reg[c] <= 1'b1;
        end

        if (config_taken[c] && write_offset == `JK_CH_SAVE_BASE) begin
          save_base_reg[c*GRANULE_W+:GRANULE_W] <= w_data_reg[GRANULE_W-1:0];
        end
      end
    end
  end

  // High-word capture
  reg [31:0] selected_high;
  reg        selected_carry;
  always @(*) begin
    selected_high  = 32'd0;
    selected_carry = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (read_channel_onehot[c]) begin
        selected_high  = counter_high_reg[read_offset[4:3]*NUM_CHANNELS+c];
        selected_carry = counter_carry_reg[read_offset[4:3]*NUM_CHANNELS+c];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      latch_valid_reg   <= 1'b0;
      latch_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      latch_high_reg    <= 32'd0;
      latch_carry_reg   <= 1'b0;
    end else begin
      latch_valid_reg <= read_counter_low;
      if (read_counter_low) begin
        latch_channel_reg <= read_channel;
        latch_high_reg    <= selected_high;
        latch_carry_reg   <= selected_carry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // The increments are registered first, so each 64-bit add starts at a flop
  reg [8:0] count_bins_reg[0:NUM_CHANNELS-1];
  reg [3:0] count_engines_reg[0:NUM_CHANNELS-1];
  reg [`JK_MAX_CHANNELS-1:0] retire_hit_reg;
  reg retire_failed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_hit_reg    <= {`JK_MAX_CHANNELS{1'b0}};
      retire_failed_reg <= 1'b0;
    end else begin
      retire_hit_reg    <= retire_hit;
      retire_failed_reg <= retire_failed;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        count_bins_reg[c]    <= 9'd0;
        count_engines_reg[c] <= 4'd0;
      end else begin
        count_bins_reg[c]    <= count_bins[c*9+:9];
        count_engines_reg[c] <= count_engines[c*4+:4];
      end
    end
  end

  reg [8:0] counter_increment[0:COUNTERS-1];
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      counter_increment[c] = {8'd0, retire_hit_reg[c]};
      counter_increment[NUM_CHANNELS+c] = {8'd0, retire_hit_reg[c] && retire_failed_reg};
      counter_increment[2*NUM_CHANNELS+c] = count_bins_reg[c];
      counter_increment[3*NUM_CHANNELS+c] = {5'd0, count_engines_reg[c]};
    end
  end

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < COUNTERS; k = k + 1) begin
      if (!rst_n) begin
        counter_low_reg[k]   <= 32'd0;
        counter_high_reg[k]  <= 32'd0;
        counter_carry_reg[k] <= 1'b0;
      end else begin
        {counter_carry_reg[k], counter_low_reg[k]} <= {1'b0, counter_low_reg[k]} +
            {24'd0, counter_increment[k]};
        counter_high_reg[k] <= counter_high_reg[k] + {31'd0, counter_carry_reg[k]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration check of an enable write or a PREEMPT request, three stages
  // ---------------------------------------------------------------------------

  // Configuration of the written channel
  reg [         27:0] selected_window_base;
  reg [         27:0] selected_window_limit;
  reg [         39:0] selected_desc_base;
  reg [          3:0] selected_desc_size;
  reg [         39:0] selected_out_base;
  reg [          4:0] selected_out_size;
  reg                 selected_enable;

  reg [GRANULE_W-1:0] selected_save_base;
  reg                 selected_preempt;
  always @(*) begin
    selected_window_base = 28'd0;
    selected_window_limit = 28'd0;
    selected_desc_base = 40'd0;
    selected_desc_size = 4'd0;
    selected_out_base = 40'd0;
    selected_out_size = 5'd0;
    selected_save_base = {GRANULE_W{1'b0}};
    selected_enable = 1'b0;
    selected_preempt = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (write_channel_onehot[c]) begin
        selected_window_base = window_base_reg[c];
        selected_window_limit = window_limit_reg[c];
        selected_desc_base = {desc_base_reg[c], 5'd0};
        selected_desc_size = desc_size_reg[c];
        selected_out_base = {out_base_reg[c], 6'd0};
        selected_out_size = out_size_reg[c];
        selected_save_base = save_base_reg[c*GRANULE_W+:GRANULE_W];
        selected_enable = enable_reg[c];
        selected_preempt = preempt_reg[c];
      end
    end
  end

  wire [40:0] desc_ring_bytes = 41'd1 << (check_desc_size_reg + 5'd5);
  wire [40:0] out_ring_bytes = 41'd1 << check_out_size_reg;

  assign enable_start = write_channel_page && write_offset == `JK_CH_CONTROL && w_data_reg[0] &&
      !selected_enable;
  assign preempt_start = write_channel_page && write_offset == `JK_CH_CONTROL &&
      w_data_reg[`JK_CONTROL_ENABLE] && w_data_reg[`JK_CONTROL_PREEMPT] && selected_enable &&
      !selected_preempt;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_stage_reg        <= 4'd0;
      preempt_stage_reg      <= 4'd0;
      check_bounds_late_reg  <= 1'b0;
      check_desc_low_reg     <= 21'd0;
      check_out_low_reg      <= 21'd0;
      check_desc_high_reg    <= 20'd0;
      check_out_high_reg     <= 20'd0;
      check_desc_step_reg    <= 21'd0;
      check_out_step_reg     <= 21'd0;
      check_window_late_reg  <= 41'd0;
      check_channel_reg      <= {`JK_CHANNEL_W{1'b0}};
      check_window_base_reg  <= 28'd0;
      check_window_limit_reg <= 28'd0;
      check_desc_base_reg    <= 40'd0;
      check_desc_size_reg    <= 4'd0;
      check_out_base_reg     <= 40'd0;
      check_out_size_reg     <= 5'd0;
      check_bounds_reg       <= 1'b0;
      check_desc_end_reg     <= 41'd0;
      check_out_end_reg      <= 41'd0;
      check_window_end_reg   <= 41'd0;
      check_preempt_reg      <= 1'b0;
      check_save_base_reg    <= {GRANULE_W{1'b0}};
      check_save_low_reg     <= 1'b0;
      check_save_end_reg     <= {(GRANULE_W + 1) {1'b0}};
      check_save_fits_reg    <= 1'b0;
      check_save_ok_reg      <= 1'b0;
      check_ok_reg           <= 1'b0;
    end else begin
      check_stage_reg   <= {check_stage_reg[2:0], enable_start};
      preempt_stage_reg <= {preempt_stage_reg[2:0], preempt_start};
      if (check_start) begin
        check_channel_reg      <= write_channel;
        check_window_base_reg  <= selected_window_base;
        check_window_limit_reg <= selected_window_limit;
        check_desc_base_reg    <= selected_desc_base;
        check_desc_size_reg    <= selected_desc_size;
        check_out_base_reg     <= selected_out_base;
        check_out_size_reg     <= selected_out_size;
        check_save_base_reg    <= selected_save_base;
        check_preempt_reg      <= w_data_reg[`JK_CONTROL_PREEMPT];
      end
      // Ring ends, in two halves of 20 bits with the carry between them
      check_desc_low_reg <= {1'b0, check_desc_base_reg[19:0]} + {1'b0, desc_ring_bytes[19:0]};
      check_out_low_reg <= {1'b0, check_out_base_reg[19:0]} + {1'b0, out_ring_bytes[19:0]};
      check_desc_high_reg <= check_desc_base_reg[39:20];
      check_out_high_reg <= check_out_base_reg[39:20];
      check_desc_step_reg <= desc_ring_bytes[40:20];
      check_out_step_reg <= out_ring_bytes[40:20];
      check_window_late_reg <= {{1'b0, check_window_limit_reg} + 29'd1, 12'd0};
      check_bounds_late_reg <= (check_window_base_reg <= check_window_limit_reg) &&
          (check_desc_base_reg >= {check_window_base_reg, 12'd0}) &&
          (check_out_base_reg >= {check_window_base_reg, 12'd0}) &&
          (check_out_size_reg >= OUT_SIZE_MIN);
      check_desc_end_reg <= {
        {1'b0, check_desc_high_reg} + check_desc_step_reg + {20'd0, check_desc_low_reg[20]},
        check_desc_low_reg[19:0]
      };
      check_out_end_reg <= {
        {1'b0, check_out_high_reg} + check_out_step_reg + {20'd0, check_out_low_reg[20]},
        check_out_low_reg[19:0]
      };
      check_window_end_reg <= check_window_late_reg;
      check_bounds_reg <= check_bounds_late_reg;
      // Save area, from its first granule to its last
      check_save_low_reg <= check_save_base_reg >= check_window_base_reg;
      check_save_end_reg <= {1'b0, check_save_base_reg} + SAVE_SPAN;
      check_save_fits_reg <= check_save_low_reg &&
          (check_save_end_reg <= {1'b0, check_window_limit_reg});
      check_save_ok_reg <= check_save_fits_reg;
      check_ok_reg <= check_bounds_reg && (check_desc_end_reg <= check_window_end_reg) &&
          (check_out_end_reg <= check_window_end_reg) &&
          (!check_preempt_reg || check_save_fits_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // Completed suspensions, 32 bits without a high word
  wire [NUM_CHANNELS*32-1:0] suspend_count;
  reg [NUM_CHANNELS-1:0] suspend_hit_reg;
  reg [31:0] suspends_reg[0:NUM_CHANNELS-1];
  always @(posedge clk) begin
    if (!rst_n) begin
      suspend_hit_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      suspend_hit_reg <= suspend_count_increment;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        suspends_reg[c] <= 32'd0;
      end else if (suspend_hit_reg[c]) begin
        suspends_reg[c] <= suspends_reg[c] + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  reg [31:0] global_read_data;
  always @(*) begin
    case ({
      read_address_reg[`JK_REG_ADDR_W-1:2], 2'b00
    })
      `JK_REG_ID:                global_read_data = `JK_REG_ID_VALUE;
      `JK_REG_VERSION:           global_read_data = `JK_REG_VERSION_VALUE;
      `JK_REG_PARAMS:            global_read_data = PARAMS_VALUE;
      `JK_REG_CONTROL:           global_read_data = {31'd0, run_reg};
      `JK_REG_IRQ_STATUS:        global_read_data = irq_status_reg;
      `JK_REG_IRQ_ENABLE:        global_read_data = irq_enable_reg;
      `JK_REG_WATCHDOG_LIMIT:    global_read_data = watchdog_limit_reg;
      `JK_REG_ENGINE_BUSY:       global_read_data = {{(32 - NUM_ENGINES) {1'b0}}, engine_busy};
      `JK_REG_PREEMPT_THRESHOLD: global_read_data = preempt_threshold_reg;
      default:                   global_read_data = 32'd0;
    endcase
  end

  // Each channel's word is formed apart, zero unless its channel is read,
  // and the words are ORed, so that the channels make a flat select rather
  // than a chain of priorities. The select register is one-hot.
  reg [31:0] channel_read_data;
  reg [31:0] selected_read_data;
  always @(*) begin
    selected_read_data = 32'd0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      channel_read_data = 32'd0;
      if (read_channel_onehot[c]) begin
        case ({
          read_offset_copies_reg[5*(c/4)+:5], 2'b00
        })
          `JK_CH_CONTROL: begin
            channel_read_data[`JK_CONTROL_ENABLE]  = enable_reg[c];
            channel_read_data[`JK_CONTROL_PREEMPT] = preempt_reg[c];
          end
          `JK_CH_STATUS:
          channel_read_data = {
            21'd0,
            status_flags_reg[c],
            4'd0,
            channel_stopped[c],
            !enable_reg[c] && !channel_busy[c],
            channel_busy[c],
            enable_reg[c]
          };
          `JK_CH_WEIGHT: channel_read_data = {{(32 - `JK_WEIGHT_W) {1'b0}}, weight_reg[c]};
          `JK_CH_BIN_CAP: channel_read_data = {{(32 - `JK_BIN_CAP_W) {1'b0}}, bin_cap_reg[c]};
          `JK_CH_WINDOW_BASE: channel_read_data = {4'd0, window_base_reg[c]};
          `JK_CH_WINDOW_LIMIT: channel_read_data = {4'd0, window_limit_reg[c]};
          `JK_CH_DESC_BASE_LO: channel_read_data = {desc_base_reg[c][31:5], 5'd0};
          `JK_CH_DESC_BASE_HI: channel_read_data = {24'd0, desc_base_reg[c][39:32]};
          `JK_CH_DESC_SIZE: channel_read_data = {28'd0, desc_size_reg[c]};
          `JK_CH_DESC_PRODUCER: channel_read_data = {16'd0, desc_producer_reg[c]};
          `JK_CH_DESC_CONSUMER: channel_read_data = {16'd0, desc_consumer[c*16+:16]};
          `JK_CH_OUT_BASE_LO: channel_read_data = {out_base_reg[c][31:6], 6'd0};
          `JK_CH_OUT_BASE_HI: channel_read_data = {24'd0, out_base_reg[c][39:32]};
          `JK_CH_OUT_SIZE: channel_read_data = {27'd0, out_size_reg[c]};
          `JK_CH_OUT_CONSUMER: channel_read_data = out_consumer_reg[c];
          `JK_CH_OUT_PRODUCER: channel_read_data = out_producer[c*32+:32];
          `JK_CH_FRAMES_LO: channel_read_data = counter_low_reg[c];
          `JK_CH_FAILED_LO: channel_read_data = counter_low_reg[NUM_CHANNELS+c];
          `JK_CH_BINS_LO: channel_read_data = counter_low_reg[2*NUM_CHANNELS+c];
          `JK_CH_CYCLES_LO: channel_read_data = counter_low_reg[3*NUM_CHANNELS+c];
          `JK_CH_FRAMES_HI, `JK_CH_FAILED_HI, `JK_CH_BINS_HI, `JK_CH_CYCLES_HI:
          channel_read_data = high_latch_reg[c];
          `JK_CH_LAST_TAG: channel_read_data = last_tag_reg[c];
          `JK_CH_LAST_STATUS: channel_read_data = last_status_reg[c];
          `JK_CH_SAVE_BASE:
          channel_read_data = {{(32 - GRANULE_W) {1'b0}}, save_base_reg[c*GRANULE_W+:GRANULE_W]};
          `JK_CH_SUSPENDS: channel_read_data = suspend_count[c*32+:32];
          default: channel_read_data = 32'd0;
        endcase
      end
      selected_read_data = selected_read_data | channel_read_data;
    end
    channel_read_data = selected_read_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      read_address_reg <= {`JK_REG_ADDR_W{1'b0}};
      rvalid_reg       <= 1'b0;
      rdata_reg        <= 32'd0;
      rresp_reg        <= RESPONSE_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        read_pending_reg <= 1'b1;
        read_address_reg <= s_axil_araddr;
      end
      if (read_fire) begin
        read_pending_reg <= 1'b0;
        rvalid_reg       <= 1'b1;
        rresp_reg        <= read_mapped ? RESPONSE_OKAY : RESPONSE_SLVERR;
        if (!read_mapped) begin
          rdata_reg <= 32'd0;
        end else if (read_channel_page) begin
          rdata_reg <= channel_read_data;
        end else begin
          rdata_reg <= global_read_data;
        end
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs to the scheduler and the memory units
  // ---------------------------------------------------------------------------
  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_channel_out
      assign channel_enable[h] = enable_reg[h];
      assign weight[h*`JK_WEIGHT_W+:`JK_WEIGHT_W] = weight_reg[h];
      assign bin_cap[h*`JK_BIN_CAP_W+:`JK_BIN_CAP_W] = bin_cap_reg[h];
      assign desc_base[h*40+:40] = {desc_base_reg[h], 5'd0};
      assign desc_size_log2[h*4+:4] = desc_size_reg[h];
      assign desc_producer[h*16+:16] = desc_producer_reg[h];
      assign out_consumer[h*32+:32] = out_consumer_reg[h];
      assign desc_consumer_write[h] = config_taken[h] && write_offset == `JK_CH_DESC_CONSUMER;
      assign out_producer_write[h] = config_taken[h] && write_offset == `JK_CH_OUT_PRODUCER;
      assign window_base[h*28+:28] = window_base_reg[h];
      assign window_limit[h*28+:28] = window_limit_reg[h];
      assign ring_base[h*40+:40] = {out_base_reg[h], 6'd0};
      assign ring_size_log2[h*5+:5] = out_size_reg[h];
      assign channel_preempt[h] = preempt_reg[h];
      assign save_base[h*28+:28] = save_base_reg[h*GRANULE_W+:GRANULE_W];
      assign suspend_count[h*32+:32] = suspends_reg[h];
    end
    for (h = NUM_CHANNELS; h < `JK_MAX_CHANNELS; h = h + 1) begin : gen_channel_absent
      assign save_base[h*28+:28] = 28'd0;
      assign window_base[h*28+:28] = 28'd0;
      assign window_limit[h*28+:28] = 28'd0;
      assign ring_base[h*40+:40] = 40'd0;
      assign ring_size_log2[h*5+:5] = 5'd0;
    end
  endgenerate

  assign config_write_value = w_data_reg;
  assign preempt_threshold  = preempt_threshold_reg;

  // Unused inputs of the AXI4-Lite port
  wire unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_wstrb};

endmodule

// =============================================================================
// jk_cabac.v
// Multi-channel entropy decoding subsystem, top level
// =============================================================================

`include "jk_defs.vh"

module jk_cabac #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter MAX_WIDTH    = 8192
) (
    input wire clk,
    input wire rst_n,

    // Register port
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

    // Memory port
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [    `JK_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `JK_ADDR_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [    `JK_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `JK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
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
    input  wire [                 1:0] m_axi_bresp,

    output wire irq
);

  localparam LANES = NUM_ENGINES + 1;
  localparam PARTITIONS = `JK_PARTITIONS;
  // Stream read requests of one engine
  localparam STREAM_ADDRESS_W = PARTITIONS * `JK_ADDR_W;
  localparam STREAM_CHANNEL_W = PARTITIONS * `JK_CHANNEL_W;

  // ---------------------------------------------------------------------------
  // Registers to scheduler and memory units
  // ---------------------------------------------------------------------------
  wire                                             run;
  wire [                         NUM_CHANNELS-1:0] channel_enable;
  wire [                                     31:0] watchdog_limit;
  wire [            NUM_CHANNELS*`JK_WEIGHT_W-1:0] weight;
  wire [           NUM_CHANNELS*`JK_BIN_CAP_W-1:0] bin_cap;
  wire [              NUM_CHANNELS*`JK_ADDR_W-1:0] desc_base;
  wire [                       NUM_CHANNELS*4-1:0] desc_size_log2;
  wire [        NUM_CHANNELS*`JK_RING_INDEX_W-1:0] desc_producer;
  wire [     NUM_CHANNELS*`JK_RING_POSITION_W-1:0] out_consumer;
  wire [                         NUM_CHANNELS-1:0] desc_consumer_write;
  wire [                         NUM_CHANNELS-1:0] out_producer_write;
  wire [                                     31:0] config_write_value;
  wire [                  `JK_MAX_CHANNELS*28-1:0] window_base;
  wire [                  `JK_MAX_CHANNELS*28-1:0] window_limit;
  wire [          `JK_MAX_CHANNELS*`JK_ADDR_W-1:0] ring_base;
  wire [`JK_MAX_CHANNELS*`JK_RING_SIZE_LOG2_W-1:0] ring_size_log2;

  wire [        NUM_CHANNELS*`JK_RING_INDEX_W-1:0] desc_consumer;
  wire [     NUM_CHANNELS*`JK_RING_POSITION_W-1:0] out_producer;
  wire [                         NUM_CHANNELS-1:0] channel_busy;
  wire [                         NUM_CHANNELS-1:0] channel_stopped;
  wire [                          NUM_ENGINES-1:0] engine_busy;
  wire                                             retire_valid;
  wire [                        `JK_CHANNEL_W-1:0] retire_channel;
  wire                                             retire_failed;
  wire                                             visible_valid;
  wire [                        `JK_CHANNEL_W-1:0] visible_channel;
  wire [                       `JK_DESC_TAG_W-1:0] visible_tag;
  wire [                                     31:0] visible_status;
  wire                                             stop_valid;
  wire [                        `JK_CHANNEL_W-1:0] stop_channel;
  wire [                       `JK_DESC_TAG_W-1:0] stop_tag;
  wire [                                     31:0] stop_status;
  wire [                       NUM_CHANNELS*9-1:0] count_bins;
  wire [                       NUM_CHANNELS*4-1:0] count_engines;
  wire [                         NUM_CHANNELS-1:0] channel_preempt;
  wire [                  `JK_MAX_CHANNELS*28-1:0] save_base;
  wire [                                     31:0] preempt_threshold;
  wire [                         NUM_CHANNELS-1:0] suspend_count_increment;

  // ---------------------------------------------------------------------------
  // Scheduler to engines, gang routes and record writer
  // ---------------------------------------------------------------------------
  wire [                          NUM_ENGINES-1:0] start_valid;
  wire [            NUM_ENGINES*`JK_CHANNEL_W-1:0] start_channel;
  wire [               NUM_ENGINES*`JK_ADDR_W-1:0] start_frame_address;
  wire [        NUM_ENGINES*`JK_DESC_LENGTH_W-1:0] start_frame_length;
  wire [                        NUM_ENGINES*2-1:0] start_slices_log2;
  wire [             NUM_ENGINES*`JK_ENGINE_W-1:0] start_slice_index;
  wire [                NUM_ENGINES*`JK_ROW_W-1:0] start_rows;
  wire [            NUM_ENGINES*`JK_BIN_CAP_W-1:0] start_bin_cap;
  wire [       NUM_ENGINES*`JK_REGION_BYTES_W-1:0] start_region_bytes;
  wire [                          NUM_ENGINES-1:0] start_first;
  wire [              NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask;
  wire [             NUM_ENGINES*`JK_ENGINE_W-1:0] start_gang_base;
  wire [                       NUM_ENGINES*32-1:0] start_watchdog_limit;
  wire [                          NUM_ENGINES-1:0] frame_abort;
  wire [                          NUM_ENGINES-1:0] frame_stop_valid;
  wire [                NUM_ENGINES*`JK_ROW_W-1:0] frame_stop_row;
  wire [             NUM_ENGINES*`JK_COLUMN_W-1:0] frame_stop_column;
  wire [          NUM_ENGINES*`JK_PARTITION_W-1:0] frame_stop_rank;
  wire [                          NUM_ENGINES-1:0] header_error;
  wire [                          NUM_ENGINES-1:0] error_valid;
  wire [             NUM_ENGINES*`JK_STATUS_W-1:0] error_status;
  wire [                NUM_ENGINES*`JK_ROW_W-1:0] error_row;
  wire [             NUM_ENGINES*`JK_COLUMN_W-1:0] error_column;
  wire [          NUM_ENGINES*`JK_PARTITION_W-1:0] error_rank;
  wire [                          NUM_ENGINES-1:0] slice_done;
  wire [       NUM_ENGINES*`JK_REGION_BYTES_W-1:0] committed_bytes;
  wire [          NUM_ENGINES*`JK_CTU_COUNT_W-1:0] committed_ctus;
  wire [                        NUM_ENGINES*6-1:0] bins_decoded;
  wire [                          NUM_ENGINES-1:0] engine_owned;
  wire [             NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base;
  wire [                        NUM_ENGINES*2-1:0] engine_gang_size_log2;

  wire [                          NUM_ENGINES-1:0] region_valid;
  wire [            NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel;
  wire [      NUM_ENGINES*`JK_RING_POSITION_W-1:0] region_offset;
  wire [       NUM_ENGINES*`JK_REGION_BYTES_W-1:0] region_bytes;
  wire [                          NUM_ENGINES-1:0] lane_done;
  wire [                          NUM_ENGINES-1:0] lane_failed;
  wire                                             completion_valid;
  wire                                             completion_ready;
  wire [                        `JK_CHANNEL_W-1:0] completion_channel;
  wire [                  `JK_RING_POSITION_W-1:0] completion_offset;
  wire [               `JK_COMPLETION_BYTES*8-1:0] completion_data;
  wire                                             completion_done;
  wire                                             completion_failed;

  // ---------------------------------------------------------------------------
  // Memory requests and returns
  // ---------------------------------------------------------------------------
  wire                                             descriptor_read_valid;
  wire                                             descriptor_read_ready;
  wire [                           `JK_ADDR_W-1:0] descriptor_read_address;
  wire                                             descriptor_read_beats;
  wire [                        `JK_CHANNEL_W-1:0] descriptor_read_channel;

  wire [                          NUM_ENGINES-1:0] header_read_valid;
  wire [                          NUM_ENGINES-1:0] header_read_ready;
  wire [               NUM_ENGINES*`JK_ADDR_W-1:0] header_read_address;
  wire [                          NUM_ENGINES-1:0] header_read_beats;
  wire [            NUM_ENGINES*`JK_CHANNEL_W-1:0] header_read_channel;
  wire [                          NUM_ENGINES-1:0] context_read_valid;
  wire [                          NUM_ENGINES-1:0] context_read_ready;
  wire [               NUM_ENGINES*`JK_ADDR_W-1:0] context_read_address;
  wire [                          NUM_ENGINES-1:0] context_read_beats;
  wire [            NUM_ENGINES*`JK_CHANNEL_W-1:0] context_read_channel;
  wire [              NUM_ENGINES*NUM_ENGINES-1:0] context_read_mask;
  wire [                          NUM_ENGINES-1:0] image_request;
  wire [                          NUM_ENGINES-1:0] image_grant;
  wire [                          NUM_ENGINES-1:0] image_mask;
  wire [                      `JK_IMAGE_LANES-1:0] image_write_enable;
  wire [       PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] image_write_index;
  wire [                   `JK_IMAGE_FIELDS_W-1:0] image_write_fields;
  wire                                             image_written;
  wire [               PARTITIONS*NUM_ENGINES-1:0] stream_read_valid;
  wire [               PARTITIONS*NUM_ENGINES-1:0] stream_read_ready;
  wire [    PARTITIONS*NUM_ENGINES*`JK_ADDR_W-1:0] stream_read_address;
  wire [               PARTITIONS*NUM_ENGINES-1:0] stream_read_beats;
  wire [ PARTITIONS*NUM_ENGINES*`JK_CHANNEL_W-1:0] stream_read_channel;

  wire                                             return_valid;
  wire [                      `JK_READ_KIND_W-1:0] return_kind;
  wire [                          NUM_ENGINES-1:0] return_engine_mask;
  wire [                       `JK_AXI_DATA_W-1:0] return_data;
  wire                                             return_poison;
  wire                                             return_poison_window;
  wire [                          NUM_ENGINES-1:0] engine_reads_idle;

  // Record lanes and write lanes
  wire [                          NUM_ENGINES-1:0] lane_valid;
  wire [                          NUM_ENGINES-1:0] lane_ready;
  wire [             NUM_ENGINES*`JK_RECORD_W-1:0] lane_data;
  wire [                          NUM_ENGINES-1:0] lane_end;
  wire [                                LANES-1:0] write_valid;
  wire [                                LANES-1:0] write_ready;
  wire [                     LANES*`JK_ADDR_W-1:0] write_address;
  wire [                   LANES*`JK_RECORD_W-1:0] write_data;
  wire [                  LANES*`JK_CHANNEL_W-1:0] write_channel;
  wire [                                LANES-1:0] write_flush;
  wire [                                LANES-1:0] write_lane_idle;
  wire [                                LANES-1:0] write_lane_failed;
  wire [                                LANES-1:0] write_lane_clear;
  wire                                             completion_answer_valid;
  wire                                             completion_answer_error;

  // Neighbor properties: engine outputs into the crossbar and back
  wire [                          NUM_ENGINES-1:0] neighbor_out_valid;
  wire [                          NUM_ENGINES-1:0] neighbor_out_ready;
  wire [             NUM_ENGINES*`JK_RECORD_W-1:0] neighbor_out_data;
  wire [             NUM_ENGINES*`JK_COLUMN_W-1:0] neighbor_out_column;
  wire [                          NUM_ENGINES-1:0] neighbor_out_row_end;
  wire [                          NUM_ENGINES-1:0] neighbor_in_valid;
  wire [                          NUM_ENGINES-1:0] neighbor_in_ready;
  wire [             NUM_ENGINES*`JK_RECORD_W-1:0] neighbor_in_data;
  wire [             NUM_ENGINES*`JK_COLUMN_W-1:0] neighbor_in_column;
  wire [                          NUM_ENGINES-1:0] neighbor_in_row_end;
  wire [                          NUM_ENGINES-1:0] neighbor_in_to_line_buffer;

  // Progress of each engine, and of its gang
  wire [                          NUM_ENGINES-1:0] engine_progress;
  wire [                          NUM_ENGINES-1:0] gang_progress;

  // Preemption between the scheduler, the engines and the record writer
  wire [                          NUM_ENGINES-1:0] engine_start_resume;
  wire [               NUM_ENGINES*`JK_ADDR_W-1:0] engine_start_save_address;
  wire [                          NUM_ENGINES-1:0] engine_suspend_request;
  wire [                          NUM_ENGINES-1:0] engine_suspend_group_valid;
  wire [                        NUM_ENGINES*8-1:0] engine_suspend_group;
  wire [                          NUM_ENGINES-1:0] engine_suspend_ready;
  wire [                       NUM_ENGINES*35-1:0] engine_remaining_bits;
  wire [                          NUM_ENGINES-1:0] engine_suspend_answer_valid;
  wire [                          NUM_ENGINES-1:0] engine_suspend_answer_take;
  wire [                        NUM_ENGINES*8-1:0] engine_suspend_answer_group;
  wire [                          NUM_ENGINES-1:0] engine_suspend_done;
  wire [                          NUM_ENGINES-1:0] engine_lane_save;
  wire [           NUM_ENGINES*(`JK_ADDR_W-3)-1:0] engine_lane_address;
  wire [                          NUM_ENGINES-1:0] engine_lane_seek;

  // Engine statistics kept for a later counter
  wire [                          NUM_ENGINES-1:0] header_done;
  wire [                          NUM_ENGINES-1:0] engine_active;
  wire [                       NUM_ENGINES*15-1:0] partition_bins;

  // ---------------------------------------------------------------------------
  // Reset distribution
  // ---------------------------------------------------------------------------
  // rst_n is sampled once and reaches each unit through a copy of its own, so
  // no reset net spans the block. Every copy loads the sampled value on the
  // same edge, so the units enter and leave reset together, two edges after
  // rst_n. The copies are equal by design and must not be joined.
  reg                                              rst_n_sample_reg;

  (* dont_touch = "true" *)
  reg                                              rst_n_registers_reg;
  (* dont_touch = "true" *)
  reg                                              rst_n_scheduler_reg;
  (* dont_touch = "true" *)
  reg                                              rst_n_gang_reg;
  (* dont_touch = "true" *)
  reg                                              rst_n_memory_reg;
  (* dont_touch = "true" *)
  reg                                              rst_n_record_reg;
  (* dont_touch = "true" *)
  reg                                              rst_n_staging_reg;
  (* dont_touch = "true" *)
  reg  [                          NUM_ENGINES-1:0] rst_n_engine_reg;

  always @(posedge clk) begin
    rst_n_sample_reg    <= rst_n;
    rst_n_registers_reg <= rst_n_sample_reg;
    rst_n_scheduler_reg <= rst_n_sample_reg;
    rst_n_gang_reg      <= rst_n_sample_reg;
    rst_n_memory_reg    <= rst_n_sample_reg;
    rst_n_record_reg    <= rst_n_sample_reg;
    rst_n_staging_reg   <= rst_n_sample_reg;
    rst_n_engine_reg    <= {NUM_ENGINES{rst_n_sample_reg}};
  end

  // ---------------------------------------------------------------------------
  // Port gates
  // ---------------------------------------------------------------------------
  // A port closes in the cycle after rst_n is first sampled low, before its
  // unit's copy follows, and opens once that unit has left reset. Both sides
  // of every handshake are gated, so the unit sees exactly the transfers
  // that the bus sees.
  wire register_port_open = rst_n_sample_reg && rst_n_registers_reg;
  wire memory_port_open = rst_n_sample_reg && rst_n_memory_reg;

  wire registers_awvalid = s_axil_awvalid && register_port_open;
  wire registers_awready;
  wire registers_wvalid = s_axil_wvalid && register_port_open;
  wire registers_wready;
  wire registers_bvalid;
  wire registers_bready = s_axil_bready && register_port_open;
  wire registers_arvalid = s_axil_arvalid && register_port_open;
  wire registers_arready;
  wire registers_rvalid;
  wire registers_rready = s_axil_rready && register_port_open;

  assign s_axil_awready = registers_awready && register_port_open;
  assign s_axil_wready  = registers_wready && register_port_open;
  assign s_axil_bvalid  = registers_bvalid && register_port_open;
  assign s_axil_arready = registers_arready && register_port_open;
  assign s_axil_rvalid  = registers_rvalid && register_port_open;

  wire memory_arvalid;
  wire memory_arready = m_axi_arready && memory_port_open;
  wire memory_rvalid = m_axi_rvalid && memory_port_open;
  wire memory_rready;
  wire memory_awvalid;
  wire memory_awready = m_axi_awready && memory_port_open;
  wire memory_wvalid;
  wire memory_wready = m_axi_wready && memory_port_open;
  wire memory_bvalid = m_axi_bvalid && memory_port_open;
  wire memory_bready;

  assign m_axi_arvalid = memory_arvalid && memory_port_open;
  assign m_axi_rready  = memory_rready && memory_port_open;
  assign m_axi_awvalid = memory_awvalid && memory_port_open;
  assign m_axi_wvalid  = memory_wvalid && memory_port_open;
  assign m_axi_bready  = memory_bready && memory_port_open;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  jk_regs #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_WIDTH   (MAX_WIDTH)
  ) regs (
      .clk                    (clk),
      .rst_n                  (rst_n_registers_reg),
      .s_axil_awvalid         (registers_awvalid),
      .s_axil_awready         (registers_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_wvalid          (registers_wvalid),
      .s_axil_wready          (registers_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (registers_bvalid),
      .s_axil_bready          (registers_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (registers_arvalid),
      .s_axil_arready         (registers_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_rvalid          (registers_rvalid),
      .s_axil_rready          (registers_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .irq                    (irq),
      .run                    (run),
      .channel_enable         (channel_enable),
      .watchdog_limit         (watchdog_limit),
      .weight                 (weight),
      .bin_cap                (bin_cap),
      .desc_base              (desc_base),
      .desc_size_log2         (desc_size_log2),
      .desc_producer          (desc_producer),
      .out_consumer           (out_consumer),
      .desc_consumer_write    (desc_consumer_write),
      .out_producer_write     (out_producer_write),
      .config_write_value     (config_write_value),
      .window_base            (window_base),
      .window_limit           (window_limit),
      .ring_base              (ring_base),
      .ring_size_log2         (ring_size_log2),
      .channel_preempt        (channel_preempt),
      .save_base              (save_base),
      .preempt_threshold      (preempt_threshold),
      .desc_consumer          (desc_consumer),
      .out_producer           (out_producer),
      .channel_busy           (channel_busy),
      .channel_stopped        (channel_stopped),
      .engine_busy            (engine_busy),
      .retire_valid           (retire_valid),
      .retire_channel         (retire_channel),
      .retire_failed          (retire_failed),
      .visible_valid          (visible_valid),
      .visible_channel        (visible_channel),
      .visible_tag            (visible_tag),
      .visible_status         (visible_status),
      .stop_valid             (stop_valid),
      .stop_channel           (stop_channel),
      .stop_tag               (stop_tag),
      .stop_status            (stop_status),
      .count_bins             (count_bins),
      .count_engines          (count_engines),
      .suspend_count_increment(suspend_count_increment)
  );

  jk_sched #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) sched (
      .clk                    (clk),
      .rst_n                  (rst_n_scheduler_reg),
      .run                    (run),
      .channel_enable         (channel_enable),
      .watchdog_limit         (watchdog_limit),
      .weight                 (weight),
      .bin_cap                (bin_cap),
      .desc_base              (desc_base),
      .desc_size_log2         (desc_size_log2),
      .desc_producer          (desc_producer),
      .out_consumer           (out_consumer),
      .desc_consumer_write    (desc_consumer_write),
      .out_producer_write     (out_producer_write),
      .config_write_value     (config_write_value),
      .window_base            (window_base),
      .window_limit           (window_limit),
      .ring_size_log2         (ring_size_log2),
      .desc_consumer          (desc_consumer),
      .out_producer           (out_producer),
      .channel_busy           (channel_busy),
      .channel_stopped        (channel_stopped),
      .engine_busy            (engine_busy),
      .retire_valid           (retire_valid),
      .retire_channel         (retire_channel),
      .retire_failed          (retire_failed),
      .visible_valid          (visible_valid),
      .visible_channel        (visible_channel),
      .visible_tag            (visible_tag),
      .visible_status         (visible_status),
      .stop_valid             (stop_valid),
      .stop_channel           (stop_channel),
      .stop_tag               (stop_tag),
      .stop_status            (stop_status),
      .count_bins             (count_bins),
      .count_engines          (count_engines),
      .channel_preempt        (channel_preempt),
      .save_base              (save_base),
      .preempt_threshold      (preempt_threshold),
      .suspend_count_increment(suspend_count_increment),
      .head_valid             (),
      .head_channel           (),
      .head_slices_log2       (),
      .reserve_valid          (),
      .reserve_channel        (),
      .reserve_engines        (),
      .desc_take_valid        (),
      .desc_take_channel      (),
      .m_read_valid           (descriptor_read_valid),
      .m_read_ready           (descriptor_read_ready),
      .m_read_address         (descriptor_read_address),
      .m_read_beats           (descriptor_read_beats),
      .m_read_channel         (descriptor_read_channel),
      .return_valid           (return_valid),
      .return_kind            (return_kind),
      .return_data            (return_data),
      .return_poison          (return_poison),
      .engine_reads_idle      (engine_reads_idle),
      .start_valid            (start_valid),
      .start_channel          (start_channel),
      .start_frame_address    (start_frame_address),
      .start_frame_length     (start_frame_length),
      .start_slices_log2      (start_slices_log2),
      .start_slice_index      (start_slice_index),
      .start_rows             (start_rows),
      .start_bin_cap          (start_bin_cap),
      .start_region_bytes     (start_region_bytes),
      .start_first            (start_first),
      .start_resume           (engine_start_resume),
      .start_save_address     (engine_start_save_address),
      .start_gang_mask        (start_gang_mask),
      .start_gang_base        (start_gang_base),
      .start_watchdog_limit   (start_watchdog_limit),
      .frame_abort            (frame_abort),
      .frame_stop_valid       (frame_stop_valid),
      .frame_stop_row         (frame_stop_row),
      .frame_stop_column      (frame_stop_column),
      .frame_stop_rank        (frame_stop_rank),
      .header_error           (header_error),
      .error_valid            (error_valid),
      .error_status           (error_status),
      .error_row              (error_row),
      .error_column           (error_column),
      .error_rank             (error_rank),
      .slice_done             (slice_done),
      .committed_bytes        (committed_bytes),
      .committed_ctus         (committed_ctus),
      .bins_decoded           (bins_decoded),
      .suspend_request        (engine_suspend_request),
      .suspend_group_valid    (engine_suspend_group_valid),
      .suspend_group          (engine_suspend_group),
      .suspend_ready          (engine_suspend_ready),
      .remaining_bits         (engine_remaining_bits),
      .suspend_answer_valid   (engine_suspend_answer_valid),
      .suspend_answer_take    (engine_suspend_answer_take),
      .suspend_answer_group   (engine_suspend_answer_group),
      .suspend_done           (engine_suspend_done),
      .engine_owned           (engine_owned),
      .engine_gang_base       (engine_gang_base),
      .engine_gang_size_log2  (engine_gang_size_log2),
      .region_valid           (region_valid),
      .region_channel         (region_channel),
      .region_offset          (region_offset),
      .region_bytes           (region_bytes),
      .lane_done              (lane_done),
      .lane_failed            (lane_failed),
      .completion_valid       (completion_valid),
      .completion_ready       (completion_ready),
      .completion_channel     (completion_channel),
      .completion_offset      (completion_offset),
      .completion_data        (completion_data),
      .completion_done        (completion_done),
      .completion_failed      (completion_failed)
  );

  jk_gang #(
      .NUM_ENGINES(NUM_ENGINES)
  ) gang (
      .clk                      (clk),
      .rst_n                    (rst_n_gang_reg),
      .engine_owned             (engine_owned),
      .engine_gang_base         (engine_gang_base),
      .engine_gang_size_log2    (engine_gang_size_log2),
      .s_neighbor_valid         (neighbor_out_valid),
      .s_neighbor_ready         (neighbor_out_ready),
      .s_neighbor_data          (neighbor_out_data),
      .s_neighbor_column        (neighbor_out_column),
      .s_neighbor_row_end       (neighbor_out_row_end),
      .m_neighbor_valid         (neighbor_in_valid),
      .m_neighbor_ready         (neighbor_in_ready),
      .m_neighbor_data          (neighbor_in_data),
      .m_neighbor_column        (neighbor_in_column),
      .m_neighbor_row_end       (neighbor_in_row_end),
      .m_neighbor_to_line_buffer(neighbor_in_to_line_buffer),
      .engine_progress          (engine_progress),
      .gang_progress            (gang_progress)
  );

  jk_memif #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) memif (
      .clk                    (clk),
      .rst_n                  (rst_n_memory_reg),
      .descriptor_read_valid  (descriptor_read_valid),
      .descriptor_read_ready  (descriptor_read_ready),
      .descriptor_read_address(descriptor_read_address),
      .descriptor_read_beats  (descriptor_read_beats),
      .descriptor_read_channel(descriptor_read_channel),
      .header_read_valid      (header_read_valid),
      .header_read_ready      (header_read_ready),
      .header_read_address    (header_read_address),
      .header_read_beats      (header_read_beats),
      .header_read_channel    (header_read_channel),
      .context_read_valid     (context_read_valid),
      .context_read_ready     (context_read_ready),
      .context_read_address   (context_read_address),
      .context_read_beats     (context_read_beats),
      .context_read_channel   (context_read_channel),
      .context_read_mask      (context_read_mask),
      .stream_read_valid      (stream_read_valid),
      .stream_read_ready      (stream_read_ready),
      .stream_read_address    (stream_read_address),
      .stream_read_beats      (stream_read_beats),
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
      .lane_idle              (write_lane_idle),
      .lane_failed            (write_lane_failed),
      .lane_clear             (write_lane_clear),
      .completion_answer_valid(completion_answer_valid),
      .completion_answer_error(completion_answer_error),
      .window_base            (window_base),
      .window_limit           (window_limit),
      .m_axi_arvalid          (memory_arvalid),
      .m_axi_arready          (memory_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_rvalid           (memory_rvalid),
      .m_axi_rready           (memory_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_awvalid          (memory_awvalid),
      .m_axi_awready          (memory_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (memory_wvalid),
      .m_axi_wready           (memory_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (memory_bvalid),
      .m_axi_bready           (memory_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp)
  );

  jk_rec #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) rec (
      .clk               (clk),
      .rst_n             (rst_n_record_reg),
      .region_valid      (region_valid),
      .region_channel    (region_channel),
      .region_offset     (region_offset),
      .region_bytes      (region_bytes),
      .ring_base         (ring_base),
      .ring_size_log2    (ring_size_log2),
      .s_lane_valid      (lane_valid),
      .s_lane_ready      (lane_ready),
      .s_lane_data       (lane_data),
      .s_lane_end        (lane_end),
      .s_lane_save       (engine_lane_save),
      .s_lane_address    (engine_lane_address),
      .s_lane_seek       (engine_lane_seek),
      .lane_done         (lane_done),
      .lane_failed       (lane_failed),
      .completion_valid  (completion_valid),
      .completion_ready  (completion_ready),
      .completion_channel(completion_channel),
      .completion_offset (completion_offset),
      .completion_data   (completion_data),
      .completion_done   (completion_done),
      .completion_failed (completion_failed),
      .m_write_valid     (write_valid),
      .m_write_ready     (write_ready),
      .m_write_address   (write_address),
      .m_write_data      (write_data),
      .m_write_channel   (write_channel),
      .m_write_flush     (write_flush),
      .write_lane_idle   (write_lane_idle),
      .write_lane_failed (write_lane_failed),
      .write_lane_clear  (write_lane_clear),
      .line_answer_valid (completion_answer_valid),
      .line_answer_error (completion_answer_error)
  );

  // ---------------------------------------------------------------------------
  // Context image staging, one for every engine
  // ---------------------------------------------------------------------------
  jk_ctx_stage #(
      .NUM_ENGINES(NUM_ENGINES)
  ) ctx_stage (
      .clk               (clk),
      .rst_n             (rst_n_staging_reg),
      .load_request      (image_request),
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

  // ---------------------------------------------------------------------------
  // Slice engines
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_engine
      jk_se #(
          .NUM_ENGINES(NUM_ENGINES),
          .MAX_WIDTH  (MAX_WIDTH)
      ) engine (
          .clk                      (clk),
          .rst_n                    (rst_n_engine_reg[e]),
          .start_valid              (start_valid[e]),
          .start_channel            (start_channel[e*`JK_CHANNEL_W+:`JK_CHANNEL_W]),
          .start_frame_address      (start_frame_address[e*`JK_ADDR_W+:`JK_ADDR_W]),
          .start_frame_length       (start_frame_length[e*`JK_DESC_LENGTH_W+:`JK_DESC_LENGTH_W]),
          .start_slices_log2        (start_slices_log2[e*2+:2]),
          .start_slice_index        (start_slice_index[e*`JK_ENGINE_W+:`JK_ENGINE_W]),
          .start_rows               (start_rows[e*`JK_ROW_W+:`JK_ROW_W]),
          .start_bin_cap            (start_bin_cap[e*`JK_BIN_CAP_W+:`JK_BIN_CAP_W]),
          .start_region_bytes       (start_region_bytes[e*`JK_REGION_BYTES_W+:`JK_REGION_BYTES_W]),
          .start_first              (start_first[e]),
          .start_gang_mask          (start_gang_mask[e*NUM_ENGINES+:NUM_ENGINES]),
          .start_gang_base          (start_gang_base[e*`JK_ENGINE_W+:`JK_ENGINE_W]),
          .watchdog_limit           (start_watchdog_limit[e*32+:32]),
          .start_resume             (engine_start_resume[e]),
          .start_save_address       (engine_start_save_address[e*`JK_ADDR_W+:`JK_ADDR_W]),
          .abort                    (frame_abort[e]),
          .header_done              (header_done[e]),
          .header_error             (header_error[e]),
          .error_valid              (error_valid[e]),
          .error_status             (error_status[e*`JK_STATUS_W+:`JK_STATUS_W]),
          .error_row                (error_row[e*`JK_ROW_W+:`JK_ROW_W]),
          .error_column             (error_column[e*`JK_COLUMN_W+:`JK_COLUMN_W]),
          .error_rank               (error_rank[e*`JK_PARTITION_W+:`JK_PARTITION_W]),
          .slice_done               (slice_done[e]),
          .committed_bytes          (committed_bytes[e*`JK_REGION_BYTES_W+:`JK_REGION_BYTES_W]),
          .committed_ctus           (committed_ctus[e*`JK_CTU_COUNT_W+:`JK_CTU_COUNT_W]),
          .bins_decoded             (bins_decoded[e*6+:6]),
          .busy                     (engine_active[e]),
          .partition_bins           (partition_bins[e*15+:15]),
          .progress                 (engine_progress[e]),
          .gang_progress            (gang_progress[e]),
          .suspend_request          (engine_suspend_request[e]),
          .suspend_group_valid      (engine_suspend_group_valid[e]),
          .suspend_group            (engine_suspend_group[e*8+:8]),
          .suspend_ready            (engine_suspend_ready[e]),
          .remaining_bits           (engine_remaining_bits[e*35+:35]),
          .suspend_answer_valid     (engine_suspend_answer_valid[e]),
          .suspend_answer_take      (engine_suspend_answer_take[e]),
          .suspend_answer_group     (engine_suspend_answer_group[e*8+:8]),
          .suspend_done             (engine_suspend_done[e]),
          .frame_stop_valid         (frame_stop_valid[e]),
          .frame_stop_row           (frame_stop_row[e*`JK_ROW_W+:`JK_ROW_W]),
          .frame_stop_column        (frame_stop_column[e*`JK_COLUMN_W+:`JK_COLUMN_W]),
          .frame_stop_rank          (frame_stop_rank[e*`JK_PARTITION_W+:`JK_PARTITION_W]),
          .m_lane_valid             (lane_valid[e]),
          .m_lane_ready             (lane_ready[e]),
          .m_lane_data              (lane_data[e*`JK_RECORD_W+:`JK_RECORD_W]),
          .m_lane_end               (lane_end[e]),
          .m_lane_save              (engine_lane_save[e]),
          .m_lane_address           (engine_lane_address[e*(`JK_ADDR_W-3)+:`JK_ADDR_W-3]),
          .m_lane_seek              (engine_lane_seek[e]),
          .m_neighbor_valid         (neighbor_out_valid[e]),
          .m_neighbor_ready         (neighbor_out_ready[e]),
          .m_neighbor_data          (neighbor_out_data[e*`JK_RECORD_W+:`JK_RECORD_W]),
          .m_neighbor_column        (neighbor_out_column[e*`JK_COLUMN_W+:`JK_COLUMN_W]),
          .m_neighbor_row_end       (neighbor_out_row_end[e]),
          .s_neighbor_valid         (neighbor_in_valid[e]),
          .s_neighbor_ready         (neighbor_in_ready[e]),
          .s_neighbor_data          (neighbor_in_data[e*`JK_RECORD_W+:`JK_RECORD_W]),
          .s_neighbor_column        (neighbor_in_column[e*`JK_COLUMN_W+:`JK_COLUMN_W]),
          .s_neighbor_row_end       (neighbor_in_row_end[e]),
          .s_neighbor_to_line_buffer(neighbor_in_to_line_buffer[e]),
          .m_header_read_valid      (header_read_valid[e]),
          .m_header_read_ready      (header_read_ready[e]),
          .m_header_read_address    (header_read_address[e*`JK_ADDR_W+:`JK_ADDR_W]),
          .m_header_read_beats      (header_read_beats[e]),
          .m_header_read_channel    (header_read_channel[e*`JK_CHANNEL_W+:`JK_CHANNEL_W]),
          .m_context_read_valid     (context_read_valid[e]),
          .m_context_read_ready     (context_read_ready[e]),
          .m_context_read_address   (context_read_address[e*`JK_ADDR_W+:`JK_ADDR_W]),
          .m_context_read_beats     (context_read_beats[e]),
          .m_context_read_channel   (context_read_channel[e*`JK_CHANNEL_W+:`JK_CHANNEL_W]),
          .m_context_read_mask      (context_read_mask[e*NUM_ENGINES+:NUM_ENGINES]),
          .image_request            (image_request[e]),
          .image_grant              (image_grant[e]),
          .image_mask               (image_mask),
          .image_write_enable       (image_write_enable),
          .image_write_index        (image_write_index),
          .image_write_fields       (image_write_fields),
          .image_written            (image_written),
          .m_stream_read_valid      (stream_read_valid[e*PARTITIONS+:PARTITIONS]),
          .m_stream_read_ready      (stream_read_ready[e*PARTITIONS+:PARTITIONS]),
          .m_stream_read_address    (stream_read_address[e*STREAM_ADDRESS_W+:STREAM_ADDRESS_W]),
          .m_stream_read_beats      (stream_read_beats[e*PARTITIONS+:PARTITIONS]),
          .m_stream_read_channel    (stream_read_channel[e*STREAM_CHANNEL_W+:STREAM_CHANNEL_W]),
          .return_valid             (return_valid),
          .return_kind              (return_kind),
          .return_engine_mask       (return_engine_mask),
          .return_data              (return_data),
          .return_poison            (return_poison),
          .return_poison_window     (return_poison_window)
      );
    end
  endgenerate

  // Engine status not used at this level: header progress, activity and
  // per-partition bins, which a later statistics counter can take
  wire unused_engine_status = &{1'b0, header_done, engine_active, partition_bins};

endmodule

// =============================================================================
// jk_memif.v
// AXI4 manager with read slots and write combining
// =============================================================================

`include "jk_defs.vh"

module jk_memif #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Descriptor requester
    input  wire                     descriptor_read_valid,
    output wire                     descriptor_read_ready,
    input  wire [   `JK_ADDR_W-1:0] descriptor_read_address,
    input  wire                     descriptor_read_beats,
    input  wire [`JK_CHANNEL_W-1:0] descriptor_read_channel,

    // Header requesters
    input  wire [              NUM_ENGINES-1:0] header_read_valid,
    output wire [              NUM_ENGINES-1:0] header_read_ready,
    input  wire [   NUM_ENGINES*`JK_ADDR_W-1:0] header_read_address,
    input  wire [              NUM_ENGINES-1:0] header_read_beats,
    input  wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] header_read_channel,

    // Context requesters
    input  wire [              NUM_ENGINES-1:0] context_read_valid,
    output wire [              NUM_ENGINES-1:0] context_read_ready,
    input  wire [   NUM_ENGINES*`JK_ADDR_W-1:0] context_read_address,
    input  wire [              NUM_ENGINES-1:0] context_read_beats,
    input  wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] context_read_channel,
    input  wire [  NUM_ENGINES*NUM_ENGINES-1:0] context_read_mask,

    // Stream requesters, index 5e + p
    input  wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_valid,
    output wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_ready,
    input  wire [   `JK_PARTITIONS*NUM_ENGINES*`JK_ADDR_W-1:0] stream_read_address,
    input  wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_beats,
    input  wire [`JK_PARTITIONS*NUM_ENGINES*`JK_CHANNEL_W-1:0] stream_read_channel,

    // Return bus
    output wire                       return_valid,
    output wire [`JK_READ_KIND_W-1:0] return_kind,
    output wire [    NUM_ENGINES-1:0] return_engine_mask,
    output wire [ `JK_AXI_DATA_W-1:0] return_data,
    output wire                       return_poison,
    output wire                       return_poison_window,
    output wire [    NUM_ENGINES-1:0] engine_reads_idle,

    // Write lanes: records of engine e on lane e, completions on lane NE
    input  wire [              (NUM_ENGINES+1)-1:0] write_valid,
    output wire [              (NUM_ENGINES+1)-1:0] write_ready,
    input  wire [   (NUM_ENGINES+1)*`JK_ADDR_W-1:0] write_address,
    input  wire [ (NUM_ENGINES+1)*`JK_RECORD_W-1:0] write_data,
    input  wire [(NUM_ENGINES+1)*`JK_CHANNEL_W-1:0] write_channel,
    input  wire [              (NUM_ENGINES+1)-1:0] write_flush,
    output wire [              (NUM_ENGINES+1)-1:0] lane_idle,
    output wire [              (NUM_ENGINES+1)-1:0] lane_failed,
    input  wire [              (NUM_ENGINES+1)-1:0] lane_clear,
    output wire                                     completion_answer_valid,
    output wire                                     completion_answer_error,

    // Channel windows (4 KB granules, limit inclusive)
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_limit,

    // AXI4 manager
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
    input  wire [                 1:0] m_axi_bresp
);

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  jk_memif_read #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .m_axi_rlast            (m_axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  jk_memif_write #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_write (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .completion_answer_error(completion_answer_error),
      .window_base            (window_base),
      .window_limit           (window_limit),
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

endmodule

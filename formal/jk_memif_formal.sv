// =============================================================================
// jk_memif_formal.sv
// Proof harness of the memory interface read path
// =============================================================================

`include "jk_defs.vh"

module jk_memif_formal #(
    parameter NUM_ENGINES        = 1,
    parameter NUM_CHANNELS       = 1,
    parameter READ_ID_W          = `JK_AXI_ID_W,
    parameter READ_SLOTS         = `JK_READ_SLOTS,
    parameter READ_CONTEXT_SLOTS = `JK_READ_SLOTS_CONTEXT
) (
    input wire clk,
    input wire rst_n,

    input wire                     descriptor_read_valid,
    input wire [   `JK_ADDR_W-1:0] descriptor_read_address,
    input wire                     descriptor_read_beats,
    input wire [`JK_CHANNEL_W-1:0] descriptor_read_channel,

    input wire [              NUM_ENGINES-1:0] header_read_valid,
    input wire [   NUM_ENGINES*`JK_ADDR_W-1:0] header_read_address,
    input wire [              NUM_ENGINES-1:0] header_read_beats,
    input wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] header_read_channel,

    input wire [              NUM_ENGINES-1:0] context_read_valid,
    input wire [   NUM_ENGINES*`JK_ADDR_W-1:0] context_read_address,
    input wire [              NUM_ENGINES-1:0] context_read_beats,
    input wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] context_read_channel,

    input wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_valid,
    input wire [   `JK_PARTITIONS*NUM_ENGINES*`JK_ADDR_W-1:0] stream_read_address,
    input wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_beats,
    input wire [`JK_PARTITIONS*NUM_ENGINES*`JK_CHANNEL_W-1:0] stream_read_channel,

    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_limit,

    input wire                 m_axi_arready,
    input wire                 m_axi_rvalid,
    input wire [READ_ID_W-1:0] m_axi_rid,
    input wire [          1:0] m_axi_rresp,
    input wire                 m_axi_rlast
);

  localparam NE = NUM_ENGINES;
  localparam REQUESTERS = 1 + 2 * NE + `JK_PARTITIONS * NE;
  localparam IDS = 1 << READ_ID_W;
  localparam SLOT_W = $clog2(READ_SLOTS);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  wire                         descriptor_read_ready;
  wire [      NUM_ENGINES-1:0] header_read_ready;
  wire [      NUM_ENGINES-1:0] context_read_ready;
  wire [`JK_PARTITIONS*NE-1:0] stream_read_ready;
  wire                         return_valid;
  wire [  `JK_READ_KIND_W-1:0] return_kind;
  wire [      NUM_ENGINES-1:0] return_engine_mask;
  wire                         m_axi_arvalid;
  wire [        READ_ID_W-1:0] m_axi_arid;
  wire [       `JK_ADDR_W-1:0] m_axi_araddr;
  wire [                  7:0] m_axi_arlen;
  wire                         m_axi_rready;

  jk_memif_read #(
      .NUM_ENGINES       (NUM_ENGINES),
      .NUM_CHANNELS      (NUM_CHANNELS),
      .READ_ID_W         (READ_ID_W),
      .READ_SLOTS        (READ_SLOTS),
      .READ_CONTEXT_SLOTS(READ_CONTEXT_SLOTS)
  ) dut (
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
      .context_read_mask      ({NE{1'b1}}),
      .stream_read_valid      (stream_read_valid),
      .stream_read_ready      (stream_read_ready),
      .stream_read_address    (stream_read_address),
      .stream_read_beats      (stream_read_beats),
      .stream_read_channel    (stream_read_channel),
      .return_valid           (return_valid),
      .return_kind            (return_kind),
      .return_engine_mask     (return_engine_mask),
      .return_data            (),
      .return_poison          (),
      .return_poison_window   (),
      .engine_reads_idle      (),
      .window_base            (window_base),
      .window_limit           (window_limit),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (),
      .m_axi_arburst          (),
      .m_axi_arcache          (),
      .m_axi_arprot           (),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            ({`JK_AXI_DATA_W{1'b0}}),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast)
  );

  reg initial_reg = 1'b1;
  always @(posedge clk) initial_reg <= 1'b0;
  always @(*) begin
    if (initial_reg) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Memory: reads issued per ID, answered in order within an ID
  // ---------------------------------------------------------------------------
  // The memory may answer a read from the cycle after its issue, before its
  // address leaves the address queue. That allows more than any AXI4
  // subordinate does, and keeps the address queue out of the proof.
  reg     [          1:0] issued_count_reg                              [0:IDS-1];
  reg     [          1:0] issued_length_reg                             [0:IDS-1];
  reg                     issued_beat_reg                               [0:IDS-1];
  reg     [          5:0] issued_total_reg;

  wire                    issue = dut.request_issue;
  wire    [READ_ID_W-1:0] issue_id = dut.issue_id;
  wire                    issue_length = dut.request_beats_reg;
  wire                    r_take = m_axi_rvalid && m_axi_rready;
  wire                    head_length = issued_length_reg[m_axi_rid][0];

  integer                 i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < IDS; i = i + 1) begin
        issued_count_reg[i]  <= 2'd0;
        issued_length_reg[i] <= 2'd0;
        issued_beat_reg[i]   <= 1'b0;
      end
      issued_total_reg <= 6'd0;
    end else begin
      for (i = 0; i < IDS; i = i + 1) begin
        if (r_take && m_axi_rid == i) begin
          issued_beat_reg[i] <= !m_axi_rlast;
        end
        case ({
          issue && issue_id == i, r_take && m_axi_rlast && m_axi_rid == i
        })
          2'b10: begin
            issued_count_reg[i] <= issued_count_reg[i] + 2'd1;
            if (issued_count_reg[i] == 2'd0) issued_length_reg[i][0] <= issue_length;
            else issued_length_reg[i][1] <= issue_length;
          end
          2'b01: begin
            issued_count_reg[i]  <= issued_count_reg[i] - 2'd1;
            issued_length_reg[i] <= {1'b0, issued_length_reg[i][1]};
          end
          2'b11: begin
            if (issued_count_reg[i] == 2'd1) issued_length_reg[i] <= {1'b0, issue_length};
            else issued_length_reg[i] <= {issue_length, issued_length_reg[i][1]};
          end
          default: ;
        endcase
      end
      issued_total_reg <= issued_total_reg + {5'd0, issue} - {5'd0, r_take && m_axi_rlast};
    end
  end

  // Data only for a read outstanding on its ID, last on the final beat
  always @(*) begin
    if (m_axi_rvalid) begin
      assume (rst_n);
      assume (issued_count_reg[m_axi_rid] != 2'd0);
      assume (m_axi_rlast == (issued_beat_reg[m_axi_rid] || !head_length));
    end
  end

  // ---------------------------------------------------------------------------
  // Requesters, each identified on the return bus by kind and engine
  // ---------------------------------------------------------------------------
  wire [REQUESTERS-1:0] take = {
    stream_read_valid & stream_read_ready,
    context_read_valid & context_read_ready,
    header_read_valid & header_read_ready,
    descriptor_read_valid && descriptor_read_ready
  };
  wire [REQUESTERS-1:0] take_beats = {
    stream_read_beats, context_read_beats, header_read_beats, descriptor_read_beats
  };

  // Requester of the returned beat (one engine)
  reg [REQUESTERS-1:0] returned;
  integer r;
  always @(*) begin
    returned = {REQUESTERS{1'b0}};
    if (return_valid) begin
      case (return_kind)
        `JK_READ_DESCRIPTOR: returned[0] = 1'b1;
        `JK_READ_HEADER:     returned[1] = 1'b1;
        `JK_READ_CONTEXT:    returned[2] = 1'b1;
        default: begin
          for (r = 0; r < `JK_PARTITIONS; r = r + 1) begin
            if (return_kind == `JK_READ_STREAM_0 + r) returned[3+r] = 1'b1;
          end
        end
      endcase
    end
  end

  // Memory model and design state, flattened
  reg [       2*IDS-1:0] issued_count_flat;
  reg [       2*IDS-1:0] issued_length_flat;
  reg [         IDS-1:0] issued_beat_flat;
  reg [       2*IDS-1:0] id_count_flat;
  reg [         IDS-1:0] id_head_flat;
  reg [         IDS-1:0] id_beat_flat;
  reg [2*IDS*SLOT_W-1:0] id_slot_flat;
  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      issued_count_flat[i*2+:2]  = issued_count_reg[i];
      issued_length_flat[i*2+:2] = issued_length_reg[i];
      issued_beat_flat[i]        = issued_beat_reg[i];
      id_count_flat[i*2+:2]      = dut.id_count_reg[i];
      id_head_flat[i]            = dut.id_head_reg[i];
      id_beat_flat[i]            = dut.id_beat_reg[i];
    end
    for (i = 0; i < 2 * IDS; i = i + 1) begin
      id_slot_flat[i*SLOT_W+:SLOT_W] = dut.id_slot_reg[i];
    end
  end

  jk_memif_proof #(
      .REQUESTERS(REQUESTERS),
      .ID_W      (READ_ID_W),
      .SLOTS     (READ_SLOTS)
  ) proof (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .take_beats    (take_beats),
      .returned      (returned),
      .issued_total  (issued_total_reg),
      .issued_count  (issued_count_flat),
      .issued_length (issued_length_flat),
      .issued_beat   (issued_beat_flat),
      .held_valid    (dut.held_valid_reg),
      .request_valid (dut.request_valid_reg),
      .slot_busy     (dut.slot_busy_reg),
      .slot_complete (dut.slot_complete_reg),
      .slot_two_beats(dut.slot_two_beats_reg),
      .return_pending(dut.return_valid_reg || dut.drain_second_reg || dut.drain_single_reg),
      .request_issue (dut.request_issue),
      .issue_id      (dut.issue_id),
      .request_slot  (dut.request_slot_reg),
      .beat_valid    (dut.beat_valid_reg),
      .beat_id       (dut.beat_id_reg),
      .beat_slot     (dut.beat_slot),
      .beat_index    (dut.beat_index),
      .beat_last     (dut.beat_last_reg),
      .drain_second  (dut.drain_second_reg),
      .drain_single  (dut.drain_single_reg),
      .drain_slot    (dut.drain_slot_reg),
      .drain_pick    (dut.drain_pick_reg),
      .id_count      (id_count_flat),
      .id_head       (id_head_flat),
      .id_beat       (id_beat_flat),
      .id_slot       (id_slot_flat)
  );

  wire unused = &{1'b0, m_axi_arvalid, m_axi_arid, m_axi_araddr, m_axi_arlen, return_engine_mask};

endmodule

// Return buffer macro, its read data left free
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
endmodule

// =============================================================================
// jk_memif_read.v
// Read arbitration, slots, ID bookkeeping and return bus
// =============================================================================

`include "jk_defs.vh"

module jk_memif_read #(
    parameter NUM_ENGINES        = 8,
    parameter NUM_CHANNELS       = 16,
    parameter READ_ID_W          = `JK_AXI_ID_W,
    parameter READ_SLOTS         = `JK_READ_SLOTS,
    parameter READ_CONTEXT_SLOTS = `JK_READ_SLOTS_CONTEXT
) (
    input wire clk,
    input wire rst_n,

    // Descriptor requester
    input  wire                     descriptor_read_valid,
    output wire                     descriptor_read_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits below a 32-byte beat are zero
    input  wire [   `JK_ADDR_W-1:0] descriptor_read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     descriptor_read_beats,
    input  wire [`JK_CHANNEL_W-1:0] descriptor_read_channel,

    // Header requesters
    input  wire [              NUM_ENGINES-1:0] header_read_valid,
    output wire [              NUM_ENGINES-1:0] header_read_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits below a 32-byte beat are zero
    input  wire [   NUM_ENGINES*`JK_ADDR_W-1:0] header_read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              NUM_ENGINES-1:0] header_read_beats,
    input  wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] header_read_channel,

    // Context requesters
    input  wire [              NUM_ENGINES-1:0] context_read_valid,
    output wire [              NUM_ENGINES-1:0] context_read_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits below a 32-byte beat are zero
    input  wire [   NUM_ENGINES*`JK_ADDR_W-1:0] context_read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              NUM_ENGINES-1:0] context_read_beats,
    input  wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] context_read_channel,
    input  wire [  NUM_ENGINES*NUM_ENGINES-1:0] context_read_mask,

    // Stream requesters, index 5e + p
    input  wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_valid,
    output wire [              `JK_PARTITIONS*NUM_ENGINES-1:0] stream_read_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits below a 32-byte beat are zero
    input  wire [   `JK_PARTITIONS*NUM_ENGINES*`JK_ADDR_W-1:0] stream_read_address,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // Channel windows
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_base,
    input wire [`JK_MAX_CHANNELS*(`JK_ADDR_W-12)-1:0] window_limit,

    // AXI4 read address and data
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    output wire [     READ_ID_W-1:0] m_axi_arid,
    output wire [    `JK_ADDR_W-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    input  wire [     READ_ID_W-1:0] m_axi_rid,
    input  wire [`JK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam STREAMS = `JK_PARTITIONS * NUM_ENGINES;
  localparam HEADER_BASE = 1;
  localparam CONTEXT_BASE = 1 + NUM_ENGINES;
  localparam STREAM_BASE = 1 + 2 * NUM_ENGINES;
  localparam REQUESTERS = STREAM_BASE + STREAMS;
  localparam HEADER_CLASS = 1 + NUM_ENGINES;

  // Order groups: every context load shares group 0, the descriptor is group
  // 1, header e is group 2 + e and stream i is group 2 + NUM_ENGINES + i
  localparam GROUPS = 1 + HEADER_CLASS + STREAMS;

  localparam SLOTS = READ_SLOTS;
  localparam CONTEXT_SLOTS = READ_CONTEXT_SLOTS;
  localparam SHARED_SLOTS = SLOTS - CONTEXT_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam LOAD_READS = 16;
  localparam LOAD_COUNT_W = $clog2(LOAD_READS);
  localparam [31:0] LOAD_LAST_VALUE = LOAD_READS - 1;
  localparam [LOAD_COUNT_W-1:0] LOAD_LAST = LOAD_LAST_VALUE[LOAD_COUNT_W-1:0];

  localparam IDS = 1 << READ_ID_W;
  localparam ID_W = READ_ID_W;
  localparam BEAT_OFFSET_W = 5;
  localparam BEAT_ADDRESS_W = `JK_ADDR_W - BEAT_OFFSET_W;
  localparam GRANULE_W = `JK_ADDR_W - 12;
  localparam KIND_W = `JK_READ_KIND_W;
  localparam DATA_W = `JK_AXI_DATA_W;

  localparam AR_W = ID_W + BEAT_ADDRESS_W + 1;
  localparam AR_DEPTH = 4;
  localparam AR_COUNT_W = $clog2(AR_DEPTH + 1);
  localparam [AR_COUNT_W-1:0] AR_CREDIT = AR_DEPTH - 1;

  localparam [1:0] RESP_ERROR_BIT = 2'b10;
  localparam [NUM_ENGINES-1:0] ENGINE_ONE = 1;
  localparam [31:0] STREAM_KIND_0 = {{(32 - KIND_W) {1'b0}}, `JK_READ_STREAM_0};

  // ===========================================================================
  // Requester table
  // ===========================================================================
  wire [    REQUESTERS-1:0] request_valid;
  wire [    REQUESTERS-1:0] request_ready;
  wire [BEAT_ADDRESS_W-1:0] request_address  [0:REQUESTERS-1];
  wire [    REQUESTERS-1:0] request_beats;
  wire [ `JK_CHANNEL_W-1:0] request_channel  [0:REQUESTERS-1];
  wire [        KIND_W-1:0] requester_kind   [0:REQUESTERS-1];
  wire [   NUM_ENGINES-1:0] requester_engines[0:REQUESTERS-1];

  genvar r;
  generate
    for (r = 0; r < REQUESTERS; r = r + 1) begin : g_requester
      if (r == 0) begin : g_descriptor
        assign request_valid[r]      = descriptor_read_valid;
        assign request_address[r]    = descriptor_read_address[`JK_ADDR_W-1:BEAT_OFFSET_W];
        assign request_beats[r]      = descriptor_read_beats;
        assign request_channel[r]    = descriptor_read_channel;
        assign requester_kind[r]     = `JK_READ_DESCRIPTOR;
        assign requester_engines[r]  = {NUM_ENGINES{1'b0}};
        assign descriptor_read_ready = request_ready[r];
      end else if (r < CONTEXT_BASE) begin : g_header
        localparam E = r - HEADER_BASE;
        assign request_valid[r] = header_read_valid[E];
        assign request_address[r] = header_read_address[E*`JK_ADDR_W+BEAT_OFFSET_W+:BEAT_ADDRESS_W];
        assign request_beats[r] = header_read_beats[E];
        assign request_channel[r] = header_read_channel[E*`JK_CHANNEL_W+:`JK_CHANNEL_W];
        assign requester_kind[r] = `JK_READ_HEADER;
        assign requester_engines[r] = ENGINE_ONE << E;
        assign header_read_ready[E] = request_ready[r];
      end else if (r < STREAM_BASE) begin : g_context
        localparam E = r - CONTEXT_BASE;
        assign request_valid[r] = context_read_valid[E];
        assign request_address[r]    = context_read_address[E*`JK_ADDR_W+BEAT_OFFSET_W+:BEAT_ADDRESS_W];
        assign request_beats[r] = context_read_beats[E];
        assign request_channel[r] = context_read_channel[E*`JK_CHANNEL_W+:`JK_CHANNEL_W];
        assign requester_kind[r] = `JK_READ_CONTEXT;
        assign requester_engines[r] = ENGINE_ONE << E;
        assign context_read_ready[E] = request_ready[r];
      end else begin : g_stream
        localparam I = r - STREAM_BASE;
        localparam E = I / `JK_PARTITIONS;
        localparam PARTITION = I % `JK_PARTITIONS;
        localparam [31:0] KIND_VALUE = STREAM_KIND_0 + PARTITION;
        localparam [KIND_W-1:0] KIND = KIND_VALUE[KIND_W-1:0];
        assign request_valid[r] = stream_read_valid[I];
        assign request_address[r] = stream_read_address[I*`JK_ADDR_W+BEAT_OFFSET_W+:BEAT_ADDRESS_W];
        assign request_beats[r] = stream_read_beats[I];
        assign request_channel[r] = stream_read_channel[I*`JK_CHANNEL_W+:`JK_CHANNEL_W];
        assign requester_kind[r] = KIND;
        assign requester_engines[r] = ENGINE_ONE << E;
        assign stream_read_ready[I] = request_ready[r];
      end
    end
  endgenerate

  // ===========================================================================
  // Request holding registers
  // ===========================================================================
  // Each port lands in its own register, so that its ready depends only on
  // state and never on a valid
  reg  [    REQUESTERS-1:0] held_valid_reg;
  reg  [BEAT_ADDRESS_W-1:0] held_address_reg                             [ 0:REQUESTERS-1];
  reg  [    REQUESTERS-1:0] held_beats_reg;
  reg  [ `JK_CHANNEL_W-1:0] held_channel_reg                             [ 0:REQUESTERS-1];
  reg  [   NUM_ENGINES-1:0] held_mask_reg                                [0:NUM_ENGINES-1];

  wire [    REQUESTERS-1:0] grant_onehot;
  wire [    REQUESTERS-1:0] request_take = request_valid & request_ready;

  assign request_ready = ~held_valid_reg | grant_onehot;

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= {REQUESTERS{1'b0}};
    end else begin
      held_valid_reg <= request_take | (held_valid_reg & ~grant_onehot);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < REQUESTERS; i = i + 1) begin
      if (request_take[i]) begin
        held_address_reg[i] <= request_address[i];
        held_beats_reg[i]   <= request_beats[i];
        held_channel_reg[i] <= request_channel[i];
      end
    end
    for (i = 0; i < NUM_ENGINES; i = i + 1) begin
      if (request_take[CONTEXT_BASE+i]) begin
        held_mask_reg[i] <= context_read_mask[i*NUM_ENGINES+:NUM_ENGINES];
      end
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================
  reg [SLOTS-1:0] slot_busy_reg;
  reg [SLOTS-1:0] slot_complete_reg;
  reg [SLOTS-1:0] slot_window_reg;
  reg [SLOTS-1:0] slot_two_beats_reg;
  reg [SLOTS-1:0] slot_waiting_reg;
  reg [2*SLOTS-1:0] slot_poison_reg;
  reg [SLOT_W-1:0] slot_waiting_on_reg[0:SLOTS-1];
  reg [KIND_W-1:0] slot_kind_reg[0:SLOTS-1];
  reg [NUM_ENGINES-1:0] slot_mask_reg[0:SLOTS-1];

  // Order groups
  reg [GROUPS-1:0] tail_valid_reg;
  reg [SLOT_W-1:0] tail_slot_reg[0:GROUPS-1];

  // Stage after arbitration
  reg request_valid_reg;
  reg [SLOT_W-1:0] request_slot_reg;
  reg [BEAT_ADDRESS_W-1:0] request_address_reg;
  reg request_beats_reg;
  reg [`JK_CHANNEL_W-1:0] request_channel_reg;
  reg [KIND_W-1:0] request_kind_reg;
  reg [NUM_ENGINES-1:0] request_mask_reg;
  reg [GROUPS-1:0] request_group_reg;

  // Drain
  wire free_valid;
  wire [SLOT_W-1:0] free_slot;
  reg free_valid_reg;
  reg [SLOT_W-1:0] free_slot_reg;

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  // Context loads are served one at a time, the lowest engine first. The
  // engine keeps the arbiter for up to a load's reads while it has a read
  // waiting, and gives it up as soon as it has none. The resume reads of an
  // engine are not a multiple of a load, so a count alone would keep the
  // other engines' loads waiting for reads that never come.
  reg load_active_reg;
  reg [NUM_ENGINES-1:0] load_engine_reg;
  reg [LOAD_COUNT_W-1:0] load_count_reg;

  wire [NUM_ENGINES-1:0] context_held = held_valid_reg[CONTEXT_BASE+:NUM_ENGINES];
  wire [NUM_ENGINES-1:0] context_lowest = context_held & (~context_held + 1'b1);
  wire [NUM_ENGINES-1:0] load_held = context_held & load_engine_reg;
  wire load_hold = load_active_reg && (|load_held);
  wire [NUM_ENGINES-1:0] context_pick = load_hold ? load_held : context_lowest;
  wire [LOAD_COUNT_W-1:0] load_count = load_hold ? load_count_reg : {LOAD_COUNT_W{1'b0}};

  // Round robin among the header and descriptor requesters
  reg [HEADER_CLASS-1:0] header_mask_reg;
  wire [HEADER_CLASS-1:0] header_held = held_valid_reg[0+:HEADER_CLASS];
  wire [HEADER_CLASS-1:0] header_masked = header_held & header_mask_reg;
  wire [ HEADER_CLASS-1:0] header_pick = (|header_masked) ?
      (header_masked & (~header_masked + 1'b1)) : (header_held & (~header_held + 1'b1));

  // Round robin among the streams
  reg [STREAMS-1:0] stream_mask_reg;
  wire [STREAMS-1:0] stream_held = held_valid_reg[STREAM_BASE+:STREAMS];
  wire [STREAMS-1:0] stream_masked = stream_held & stream_mask_reg;
  wire [      STREAMS-1:0] stream_pick = (|stream_masked) ?
      (stream_masked & (~stream_masked + 1'b1)) : (stream_held & (~stream_held + 1'b1));

  // Free slots of each class
  wire [CONTEXT_SLOTS-1:0] context_free = ~slot_busy_reg[0+:CONTEXT_SLOTS];
  wire [SHARED_SLOTS-1:0] shared_free = ~slot_busy_reg[CONTEXT_SLOTS+:SHARED_SLOTS];
  wire [CONTEXT_SLOTS-1:0] context_slot = context_free & (~context_free + 1'b1);
  wire [SHARED_SLOTS-1:0] shared_slot = shared_free & (~shared_free + 1'b1);

  // The address queue has room for this grant and the read ahead of it
  wire [AR_COUNT_W-1:0] ar_count;
  wire ar_room = (ar_count + {{AR_COUNT_W - 1{1'b0}}, request_valid_reg}) <= AR_CREDIT;

  wire grant_context = ar_room && (|context_pick) && (|context_free);
  wire grant_header = ar_room && !grant_context && (|header_pick) && (|shared_free);
  wire                     grant_stream = ar_room && !grant_context && !grant_header &&
      (|stream_pick) && (|shared_free);
  wire grant_valid = grant_context || grant_header || grant_stream;

  assign grant_onehot = {
    stream_pick & {STREAMS{grant_stream}},
    context_pick & {NUM_ENGINES{grant_context}},
    header_pick & {HEADER_CLASS{grant_header}}
  };

  wire [        SLOTS-1:0] grant_slot_onehot = grant_context ?
      {{SHARED_SLOTS{1'b0}}, context_slot} : {shared_slot, {CONTEXT_SLOTS{1'b0}}};

  // Group of the grant: context loads share group 0
  wire [GROUPS-1:0] grant_group = {
    stream_pick & {STREAMS{grant_stream}}, header_pick & {HEADER_CLASS{grant_header}}, grant_context
  };

  // Payload of the grant
  reg [BEAT_ADDRESS_W-1:0] grant_address;
  reg grant_beats;
  reg [`JK_CHANNEL_W-1:0] grant_channel;
  reg [KIND_W-1:0] grant_kind;
  reg [NUM_ENGINES-1:0] grant_mask;
  reg [SLOT_W-1:0] grant_slot;

  always @* begin
    grant_address = {BEAT_ADDRESS_W{1'b0}};
    grant_beats   = 1'b0;
    grant_channel = {`JK_CHANNEL_W{1'b0}};
    grant_kind    = {KIND_W{1'b0}};
    grant_mask    = {NUM_ENGINES{1'b0}};
    for (i = 0; i < REQUESTERS; i = i + 1) begin
      if (grant_onehot[i]) begin
        grant_address = grant_address | held_address_reg[i];
        grant_beats   = grant_beats | held_beats_reg[i];
        grant_channel = grant_channel | held_channel_reg[i];
        grant_kind    = grant_kind | requester_kind[i];
        grant_mask    = grant_mask | requester_engines[i];
      end
    end
    if (grant_context) begin
      grant_mask = {NUM_ENGINES{1'b0}};
      for (i = 0; i < NUM_ENGINES; i = i + 1) begin
        if (context_pick[i]) begin
          grant_mask = grant_mask | held_mask_reg[i];
        end
      end
    end
    grant_slot = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (grant_slot_onehot[i]) begin
        grant_slot = grant_slot | i[SLOT_W-1:0];
      end
    end
  end

  // Predecessor in the group, looked up in the stage after arbitration,
  // which takes the grants in order. A read can chain behind a slot that is
  // freed in the same cycle, which keeps the drain out of this path; it is
  // released a cycle later by the registered free below.
  reg              request_waiting;
  reg [SLOT_W-1:0] request_waiting_on;

  always @* begin
    request_waiting    = 1'b0;
    request_waiting_on = {SLOT_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      if (request_group_reg[i] && tail_valid_reg[i]) begin
        request_waiting    = 1'b1;
        request_waiting_on = tail_slot_reg[i];
      end
    end
  end

  // Arbiter state
  always @(posedge clk) begin
    if (!rst_n) begin
      load_active_reg <= 1'b0;
      load_engine_reg <= {NUM_ENGINES{1'b0}};
      load_count_reg  <= {LOAD_COUNT_W{1'b0}};
      header_mask_reg <= {HEADER_CLASS{1'b0}};
      stream_mask_reg <= {STREAMS{1'b0}};
    end else begin
      if (grant_context) begin
        load_engine_reg <= context_pick;
        load_count_reg  <= load_count + 1'b1;
        load_active_reg <= load_count != LOAD_LAST;
      end
      if (grant_header) begin
        header_mask_reg <= ~(header_pick | (header_pick - 1'b1));
      end
      if (grant_stream) begin
        stream_mask_reg <= ~(stream_pick | (stream_pick - 1'b1));
      end
    end
  end

  // ===========================================================================
  // Window check and read issue
  // ===========================================================================
  wire [GRANULE_W-1:0] request_granule = request_address_reg[BEAT_ADDRESS_W-1:12-BEAT_OFFSET_W];
  wire [GRANULE_W-1:0] request_window_base = window_base[request_channel_reg*GRANULE_W+:GRANULE_W];
  wire [GRANULE_W-1:0] request_window_limit =
      window_limit[request_channel_reg*GRANULE_W+:GRANULE_W];

  wire request_channel_ok;
  generate
    if (NUM_CHANNELS < `JK_MAX_CHANNELS) begin : g_channel_check
      localparam [31:0] LAST_CHANNEL_VALUE = NUM_CHANNELS - 1;
      localparam [`JK_CHANNEL_W-1:0] LAST_CHANNEL = LAST_CHANNEL_VALUE[`JK_CHANNEL_W-1:0];
      assign request_channel_ok = request_channel_reg <= LAST_CHANNEL;
    end else begin : g_channel_all
      assign request_channel_ok = 1'b1;
    end
  endgenerate

  wire request_allowed = request_channel_ok && (request_granule >= request_window_base) &&
      (request_granule <= request_window_limit);
  wire request_issue = request_valid_reg && request_allowed;
  wire request_refuse = request_valid_reg && !request_allowed;

  // Read IDs: a free ID first, else one with a single read outstanding. A free
  // slot guarantees one of them, because no more than 31 other reads are out.
  reg [1:0] id_count_reg[0:IDS-1];
  reg [IDS-1:0] id_head_reg;
  reg [IDS-1:0] id_beat_reg;
  reg [SLOT_W-1:0] id_slot_reg[0:2*IDS-1];

  reg [IDS-1:0] id_free;
  reg [IDS-1:0] id_single;
  always @* begin
    for (i = 0; i < IDS; i = i + 1) begin
      id_free[i]   = id_count_reg[i] == 2'd0;
      id_single[i] = id_count_reg[i] == 2'd1;
    end
  end

  wire [ IDS-1:0] id_candidates = (|id_free) ? id_free : id_single;
  wire [ IDS-1:0] id_pick = id_candidates & (~id_candidates + 1'b1);
  reg  [ID_W-1:0] issue_id;
  always @* begin
    issue_id = {ID_W{1'b0}};
    for (i = 0; i < IDS; i = i + 1) begin
      if (id_pick[i]) begin
        issue_id = issue_id | i[ID_W-1:0];
      end
    end
  end

  // Address queue
  wire [AR_W-1:0] ar_head;
  /* verilator lint_off UNUSEDSIGNAL */  // implied by the credit check, asserted by the checker
  wire            ar_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jk_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_DEPTH)
  ) u_address_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(request_issue),
      .s_ready(ar_push_ready),
      .s_data ({issue_id, request_address_reg, request_beats_reg}),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data (ar_head),
      .count  (ar_count)
  );

  assign m_axi_arid    = ar_head[AR_W-1-:ID_W];
  assign m_axi_araddr  = {ar_head[BEAT_ADDRESS_W:1], {BEAT_OFFSET_W{1'b0}}};
  assign m_axi_arlen   = {7'd0, ar_head[0]};
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // ===========================================================================
  // Read data
  // ===========================================================================
  assign m_axi_rready = rst_n;

  reg              beat_valid_reg;
  reg [  ID_W-1:0] beat_id_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg              beat_error_reg;
  reg              beat_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_id_reg    <= {ID_W{1'b0}};
      beat_error_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end else if (m_axi_rvalid) begin
      beat_id_reg    <= m_axi_rid;
      beat_error_reg <= |(m_axi_rresp & RESP_ERROR_BIT);
      beat_last_reg  <= m_axi_rlast;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      beat_data_reg <= m_axi_rdata;
    end
  end

  // Slot and beat of the returning data from the ID's queue of slot numbers
  wire [SLOT_W-1:0] beat_slot = id_slot_reg[{beat_id_reg, id_head_reg[beat_id_reg]}];
  wire              beat_index = id_beat_reg[beat_id_reg];
  wire              beat_done = beat_valid_reg && beat_last_reg;

  // ID bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < IDS; i = i + 1) begin
        id_count_reg[i] <= 2'd0;
      end
      id_head_reg <= {IDS{1'b0}};
      id_beat_reg <= {IDS{1'b0}};
    end else begin
      for (i = 0; i < IDS; i = i + 1) begin
        case ({
          request_issue && id_pick[i], beat_done && (beat_id_reg == i[ID_W-1:0])
        })
          2'b10:   id_count_reg[i] <= id_count_reg[i] + 2'd1;
          2'b01:   id_count_reg[i] <= id_count_reg[i] - 2'd1;
          default: id_count_reg[i] <= id_count_reg[i];
        endcase
      end
      if (beat_valid_reg) begin
        id_beat_reg[beat_id_reg] <= !beat_last_reg;
        if (beat_last_reg) begin
          id_head_reg[beat_id_reg] <= !id_head_reg[beat_id_reg];
        end
      end
    end
  end

  // The new entry goes behind the one outstanding, if any
  always @(posedge clk) begin
    if (request_issue) begin
      id_slot_reg[{issue_id, id_head_reg[issue_id]^id_count_reg[issue_id][0]}] <= request_slot_reg;
    end
  end

  // ===========================================================================
  // Return buffer
  // ===========================================================================
  wire              read_enable;
  wire [  SLOT_W:0] read_address;
  wire [DATA_W-1:0] read_data;

  jk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2 * SLOTS)
  ) u_return_buffer (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (beat_valid_reg),
      .write_address({beat_slot, beat_index}),
      .write_data   (beat_data_reg)
  );

  // ===========================================================================
  // Drain in issue order per group
  // ===========================================================================
  // A slot is freed from the registered drain slot: a two-beat read with its
  // second beat, a one-beat read in the cycle after its beat, during which it
  // is kept out of the pick. This keeps the drain pick out of the slot and
  // group updates.
  reg drain_second_reg;
  reg drain_single_reg;
  reg [SLOT_W-1:0] drain_slot_reg;
  reg [SLOTS-1:0] drain_mask_reg;

  reg [SLOTS-1:0] drain_pick_reg;
  wire [SLOTS-1:0] single_leaving = drain_pick_reg & {SLOTS{drain_single_reg}};

  wire [SLOTS-1:0] drain_ready = slot_busy_reg & slot_complete_reg & ~slot_waiting_reg &
      ~single_leaving;
  // A context slot drains ahead of the round robin, so that the stream reads
  // of running engines do not spread a load's beats
  wire [CONTEXT_SLOTS-1:0] drain_context = drain_ready[0+:CONTEXT_SLOTS];
  wire drain_context_ready = |drain_context;
  wire [SLOTS-1:0] drain_masked = drain_ready & drain_mask_reg;
  wire [SLOTS-1:0] drain_shared = (|drain_masked) ? (drain_masked & (~drain_masked + 1'b1)) :
      (drain_ready & (~drain_ready + 1'b1));
  wire [SLOTS-1:0] drain_pick = drain_context_ready ?
      {{SHARED_SLOTS{1'b0}}, drain_context & (~drain_context + 1'b1)} : drain_shared;
  wire drain_start = !drain_second_reg && (|drain_ready);

  reg [SLOT_W-1:0] drain_pick_slot;
  always @* begin
    drain_pick_slot = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (drain_pick[i]) begin
        drain_pick_slot = drain_pick_slot | i[SLOT_W-1:0];
      end
    end
  end

  wire [SLOT_W-1:0] drain_slot = drain_second_reg ? drain_slot_reg : drain_pick_slot;
  wire drain_two_beats = |(drain_pick & slot_two_beats_reg);

  assign read_enable  = drain_second_reg || drain_start;
  assign read_address = {drain_slot, drain_second_reg};
  assign free_valid   = drain_second_reg || drain_single_reg;
  assign free_slot    = drain_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_second_reg <= 1'b0;
      drain_single_reg <= 1'b0;
      drain_mask_reg   <= {SLOTS{1'b0}};
    end else begin
      drain_second_reg <= drain_start && drain_two_beats;
      drain_single_reg <= drain_start && !drain_two_beats;
      if (drain_start && !drain_context_ready) begin
        drain_mask_reg <= ~(drain_pick | (drain_pick - 1'b1));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_slot_reg <= {SLOT_W{1'b0}};
      drain_pick_reg <= {SLOTS{1'b0}};
    end else if (drain_start) begin
      drain_slot_reg <= drain_pick_slot;
      drain_pick_reg <= drain_pick;
    end
  end

  // Return bus registers beside the buffer's read register
  reg                   return_valid_reg;
  reg [     KIND_W-1:0] return_kind_reg;
  reg [NUM_ENGINES-1:0] return_mask_reg;
  reg                   return_poison_reg;
  reg                   return_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      return_valid_reg <= 1'b0;
    end else begin
      return_valid_reg <= read_enable;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      return_kind_reg   <= {KIND_W{1'b0}};
      return_mask_reg   <= {NUM_ENGINES{1'b0}};
      return_poison_reg <= 1'b0;
      return_window_reg <= 1'b0;
    end else if (read_enable) begin
      return_kind_reg <= slot_kind_reg[drain_slot];
      return_mask_reg <= slot_mask_reg[drain_slot];
      return_poison_reg <= slot_window_reg[drain_slot] ||
          slot_poison_reg[{drain_slot, drain_second_reg}];
      return_window_reg <= slot_window_reg[drain_slot];
    end
  end

  // A refused read returns zeros
  assign return_valid         = return_valid_reg;
  assign return_kind          = return_kind_reg;
  assign return_engine_mask   = return_mask_reg;
  assign return_data          = return_window_reg ? {DATA_W{1'b0}} : read_data;
  assign return_poison        = return_poison_reg;
  assign return_poison_window = return_window_reg;

  // ===========================================================================
  // Slot and group updates
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      slot_busy_reg     <= {SLOTS{1'b0}};
      slot_complete_reg <= {SLOTS{1'b0}};
      slot_waiting_reg  <= {SLOTS{1'b0}};
      slot_window_reg   <= {SLOTS{1'b0}};
      slot_poison_reg   <= {2 * SLOTS{1'b0}};
      tail_valid_reg    <= {GROUPS{1'b0}};
      free_valid_reg    <= 1'b0;
    end else begin
      request_valid_reg <= grant_valid;

      // Drained slot leaves, and its successor stops waiting
      free_valid_reg <= free_valid;
      if (free_valid) begin
        slot_busy_reg[free_slot] <= 1'b0;
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        if ((free_valid && (slot_waiting_on_reg[i] == free_slot)) ||
            (free_valid_reg && (slot_waiting_on_reg[i] == free_slot_reg))) begin
          slot_waiting_reg[i] <= 1'b0;
        end
      end
      for (i = 0; i < GROUPS; i = i + 1) begin
        if (free_valid && (tail_slot_reg[i] == free_slot)) begin
          tail_valid_reg[i] <= 1'b0;
        end
        if (request_valid_reg && request_group_reg[i]) begin
          tail_valid_reg[i] <= 1'b1;
        end
      end

      // Granted slot, and its place in the group a cycle later
      if (grant_valid) begin
        slot_busy_reg[grant_slot]           <= 1'b1;
        slot_complete_reg[grant_slot]       <= 1'b0;
        slot_window_reg[grant_slot]         <= 1'b0;
        slot_poison_reg[{grant_slot, 1'b0}] <= 1'b0;
        slot_poison_reg[{grant_slot, 1'b1}] <= 1'b0;
      end
      if (request_valid_reg) begin
        slot_waiting_reg[request_slot_reg] <= request_waiting;
      end

      // Refused read is complete at once
      if (request_refuse) begin
        slot_complete_reg[request_slot_reg] <= 1'b1;
        slot_window_reg[request_slot_reg]   <= 1'b1;
      end

      // Returning beat
      if (beat_valid_reg) begin
        if (beat_error_reg) begin
          slot_poison_reg[{beat_slot, beat_index}] <= 1'b1;
        end
        if (beat_last_reg) begin
          slot_complete_reg[beat_slot] <= 1'b1;
        end
      end
    end
  end

  // Slot tables and pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      free_slot_reg      <= {SLOT_W{1'b0}};
      request_slot_reg   <= {SLOT_W{1'b0}};
      request_beats_reg  <= 1'b0;
      request_kind_reg   <= {KIND_W{1'b0}};
      request_mask_reg   <= {NUM_ENGINES{1'b0}};
      request_group_reg  <= {GROUPS{1'b0}};
      slot_two_beats_reg <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_waiting_on_reg[i] <= {SLOT_W{1'b0}};
        slot_kind_reg[i]       <= {KIND_W{1'b0}};
        slot_mask_reg[i]       <= {NUM_ENGINES{1'b0}};
      end
      for (i = 0; i < GROUPS; i = i + 1) begin
        tail_slot_reg[i] <= {SLOT_W{1'b0}};
      end
    end else begin
      free_slot_reg <= free_slot;
      if (grant_valid) begin
        request_slot_reg  <= grant_slot;
        request_beats_reg <= grant_beats;
        request_kind_reg  <= grant_kind;
        request_mask_reg  <= grant_mask;
        request_group_reg <= grant_group;
      end
      if (request_valid_reg) begin
        slot_two_beats_reg[request_slot_reg]  <= request_beats_reg;
        slot_waiting_on_reg[request_slot_reg] <= request_waiting_on;
        slot_kind_reg[request_slot_reg]       <= request_kind_reg;
        slot_mask_reg[request_slot_reg]       <= request_mask_reg;
      end
      for (i = 0; i < GROUPS; i = i + 1) begin
        if (request_valid_reg && request_group_reg[i]) begin
          tail_slot_reg[i] <= request_slot_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      request_address_reg <= grant_address;
      request_channel_reg <= grant_channel;
    end
  end

  // ===========================================================================
  // Engine idle
  // ===========================================================================
  reg [NUM_ENGINES-1:0] engines_busy;
  always @* begin
    engines_busy = (return_valid_reg ? return_mask_reg : {NUM_ENGINES{1'b0}}) |
        (request_valid_reg ? request_mask_reg : {NUM_ENGINES{1'b0}});
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_busy_reg[i]) begin
        engines_busy = engines_busy | slot_mask_reg[i];
      end
    end
    for (i = 0; i < REQUESTERS; i = i + 1) begin
      if (request_valid[i] || held_valid_reg[i]) begin
        engines_busy = engines_busy | requester_engines[i];
      end
    end
    for (i = 0; i < NUM_ENGINES; i = i + 1) begin
      if (held_valid_reg[CONTEXT_BASE+i]) begin
        engines_busy = engines_busy | held_mask_reg[i];
      end
      if (context_read_valid[i]) begin
        engines_busy = engines_busy | context_read_mask[i*NUM_ENGINES+:NUM_ENGINES];
      end
    end
  end

  assign engine_reads_idle = ~engines_busy;

endmodule

// =============================================================================
// jk_memif_checker.sv
// Assertions on the memory interface
// =============================================================================

`include "jk_defs.vh"

module jk_memif_checker #(
    parameter NUM_ENGINES = 8
) (
    input wire clk,
    input wire unit_rst_n,

    // Requesters
    input wire                               descriptor_read_valid,
    input wire                               descriptor_read_ready,
    input wire [                       39:0] descriptor_read_address,
    input wire                               descriptor_read_beats,
    input wire [                        3:0] descriptor_read_channel,
    input wire [            NUM_ENGINES-1:0] header_read_valid,
    input wire [            NUM_ENGINES-1:0] header_read_ready,
    input wire [         NUM_ENGINES*40-1:0] header_read_address,
    input wire [            NUM_ENGINES-1:0] header_read_beats,
    input wire [          NUM_ENGINES*4-1:0] header_read_channel,
    input wire [            NUM_ENGINES-1:0] context_read_valid,
    input wire [            NUM_ENGINES-1:0] context_read_ready,
    input wire [         NUM_ENGINES*40-1:0] context_read_address,
    input wire [            NUM_ENGINES-1:0] context_read_beats,
    input wire [          NUM_ENGINES*4-1:0] context_read_channel,
    input wire [NUM_ENGINES*NUM_ENGINES-1:0] context_read_mask,
    input wire [          5*NUM_ENGINES-1:0] stream_read_valid,
    input wire [          5*NUM_ENGINES-1:0] stream_read_ready,
    input wire [       5*NUM_ENGINES*40-1:0] stream_read_address,
    input wire [          5*NUM_ENGINES-1:0] stream_read_beats,
    input wire [        5*NUM_ENGINES*4-1:0] stream_read_channel,

    // Return bus
    input wire                   return_valid,
    input wire [            2:0] return_kind,
    input wire [NUM_ENGINES-1:0] return_engine_mask,
    input wire                   return_poison,
    input wire                   return_poison_window,

    // Write lanes
    input wire [         NUM_ENGINES:0] write_valid,
    input wire [         NUM_ENGINES:0] write_ready,
    input wire [(NUM_ENGINES+1)*40-1:0] write_address,
    input wire [(NUM_ENGINES+1)*64-1:0] write_data,
    input wire [ (NUM_ENGINES+1)*4-1:0] write_channel,
    input wire [         NUM_ENGINES:0] write_flush,

    // AXI4
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [  3:0] m_axi_arid,
    input wire [ 39:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready,
    input wire [  3:0] m_axi_rid,
    input wire         m_axi_rlast,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [  3:0] m_axi_awid,
    input wire [ 39:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [  3:0] m_axi_bid,

    // Read slots and IDs
    input wire        grant_valid,
    input wire        grant_context,
    input wire [ 4:0] grant_slot,
    input wire [31:0] slot_busy,
    input wire [31:0] slot_complete,
    input wire [31:0] slot_two_beats,
    input wire        free_valid,
    input wire [ 4:0] free_slot,
    input wire        request_issue,
    input wire        request_refuse,
    input wire [ 3:0] issue_id,
    input wire [ 4:0] request_slot,
    input wire        ar_push_ready,
    input wire        beat_valid,
    input wire [ 3:0] beat_id,
    input wire [ 4:0] beat_slot,
    input wire        beat_index,
    input wire        beat_last,

    // Line queue
    input wire line_push,
    input wire line_push_ready,

    // Completion answers
    input wire                                            completion_order_push,
    input wire                                            completion_order_ready,
    input wire                                            completion_response_push,
    input wire                                            completion_response_ready,
    input wire [$clog2(`JK_COMPLETION_OUTSTANDING+1)-1:0] completion_lines,
    input wire                                            completion_answer,

    // Read path occupancy
    input wire [1+(2+5)*NUM_ENGINES-1:0] held_valid,
    input wire                           request_valid,
    input wire [                    1:0] drain_busy
);

  // Checks run once the unit's own reset has been seen, because the unit's
  // reset copy powers up unknown
  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!unit_rst_n) reset_seen_reg <= 1'b1;
  end

  // Disables read this reset as sampled at the edge. A simulator that
  // reads the live net there already sees the unit's reset copy released
  // while the unit's outputs still hold their values from before the reset.
  wire rst_n = unit_rst_n && reset_seen_reg;

  localparam int NE = NUM_ENGINES;
  localparam int STREAMS = 5 * NE;
  localparam int ID_W = `JK_AXI_ID_W;
  localparam int IDS = 1 << ID_W;
  localparam int SLOT_W = $clog2(`JK_READ_SLOTS);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  // ===========================================================================
  // Requester handshakes
  // ===========================================================================
  descriptor_held :
  assert property (descriptor_read_valid && !descriptor_read_ready |=> descriptor_read_valid &&
                   $stable(
      {descriptor_read_address, descriptor_read_beats, descriptor_read_channel}
  ))
  else $error("jk_memif: descriptor read withdrawn or changed while waiting");

  descriptor_aligned :
  assert property (descriptor_read_valid |-> descriptor_read_address[4:0] == 5'd0 &&
                   !(descriptor_read_beats && descriptor_read_address[5]))
  else $error("jk_memif: descriptor read at %h is not aligned", descriptor_read_address);

  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_engine
      header_held :
      assert property (header_read_valid[g] && !header_read_ready[g] |=> header_read_valid[g] &&
                       $stable(
          {header_read_address[g*40+:40], header_read_beats[g], header_read_channel[g*4+:4]}
      ))
      else $error("jk_memif: header read of engine %0d withdrawn or changed while waiting", g);

      header_aligned :
      assert property (header_read_valid[g] |-> header_read_address[g*40+:5] == 5'd0 &&
                       !(header_read_beats[g] && header_read_address[g*40+5]))
      else $error("jk_memif: header read of engine %0d is not aligned", g);

      context_held :
      assert property (context_read_valid[g] && !context_read_ready[g] |=> context_read_valid[g] &&
                       $stable(
          {context_read_address[g*40+:40], context_read_beats[g],
                                context_read_channel[g*4+:4], context_read_mask[g*NE+:NE]}
      ))
      else $error("jk_memif: context read of engine %0d withdrawn or changed while waiting", g);

      context_aligned :
      assert property (context_read_valid[g] |-> context_read_address[g*40+:5] == 5'd0 &&
                       !(context_read_beats[g] && context_read_address[g*40+5]))
      else $error("jk_memif: context read of engine %0d is not aligned", g);
    end

    for (g = 0; g < STREAMS; g = g + 1) begin : g_stream
      stream_held :
      assert property (stream_read_valid[g] && !stream_read_ready[g] |=> stream_read_valid[g] &&
                       $stable(
          {stream_read_address[g*40+:40], stream_read_beats[g], stream_read_channel[g*4+:4]}
      ))
      else $error("jk_memif: stream read %0d withdrawn or changed while waiting", g);

      stream_aligned :
      assert property (stream_read_valid[g] |-> stream_read_address[g*40+:5] == 5'd0 &&
                       !(stream_read_beats[g] && stream_read_address[g*40+5]))
      else $error("jk_memif: stream read %0d is not aligned", g);
    end

    for (g = 0; g <= NE; g = g + 1) begin : g_lane
      write_held :
      assert property (write_valid[g] && !write_ready[g] |=> write_valid[g] && $stable(
          {write_address[g*40+:40], write_data[g*64+:64], write_channel[g*4+:4], write_flush[g]}
      ))
      else $error("jk_memif: write of lane %0d withdrawn or changed while waiting", g);

      write_aligned :
      assert property (write_valid[g] |-> write_address[g*40+:3] == 3'd0)
      else $error("jk_memif: write of lane %0d is not 8-byte aligned", g);
    end
  endgenerate

  // ===========================================================================
  // Return bus
  // ===========================================================================
  return_mask :
  assert property (return_valid |->
                   (return_kind == `JK_READ_DESCRIPTOR) ? (return_engine_mask == '0) :
                   (return_kind == `JK_READ_CONTEXT) ? (return_engine_mask != '0) :
                   $onehot(
      return_engine_mask
  ))
  else $error("jk_memif: return of kind %0d with engine mask %b", return_kind, return_engine_mask);

  return_window_poisoned :
  assert property (return_valid && return_poison_window |-> return_poison)
  else $error("jk_memif: window-refused beat not marked poisoned");

  // ===========================================================================
  // AXI4 handshakes
  // ===========================================================================
  ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("jk_memif: AR withdrawn or changed while waiting");

  aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("jk_memif: AW withdrawn or changed while waiting");

  w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("jk_memif: W withdrawn or changed while waiting");

  // A beat writes whole 8-byte words, and at least one
  w_strobes_nonzero :
  assert property (m_axi_wvalid |-> m_axi_wstrb != '0)
  else $error("jk_memif: write beat with no strobe set");

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_strobe_word
      w_strobes_word :
      assert property (m_axi_wvalid |-> m_axi_wstrb[g*8+:8] == 8'h00 ||
                       m_axi_wstrb[g*8+:8] == 8'hFF)
      else $error("jk_memif: write beat with strobes %h splits word %0d", m_axi_wstrb, g);
    end
  endgenerate

  r_ready :
  assert property (rst_n |-> m_axi_rready)
  else $error("jk_memif: RREADY low outside reset");

  b_ready :
  assert property (rst_n |-> m_axi_bready)
  else $error("jk_memif: BREADY low outside reset");

  ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd1 && m_axi_araddr[4:0] == 5'd0 &&
                   !(m_axi_arlen[0] && m_axi_araddr[5]))
  else $error("jk_memif: read of len %0d at %h", m_axi_arlen, m_axi_araddr);

  aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd1 && m_axi_awaddr[4:0] == 5'd0 &&
                   !(m_axi_awlen[0] && m_axi_awaddr[5]) && m_axi_awid <= 4'(NE))
  else
    $error("jk_memif: write of len %0d at %h with ID %0d", m_axi_awlen, m_axi_awaddr, m_axi_awid);

  // ===========================================================================
  // Completion answers
  // ===========================================================================
  // The line count holds the completion lane back before either answer
  // queue can fill, and every answer is for a line the lane pushed
  completion_order_room :
  assert property (completion_order_push |-> completion_order_ready)
  else $error("jk_memif: completion line taken with the order queue full");

  completion_response_room :
  assert property (completion_response_push |-> completion_response_ready)
  else $error("jk_memif: completion response with its queue full");

  completion_lines_bounded :
  assert property (completion_lines <= `JK_COMPLETION_OUTSTANDING)
  else $error("jk_memif: %0d completion lines unanswered", completion_lines);

  completion_answer_owed :
  assert property (completion_answer |-> completion_lines != 0)
  else $error("jk_memif: completion answer with no line unanswered");

  // ===========================================================================
  // Reads outstanding per ID, counted at the port
  // ===========================================================================
  int id_reads[IDS];
  int reads_total;
  int id_writes[IDS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        id_reads[i]  <= 0;
        id_writes[i] <= 0;
      end
      reads_total <= 0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        id_reads[i] <= id_reads[i] + int'(m_axi_arvalid && m_axi_arready && m_axi_arid == 4'(i)) -
            int'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'(i));
        id_writes[i] <= id_writes[i] + int'(m_axi_awvalid && m_axi_awready && m_axi_awid == 4'(i)) -
            int'(m_axi_bvalid && m_axi_bready && m_axi_bid == 4'(i));
      end
      reads_total <= reads_total + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  reads_limit :
  assert property (reads_total <= `JK_READ_SLOTS)
  else $error("jk_memif: %0d reads outstanding", reads_total);

  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_id
      id_limit :
      assert property (id_reads[g] <= 2)
      else $error("jk_memif: %0d reads outstanding on ID %0d", id_reads[g], g);

      r_known :
      assert property (m_axi_rvalid && m_axi_rid == 4'(g) |-> id_reads[g] > 0)
      else $error("jk_memif: read data on ID %0d with no read outstanding", g);

      b_known :
      assert property (m_axi_bvalid && m_axi_bid == 4'(g) |-> id_writes[g] > 0)
      else $error("jk_memif: write response on ID %0d with no write outstanding", g);
    end
  endgenerate

  // ===========================================================================
  // Slots and the read-ID bookkeeping
  // ===========================================================================
  // Slots of each ID in issue order, and the rules on them
  `include "jk_memif_read_reference.svh"

formal_id_open :
  assert property (rule_id_open)
  else $error("jk_memif: read issued with every ID holding two reads");

  formal_id_reuse :
  assert property (rule_id_reuse)
  else $error("jk_memif: ID %0d given a third read", issue_id);

  formal_beat_known :
  assert property (rule_beat_known)
  else $error("jk_memif: beat on ID %0d with no read issued", beat_id);

  formal_beat_steered :
  assert property (rule_beat_steered)
  else
    $error(
        "jk_memif: beat of ID %0d in slot %0d, issued to %0d",
        beat_id,
        beat_slot,
        reference_beat_slot
    );

  formal_beat_reserved :
  assert property (rule_beat_reserved)
  else $error("jk_memif: beat for slot %0d that awaits no data", beat_slot);

  formal_beat_in_order :
  assert property (rule_beat_in_order)
  else $error("jk_memif: beat %0d of ID %0d out of order", beat_index, beat_id);

  formal_beat_within :
  assert property (rule_beat_within)
  else $error("jk_memif: slot %0d given a beat past its reservation", beat_slot);

  grant_free :
  assert property (grant_valid |-> !slot_busy[grant_slot] &&
                   (grant_context == (grant_slot < 5'd16)))
  else
    $error(
        "jk_memif: grant to slot %0d, busy %b, context %b",
        grant_slot,
        slot_busy[grant_slot],
        grant_context
    );

  free_complete :
  assert property (free_valid |-> slot_busy[free_slot] && slot_complete[free_slot])
  else
    $error(
        "jk_memif: slot %0d freed while busy %b complete %b",
        free_slot,
        slot_busy[free_slot],
        slot_complete[free_slot]
    );

  issue_or_refuse :
  assert property (rule_issue_reserved && !(request_issue && request_refuse))
  else $error("jk_memif: read issued on slot %0d in a bad state", request_slot);

  address_queue_room :
  assert property (request_issue |-> ar_push_ready)
  else $error("jk_memif: address queue pushed while full");

  line_queue_room :
  assert property (line_push |-> line_push_ready)
  else $error("jk_memif: line queue pushed while full");

  // ===========================================================================
  // Returns owed to each requester, shared with the formal proofs
  // ===========================================================================
  // Context beats are counted together, because their return carries the
  // gang mask and not the requesting engine
  int owed_descriptor;
  int owed_header[NE];
  int owed_context;
  int owed_stream[STREAMS];

  function automatic int beats(input bit two);
    return two ? 2 : 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_descriptor <= 0;
      owed_context    <= 0;
      for (int e = 0; e < NE; e++) owed_header[e] <= 0;
      for (int i = 0; i < STREAMS; i++) owed_stream[i] <= 0;
    end else begin
      int context_change;
      owed_descriptor <= owed_descriptor +
          ((descriptor_read_valid && descriptor_read_ready) ? beats(
          descriptor_read_beats
      ) : 0) - int'(return_valid && return_kind == `JK_READ_DESCRIPTOR);
      context_change = -int'(return_valid && return_kind == `JK_READ_CONTEXT);
      for (int e = 0; e < NE; e++) begin
        owed_header[e] <= owed_header[e] + ((header_read_valid[e] && header_read_ready[e]) ? beats(
            header_read_beats[e]
        ) : 0) - int'(return_valid && return_kind == `JK_READ_HEADER && return_engine_mask[e]);
        if (context_read_valid[e] && context_read_ready[e]) begin
          context_change += beats(context_read_beats[e]);
        end
      end
      owed_context <= owed_context + context_change;
      for (int i = 0; i < STREAMS; i++) begin
        owed_stream[i] <= owed_stream[i] +
            ((stream_read_valid[i] && stream_read_ready[i]) ? beats(stream_read_beats[i]) : 0) -
            int'(return_valid && return_kind == 3'(`JK_READ_STREAM_0 + i % 5) &&
                 return_engine_mask[i/5]);
      end
    end
  end

  // Owed beats of the requester that the return bus names
  int owed_returned;
  int owed_total;
  always @(*) begin
    owed_returned = 0;
    owed_total = owed_descriptor + owed_context;
    for (int e = 0; e < NE; e++) owed_total += owed_header[e];
    for (int i = 0; i < STREAMS; i++) owed_total += owed_stream[i];
    case (return_kind)
      `JK_READ_DESCRIPTOR: owed_returned = owed_descriptor;
      `JK_READ_CONTEXT: owed_returned = owed_context;
      `JK_READ_HEADER: begin
        for (int e = 0; e < NE; e++) if (return_engine_mask[e]) owed_returned = owed_header[e];
      end
      default: begin
        for (int i = 0; i < STREAMS; i++) begin
          if (return_kind == 3'(`JK_READ_STREAM_0 + i % 5) && return_engine_mask[i/5]) begin
            owed_returned = owed_stream[i];
          end
        end
      end
    endcase
  end

  formal_return_owed :
  assert property (return_valid |-> owed_returned > 0)
  else $error("jk_memif: beat of kind %0d returned with none owed", return_kind);

  formal_nothing_lost :
  assert property (held_valid != '0 || request_valid || slot_busy != 32'd0 || return_valid ||
                   drain_busy != 2'd0 ||
                   owed_total == 0)
  else $error("jk_memif: read path empty with %0d beats owed", owed_total);

endmodule

bind jk_memif jk_memif_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_memif_checker (
    .clk                      (clk),
    .unit_rst_n               (rst_n),
    .descriptor_read_valid    (descriptor_read_valid),
    .descriptor_read_ready    (descriptor_read_ready),
    .descriptor_read_address  (descriptor_read_address),
    .descriptor_read_beats    (descriptor_read_beats),
    .descriptor_read_channel  (descriptor_read_channel),
    .header_read_valid        (header_read_valid),
    .header_read_ready        (header_read_ready),
    .header_read_address      (header_read_address),
    .header_read_beats        (header_read_beats),
    .header_read_channel      (header_read_channel),
    .context_read_valid       (context_read_valid),
    .context_read_ready       (context_read_ready),
    .context_read_address     (context_read_address),
    .context_read_beats       (context_read_beats),
    .context_read_channel     (context_read_channel),
    .context_read_mask        (context_read_mask),
    .stream_read_valid        (stream_read_valid),
    .stream_read_ready        (stream_read_ready),
    .stream_read_address      (stream_read_address),
    .stream_read_beats        (stream_read_beats),
    .stream_read_channel      (stream_read_channel),
    .return_valid             (return_valid),
    .return_kind              (return_kind),
    .return_engine_mask       (return_engine_mask),
    .return_poison            (return_poison),
    .return_poison_window     (return_poison_window),
    .write_valid              (write_valid),
    .write_ready              (write_ready),
    .write_address            (write_address),
    .write_data               (write_data),
    .write_channel            (write_channel),
    .write_flush              (write_flush),
    .m_axi_arvalid            (m_axi_arvalid),
    .m_axi_arready            (m_axi_arready),
    .m_axi_arid               (m_axi_arid),
    .m_axi_araddr             (m_axi_araddr),
    .m_axi_arlen              (m_axi_arlen),
    .m_axi_rvalid             (m_axi_rvalid),
    .m_axi_rready             (m_axi_rready),
    .m_axi_rid                (m_axi_rid),
    .m_axi_rlast              (m_axi_rlast),
    .m_axi_awvalid            (m_axi_awvalid),
    .m_axi_awready            (m_axi_awready),
    .m_axi_awid               (m_axi_awid),
    .m_axi_awaddr             (m_axi_awaddr),
    .m_axi_awlen              (m_axi_awlen),
    .m_axi_wvalid             (m_axi_wvalid),
    .m_axi_wready             (m_axi_wready),
    .m_axi_wdata              (m_axi_wdata),
    .m_axi_wstrb              (m_axi_wstrb),
    .m_axi_wlast              (m_axi_wlast),
    .m_axi_bvalid             (m_axi_bvalid),
    .m_axi_bready             (m_axi_bready),
    .m_axi_bid                (m_axi_bid),
    .grant_valid              (u_read.grant_valid),
    .grant_context            (u_read.grant_context),
    .grant_slot               (u_read.grant_slot),
    .slot_busy                (u_read.slot_busy_reg),
    .slot_complete            (u_read.slot_complete_reg),
    .slot_two_beats           (u_read.slot_two_beats_reg),
    .free_valid               (u_read.free_valid),
    .free_slot                (u_read.free_slot),
    .request_issue            (u_read.request_issue),
    .request_refuse           (u_read.request_refuse),
    .issue_id                 (u_read.issue_id),
    .request_slot             (u_read.request_slot_reg),
    .ar_push_ready            (u_read.ar_push_ready),
    .beat_valid               (u_read.beat_valid_reg),
    .beat_id                  (u_read.beat_id_reg),
    .beat_slot                (u_read.beat_slot),
    .beat_index               (u_read.beat_index),
    .beat_last                (u_read.beat_last_reg),
    .line_push                (u_write.push_valid),
    .completion_order_push    (u_write.order_push),
    .completion_order_ready   (u_write.order_ready),
    .completion_response_push (u_write.response_push),
    .completion_response_ready(u_write.completion_response_ready),
    .completion_lines         (u_write.completion_lines_reg),
    .completion_answer        (u_write.answer),
    .line_push_ready          (u_write.queue_ready),
    .held_valid               (u_read.held_valid_reg),
    .request_valid            (u_read.request_valid_reg),
    .drain_busy               ({u_read.drain_second_reg, u_read.drain_single_reg})
);

// =============================================================================
// jk_memif_proof.sv
// Proof properties of the read IDs, slots and returns
// =============================================================================

module jk_memif_proof #(
    parameter REQUESTERS = 8,
    parameter IDS        = 16
) (
    input wire clk,
    input wire rst_n,

    // Requester ports and return bus
    input wire [REQUESTERS-1:0] take,
    input wire [REQUESTERS-1:0] take_beats,
    input wire [REQUESTERS-1:0] returned,

    // Reads issued and not yet answered, per ID
    input wire [      5:0] issued_total,
    input wire [2*IDS-1:0] issued_count,
    input wire [2*IDS-1:0] issued_length,
    input wire [  IDS-1:0] issued_beat,

    // Read path state
    input wire [REQUESTERS-1:0] held_valid,
    input wire                  request_valid,
    input wire [          31:0] slot_busy,
    input wire [          31:0] slot_complete,
    input wire [          31:0] slot_two_beats,
    input wire                  return_pending,
    input wire                  request_issue,
    input wire [           3:0] issue_id,
    input wire [           4:0] request_slot,
    input wire                  beat_valid,
    input wire [           3:0] beat_id,
    input wire [           4:0] beat_slot,
    input wire                  beat_index,
    input wire                  beat_last,
    input wire [     IDS*2-1:0] id_count,
    input wire [       IDS-1:0] id_head,
    input wire [       IDS-1:0] id_beat,
    input wire [   5*2*IDS-1:0] id_slot,
    input wire                  drain_busy,
    input wire [           4:0] drain_slot,
    input wire [          31:0] drain_pick
);

  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Slots of each ID in issue order, as the data path sees them
  // ---------------------------------------------------------------------------
  reg     [1:0] queue_count_reg[0:IDS-1];
  reg     [4:0] queue_slot_reg [0:IDS-1] [0:1];
  reg           queue_beat_reg [0:IDS-1];
  integer       i;
  integer       j;
  integer       k;
  integer       l;
  always @(posedge clk) begin
    for (i = 0; i < IDS; i = i + 1) begin
      if (!rst_n) begin
        queue_count_reg[i] <= 2'd0;
        queue_beat_reg[i]  <= 1'b0;
      end else begin
        if (beat_valid && beat_id == i) begin
          queue_beat_reg[i] <= !beat_last;
        end
        case ({
          request_issue && issue_id == i, beat_valid && beat_last && beat_id == i
        })
          2'b10: begin
            queue_count_reg[i] <= queue_count_reg[i] + 2'd1;
            queue_slot_reg[i][queue_count_reg[i][0]] <= request_slot;
          end
          2'b01: begin
            queue_count_reg[i]   <= queue_count_reg[i] - 2'd1;
            queue_slot_reg[i][0] <= queue_slot_reg[i][1];
          end
          2'b11: begin
            if (queue_count_reg[i] == 2'd1) begin
              queue_slot_reg[i][0] <= request_slot;
            end else begin
              queue_slot_reg[i][0] <= queue_slot_reg[i][1];
              queue_slot_reg[i][1] <= request_slot;
            end
          end
          default: ;
        endcase
      end
    end
  end

  wire [4:0] expected_slot = queue_slot_reg[beat_id][0];

  // ---------------------------------------------------------------------------
  // ID bookkeeping and landing space
  // ---------------------------------------------------------------------------
  reg [IDS-1:0] count_match;
  reg [IDS-1:0] id_limit;
  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      count_match[i] = id_count[i*2+:2] == queue_count_reg[i];
      id_limit[i] = queue_count_reg[i] != 2'd3 && issued_count[i*2+:2] != 2'd3;
    end
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      id_counted : assert (&count_match);
      if (beat_valid) begin
        // A beat lands in the slot reserved at issue, in order, within the
        // beats that the slot was reserved for
        beat_known : assert (queue_count_reg[beat_id] != 2'd0);
        beat_steered : assert (beat_slot == expected_slot);
        beat_reserved : assert (slot_busy[beat_slot] && !slot_complete[beat_slot]);
        beat_in_order : assert (beat_index == queue_beat_reg[beat_id]);
        beat_within : assert (beat_last == (beat_index == slot_two_beats[beat_slot]));
      end
      // A read is issued only into a slot that is reserved and awaits data
      issue_reserved :
      assert (!request_issue || (slot_busy[request_slot] && !slot_complete[request_slot]));
    end
  end

  // ---------------------------------------------------------------------------
  // Returns owed to each requester
  // ---------------------------------------------------------------------------
  reg [6:0] outstanding_reg[0:REQUESTERS-1];
  integer r;
  always @(posedge clk) begin
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      if (!rst_n) begin
        outstanding_reg[r] <= 7'd0;
      end else begin
        outstanding_reg[r] <= outstanding_reg[r] +
            (take[r] ? (take_beats[r] ? 7'd2 : 7'd1) : 7'd0) - {6'd0, returned[r]};
      end
    end
  end

  reg [7*REQUESTERS-1:0] outstanding_flat;
  reg [  REQUESTERS-1:0] phantom;
  always @(*) begin
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      outstanding_flat[r*7+:7] = outstanding_reg[r];
      phantom[r] = returned[r] && outstanding_reg[r] == 7'd0;
    end
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      // A beat returns only to a requester that has one owed
      return_owed : assert (phantom == {REQUESTERS{1'b0}});
      // A read path holding nothing owes nothing
      nothing_lost :
      assert (held_valid != {REQUESTERS{1'b0}} || request_valid ||
                             slot_busy != 32'd0 || return_pending ||
                             outstanding_flat == {7 * REQUESTERS{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas relating the issue model, the ID queues and the slots
  // ---------------------------------------------------------------------------
  // They hold in every reachable state and let the induction step discard
  // unreachable ones
  reg [IDS-1:0] lemma_id;
  reg lemma_distinct;
  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      lemma_id[i] = 1'b1;
      // The data path's queue runs a cycle behind the memory's answers
      if (queue_count_reg[i] != issued_count[i*2+:2] +
          {1'b0, beat_valid && beat_last && beat_id == i})
        lemma_id[i] = 1'b0;
      if (beat_valid && beat_id == i) begin
        if (issued_beat[i] != !beat_last || queue_beat_reg[i] != beat_index) lemma_id[i] = 1'b0;
      end else if (issued_beat[i] != queue_beat_reg[i]) begin
        lemma_id[i] = 1'b0;
      end
      if (id_beat[i] != queue_beat_reg[i]) lemma_id[i] = 1'b0;
      // A read part-way through its beats is a two-beat read
      if (queue_beat_reg[i] && (queue_count_reg[i] == 2'd0 ||
                                !slot_two_beats[queue_slot_reg[i][0]]))
        lemma_id[i] = 1'b0;
      if (issued_beat[i] && (issued_count[i*2+:2] == 2'd0 || !issued_length[i*2]))
        lemma_id[i] = 1'b0;
      // Stored slot numbers and their reservations
      if (queue_count_reg[i] != 2'd0) begin
        if (id_slot[{i[3:0], id_head[i]}*5+:5] != queue_slot_reg[i][0]) lemma_id[i] = 1'b0;
        if (!slot_busy[queue_slot_reg[i][0]] || slot_complete[queue_slot_reg[i][0]])
          lemma_id[i] = 1'b0;
        if (request_valid && request_slot == queue_slot_reg[i][0]) lemma_id[i] = 1'b0;
        if (drain_busy && drain_slot == queue_slot_reg[i][0]) lemma_id[i] = 1'b0;
      end
      if (queue_count_reg[i] == 2'd2) begin
        if (id_slot[{i[3:0], !id_head[i]}*5+:5] != queue_slot_reg[i][1]) lemma_id[i] = 1'b0;
        if (!slot_busy[queue_slot_reg[i][1]] || slot_complete[queue_slot_reg[i][1]])
          lemma_id[i] = 1'b0;
        if (request_valid && request_slot == queue_slot_reg[i][1]) lemma_id[i] = 1'b0;
        if (drain_busy && drain_slot == queue_slot_reg[i][1]) lemma_id[i] = 1'b0;
        if (queue_slot_reg[i][0] == queue_slot_reg[i][1]) lemma_id[i] = 1'b0;
      end
      // Lengths of the reads not yet answered
      if (beat_valid && beat_last && beat_id == i) begin
        if (issued_count[i*2+:2] != 2'd0 &&
            issued_length[i*2] != slot_two_beats[queue_slot_reg[i][1]])
          lemma_id[i] = 1'b0;
      end else begin
        if (issued_count[i*2+:2] != 2'd0 &&
            issued_length[i*2] != slot_two_beats[queue_slot_reg[i][0]])
          lemma_id[i] = 1'b0;
        if (issued_count[i*2+:2] == 2'd2 &&
            issued_length[i*2+1] != slot_two_beats[queue_slot_reg[i][1]])
          lemma_id[i] = 1'b0;
      end
    end
    // No slot is queued on two IDs
    lemma_distinct = 1'b1;
    for (i = 0; i < IDS; i = i + 1) begin
      for (j = 0; j < IDS; j = j + 1) begin
        for (k = 0; k < 2; k = k + 1) begin
          for (l = 0; l < 2; l = l + 1) begin
            if (i < j && k < queue_count_reg[i] && l < queue_count_reg[j] &&
                queue_slot_reg[i][k] == queue_slot_reg[j][l])
              lemma_distinct = 1'b0;
          end
        end
      end
    end
  end

  // A slot awaits data exactly while it is queued on an ID or about to be
  reg [31:0] queued;
  reg [5:0] open_count;
  reg [5:0] queued_count;
  reg [5:0] issued_sum;
  integer s;
  always @(*) begin
    queued = 32'd0;
    queued_count = {5'd0, request_valid};
    issued_sum = 6'd0;
    for (i = 0; i < IDS; i = i + 1) begin
      if (queue_count_reg[i] != 2'd0) queued[queue_slot_reg[i][0]] = 1'b1;
      if (queue_count_reg[i] == 2'd2) queued[queue_slot_reg[i][1]] = 1'b1;
      queued_count = queued_count + {4'd0, queue_count_reg[i]};
      issued_sum   = issued_sum + {4'd0, issued_count[i*2+:2]};
    end
    if (request_valid) queued[request_slot] = 1'b1;
    open_count = 6'd0;
    for (s = 0; s < 32; s = s + 1) begin
      open_count = open_count + {5'd0, slot_busy[s] && !slot_complete[s]};
    end
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      lemma_open : assert ((slot_busy & ~slot_complete) == queued);
      lemma_ids : assert (&lemma_id);
      lemma_slots_distinct : assert (lemma_distinct);
      lemma_request :
      assert (!request_valid || (slot_busy[request_slot] && !slot_complete[request_slot]));
      lemma_drain :
      assert (!drain_busy || (slot_busy[drain_slot] && slot_complete[drain_slot] &&
                                            drain_pick == 32'd1 << drain_slot));
    end
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      // At most 32 reads outstanding, at most two of them on one ID
      read_limit : assert (issued_total <= 6'd32);
      id_shared_limit : assert (&id_limit);
      id_reuse : assert (!request_issue || queue_count_reg[issue_id] != 2'd2);
      lemma_open_count : assert (open_count == queued_count);
      lemma_issued_sum : assert (issued_total == issued_sum);
    end
  end

`ifdef JK_FORMAL_COVER
  // ---------------------------------------------------------------------------
  // Reachability of the proved states
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      cover_shared_id : cover (request_issue && queue_count_reg[issue_id] == 2'd1);
      cover_second_beat : cover (beat_valid && beat_index && beat_last);
      cover_returned : cover (returned != {REQUESTERS{1'b0}} && issued_total == 6'd0);
    end
  end
`endif

endmodule

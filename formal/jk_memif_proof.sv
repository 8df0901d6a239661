// =============================================================================
// jk_memif_proof.sv
// Proof properties of the read IDs, slots and returns
// =============================================================================

module jk_memif_proof #(
    parameter REQUESTERS = 8,
    parameter ID_W       = 4,
    parameter SLOTS      = 32
) (
    input wire clk,
    input wire rst_n,

    // Requester ports and return bus
    input wire [REQUESTERS-1:0] take,
    input wire [REQUESTERS-1:0] take_beats,
    input wire [REQUESTERS-1:0] returned,

    // Memory model: reads issued and not yet answered, per ID
    input wire [            5:0] issued_total,
    input wire [2*(1<<ID_W)-1:0] issued_count,
    input wire [2*(1<<ID_W)-1:0] issued_length,
    input wire [  (1<<ID_W)-1:0] issued_beat,

    // Read path state
    input wire [   REQUESTERS-1:0] held_valid,
    input wire                     request_valid,
    input wire [        SLOTS-1:0] slot_busy,
    input wire [        SLOTS-1:0] slot_complete,
    input wire [        SLOTS-1:0] slot_two_beats,
    input wire                     return_pending,
    input wire                     request_issue,
    input wire [         ID_W-1:0] issue_id,
    input wire [$clog2(SLOTS)-1:0] request_slot,
    input wire                     beat_valid,
    input wire [         ID_W-1:0] beat_id,
    input wire [$clog2(SLOTS)-1:0] beat_slot,
    input wire                     beat_index,
    input wire                     beat_last,
    input wire                     drain_second,
    input wire                     drain_single,
    input wire [$clog2(SLOTS)-1:0] drain_slot,
    input wire [        SLOTS-1:0] drain_pick,

    // ID bookkeeping
    input wire [              2*(1<<ID_W)-1:0] id_count,
    input wire [                (1<<ID_W)-1:0] id_head,
    input wire [                (1<<ID_W)-1:0] id_beat,
    input wire [2*(1<<ID_W)*$clog2(SLOTS)-1:0] id_slot
);

  localparam IDS = 1 << ID_W;
  localparam SLOT_W = $clog2(SLOTS);

  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire checked = reset_seen_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Reference queue and rules, shared with the checker
  // ---------------------------------------------------------------------------
  `include "jk_memif_read_reference.svh"

  always @(posedge clk) begin
    if (checked) begin
      // A beat lands in the slot reserved at issue, in order, within the
      // beats that the slot was reserved for
      beat_known : assert (rule_beat_known);
      beat_steered : assert (rule_beat_steered);
      beat_reserved : assert (rule_beat_reserved);
      beat_in_order : assert (rule_beat_in_order);
      beat_within : assert (rule_beat_within);

      // A read is issued only into a slot that is reserved and awaits data,
      // on an ID with fewer than two reads
      issue_reserved : assert (rule_issue_reserved);
      id_open : assert (rule_id_open);
      id_reuse : assert (rule_id_reuse);
    end
  end

  // ---------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------
  reg [IDS-1:0] id_limit;
  integer i;
  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      id_limit[i] = reference_count_reg[i] != 2'd3 && issued_count[i*2+:2] != 2'd3;
    end
  end

  always @(posedge clk) begin
    if (checked) begin
      // At most SLOTS reads outstanding, at most two of them on one ID
      read_limit : assert (issued_total <= SLOTS);
      id_shared_limit : assert (&id_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas: the design and the memory agree with the reference queue
  // ---------------------------------------------------------------------------
  // Entry k of ID i is open while k is below its count. The memory drops a
  // read a cycle before the queue, when its last beat is taken.
  reg [IDS-1:0] lemma_id_state;
  reg [IDS-1:0] lemma_memory;
  reg [IDS-1:0] lemma_slots_open;
  reg [2*IDS-1:0] entry_open;
  reg [SLOT_W-1:0] entry_slot[0:2*IDS-1];
  reg [1:0] beat_leaving;
  reg [SLOT_W-1:0] head_slot;
  reg [SLOT_W-1:0] tail_slot;
  reg [1:0] memory_count;
  reg memory_beat;
  reg [1:0] memory_length;
  reg [6:0] queued_total;
  reg [6:0] memory_total;

  always @(*) begin
    queued_total = 7'd0;
    memory_total = 7'd0;
    for (i = 0; i < IDS; i = i + 1) begin
      beat_leaving = {1'b0, beat_valid && beat_last && beat_id == i[ID_W-1:0]};
      head_slot = id_slot[(2*i+id_head[i])*SLOT_W+:SLOT_W];
      tail_slot = id_slot[(2*i+!id_head[i])*SLOT_W+:SLOT_W];
      memory_count = issued_count[i*2+:2];
      memory_beat = issued_beat[i];
      memory_length = issued_length[i*2+:2];
      queued_total = queued_total + {5'd0, reference_count_reg[i]};
      memory_total = memory_total + {5'd0, memory_count};

      entry_open[2*i] = reference_count_reg[i] != 2'd0;
      entry_open[2*i+1] = reference_count_reg[i] == 2'd2;
      entry_slot[2*i] = reference_slot_reg[i][0];
      entry_slot[2*i+1] = reference_slot_reg[i][1];

      lemma_id_state[i] = reference_count_reg[i] != 2'd3 &&
          id_count[i*2+:2] == reference_count_reg[i] && id_beat[i] == reference_beat_reg[i] &&
          (!entry_open[2*i] || head_slot == entry_slot[2*i]) &&
          (!entry_open[2*i+1] || tail_slot == entry_slot[2*i+1]) &&
          (!reference_beat_reg[i] || (entry_open[2*i] && slot_two_beats[entry_slot[2*i]]));

      lemma_slots_open[i] =
          (!entry_open[2*i] ||
           (slot_busy[entry_slot[2*i]] && !slot_complete[entry_slot[2*i]])) &&
          (!entry_open[2*i+1] ||
           (slot_busy[entry_slot[2*i+1]] && !slot_complete[entry_slot[2*i+1]]));

      lemma_memory[i] = reference_count_reg[i] == memory_count + beat_leaving &&
          ((beat_valid && beat_id == i[ID_W-1:0]) ?
              (memory_beat == !beat_last) : (memory_beat == reference_beat_reg[i])) &&
          (!memory_beat || (memory_count != 2'd0 && memory_length[0])) &&
          (beat_leaving[0] ?
              (!entry_open[2*i+1] || memory_length[0] == slot_two_beats[entry_slot[2*i+1]]) :
              ((!entry_open[2*i] || memory_length[0] == slot_two_beats[entry_slot[2*i]]) &&
               (!entry_open[2*i+1] || memory_length[1] == slot_two_beats[entry_slot[2*i+1]])));
    end
  end

  // Every slot that awaits data is the request's or one open entry's
  reg [SLOTS-1:0] slot_accounted;
  reg lemma_distinct;
  reg [6:0] waiting_total;
  integer s;
  integer k;
  integer l;
  always @(*) begin
    lemma_distinct = !request_valid || (slot_busy[request_slot] && !slot_complete[request_slot]);
    for (k = 0; k < 2 * IDS; k = k + 1) begin
      if (entry_open[k] && request_valid && entry_slot[k] == request_slot) lemma_distinct = 1'b0;
      for (l = k + 1; l < 2 * IDS; l = l + 1) begin
        if (entry_open[k] && entry_open[l] && entry_slot[k] == entry_slot[l]) begin
          lemma_distinct = 1'b0;
        end
      end
    end
    waiting_total = 7'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_accounted[s] = !slot_busy[s] || slot_complete[s] ||
          (request_valid && request_slot == s[SLOT_W-1:0]);
      for (k = 0; k < 2 * IDS; k = k + 1) begin
        if (entry_open[k] && entry_slot[k] == s[SLOT_W-1:0]) slot_accounted[s] = 1'b1;
      end
      waiting_total = waiting_total + {6'd0, slot_busy[s] && !slot_complete[s]};
    end
  end

  // A slot being drained is complete until it is freed
  wire lemma_drain = !(drain_second && drain_single) &&
      (!(drain_second || drain_single) ||
       (slot_busy[drain_slot] && slot_complete[drain_slot])) &&
      (!drain_single || drain_pick == ({{SLOTS - 1{1'b0}}, 1'b1} << drain_slot));

  always @(posedge clk) begin
    if (checked) begin
      lemma_ids : assert (&lemma_id_state);
      lemma_answers : assert (&lemma_memory && issued_total == memory_total[5:0]);
      lemma_open : assert (&lemma_slots_open);
      lemma_unique : assert (lemma_distinct);
      lemma_accounted : assert (&slot_accounted);
      lemma_waiting : assert (waiting_total == queued_total + {6'd0, request_valid});
      lemma_draining : assert (lemma_drain);
    end
  end

`ifdef JK_FORMAL_RETURNS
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
    if (checked) begin
      // A beat returns only to a requester that has one owed
      return_owed : assert (phantom == {REQUESTERS{1'b0}});
      // A read path holding nothing owes nothing
      nothing_lost :
      assert (held_valid != {REQUESTERS{1'b0}} || request_valid ||
                             slot_busy != {SLOTS{1'b0}} || return_pending ||
                             outstanding_flat == {7 * REQUESTERS{1'b0}});
    end
  end

`else
  wire returns_unused = &{1'b0, take, take_beats, returned, held_valid, return_pending};
`endif

`ifdef JK_FORMAL_COVER
  // ---------------------------------------------------------------------------
  // Reachability of the proved states
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (checked) begin
      cover_shared_id : cover (request_issue && reference_issue_count == 2'd1);
      cover_ids_full : cover (queued_total == 2 * IDS);
      cover_second_beat : cover (beat_valid && beat_index && beat_last);
      cover_shared_beat : cover (beat_valid && beat_last && reference_beat_count == 2'd2);
    end
  end
`endif

endmodule

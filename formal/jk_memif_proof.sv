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
    input wire [     IDS*2-1:0] id_count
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
      lemma_id_counted : assert (&count_match);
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
  // Reads in flight
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      // At most 32 reads outstanding, at most two of them on one ID
      read_limit : assert (issued_total <= 6'd32);
      id_shared_limit : assert (&id_limit);
      id_reuse : assert (!request_issue || queue_count_reg[issue_id] != 2'd2);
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

// =============================================================================
// jk_memif_read_reference.svh
// Reference queue of read slots per ID
// =============================================================================

// Included in the body of the memory interface checker and of the read path
// proof, so that simulation and the proofs check the same expressions. The
// including module declares IDS, ID_W and SLOT_W and the read path signals
// named below.

// -----------------------------------------------------------------------------
// Slots of each ID in issue order, as the data path sees them
// -----------------------------------------------------------------------------
reg     [       1:0] reference_count_reg[0:IDS-1];
reg     [SLOT_W-1:0] reference_slot_reg [0:IDS-1] [0:1];
reg                  reference_beat_reg [0:IDS-1];
integer              reference_id;
integer              reference_open_id;

always @(posedge clk) begin
  for (reference_id = 0; reference_id < IDS; reference_id = reference_id + 1) begin
    if (!rst_n) begin
      reference_count_reg[reference_id] <= 2'd0;
      reference_beat_reg[reference_id]  <= 1'b0;
    end else begin
      if (beat_valid && beat_id == reference_id[ID_W-1:0]) begin
        reference_beat_reg[reference_id] <= !beat_last;
      end
      case ({
        request_issue && issue_id == reference_id[ID_W-1:0],
        beat_valid && beat_last && beat_id == reference_id[ID_W-1:0]
      })
        2'b10: begin
          reference_count_reg[reference_id] <= reference_count_reg[reference_id] + 2'd1;
          reference_slot_reg[reference_id][reference_count_reg[reference_id][0]] <= request_slot;
        end
        2'b01: begin
          reference_count_reg[reference_id]   <= reference_count_reg[reference_id] - 2'd1;
          reference_slot_reg[reference_id][0] <= reference_slot_reg[reference_id][1];
        end
        2'b11: begin
          if (reference_count_reg[reference_id] == 2'd1) begin
            reference_slot_reg[reference_id][0] <= request_slot;
          end else begin
            reference_slot_reg[reference_id][0] <= reference_slot_reg[reference_id][1];
            reference_slot_reg[reference_id][1] <= request_slot;
          end
        end
        default: ;
      endcase
    end
  end
end

wire [       1:0] reference_beat_count = reference_count_reg[beat_id];
wire [SLOT_W-1:0] reference_beat_slot = reference_slot_reg[beat_id][0];
wire              reference_beat_index = reference_beat_reg[beat_id];
wire [       1:0] reference_issue_count = reference_count_reg[issue_id];

// Some ID holds fewer than two reads
reg               reference_id_open;
always @(*) begin
  reference_id_open = 1'b0;
  for (
      reference_open_id = 0; reference_open_id < IDS; reference_open_id = reference_open_id + 1
  ) begin
    if (reference_count_reg[reference_open_id] != 2'd2) reference_id_open = 1'b1;
  end
end

// -----------------------------------------------------------------------------
// Rules, true in every cycle outside reset
// -----------------------------------------------------------------------------
// An issue with every ID holding two reads would fall back to ID 0 and give
// it a third, so rule_id_open is kept apart from rule_id_reuse.
wire rule_id_open = !request_issue || reference_id_open;
wire rule_id_reuse = !request_issue || reference_issue_count != 2'd2;
wire rule_issue_reserved = !request_issue ||
    (slot_busy[request_slot] && !slot_complete[request_slot]);
wire rule_beat_known = !beat_valid || reference_beat_count != 2'd0;
wire rule_beat_steered = !beat_valid || beat_slot == reference_beat_slot;
wire rule_beat_reserved = !beat_valid || (slot_busy[beat_slot] && !slot_complete[beat_slot]);
wire rule_beat_in_order = !beat_valid || beat_index == reference_beat_index;
wire rule_beat_within = !beat_valid || beat_last == (beat_index == slot_two_beats[beat_slot]);

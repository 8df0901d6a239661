// =============================================================================
// jk_ctx_stage.v
// Context image staging shared by every engine
// =============================================================================

`include "jk_defs.vh"

module jk_ctx_stage #(
    parameter NUM_ENGINES = 8
) (
    input wire clk,
    input wire rst_n,

    // Loads of the issuing engines
    input  wire [NUM_ENGINES-1:0] load_request,
    output wire [NUM_ENGINES-1:0] load_grant,

    // Read return bus
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [    NUM_ENGINES-1:0] return_engine_mask,
    /* verilator lint_off UNUSEDSIGNAL */  // image words keep only their defined fields
    input wire [ `JK_AXI_DATA_W-1:0] return_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bank writes to every engine of the gang
    output wire [                       NUM_ENGINES-1:0] image_mask,
    output wire [                   `JK_IMAGE_LANES-1:0] image_write_enable,
    output wire [`JK_PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] image_write_index,
    output wire [                `JK_IMAGE_FIELDS_W-1:0] image_write_fields,
    output wire                                          image_written
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam BEATS = 32;
  localparam PARTITIONS = `JK_PARTITIONS;
  localparam FIELD_W = `JK_IMAGE_FIELD_W;
  localparam INDEX_W = `JK_CONTEXT_INDEX_W;
  localparam BEAT_WORDS = 8;
  localparam START_W = 4;
  localparam ENTRY_W = 1 + START_W + BEAT_WORDS * FIELD_W;

  // Issue order of the loader's 64-byte reads, as in jk_ctx
  // verilog_format: off
  localparam [4*16-1:0] READ_ORDER = {
    4'd15, 4'd14, 4'd13, 4'd1, 4'd5, 4'd11, 4'd4, 4'd10,
    4'd12, 4'd9,  4'd3,  4'd8, 4'd0, 4'd7,  4'd2, 4'd6
  };
  // verilog_format: on

  // Staging depth in beats, packed by partition: one image, and in
  // partition 3 four beats more for the tail of the load ahead that a new turn
  // may find. Partition 2 keeps a power of two, because the FIFO's array is
  // built to the next one.
  localparam [32*PARTITIONS-1:0] STAGING_DEPTHS = {32'd2, 32'd16, 32'd8, 32'd2, 32'd2};
  localparam [7:0] BASE_0 = `JK_IMAGE_BASE_0;
  localparam [7:0] BASE_1 = `JK_IMAGE_BASE_1;
  localparam [7:0] BASE_2 = `JK_IMAGE_BASE_2;
  localparam [7:0] BASE_3 = `JK_IMAGE_BASE_3;
  localparam [7:0] BASE_4 = `JK_IMAGE_BASE_4;
  localparam [7:0] COUNT_0 = `JK_CONTEXTS_0;
  localparam [7:0] COUNT_1 = `JK_CONTEXTS_1;
  localparam [7:0] COUNT_2 = `JK_CONTEXTS_2;
  localparam [7:0] COUNT_3 = `JK_CONTEXTS_3;
  localparam [7:0] COUNT_4 = `JK_CONTEXTS_4;
  localparam [8*PARTITIONS-1:0] BASES = {BASE_4, BASE_3, BASE_2, BASE_1, BASE_0};
  localparam [8*PARTITIONS-1:0] COUNTS = {COUNT_4, COUNT_3, COUNT_2, COUNT_1, COUNT_0};

  // Partitions 2 and 3 take two image writes a cycle: even and odd halves
  localparam [PARTITIONS-1:0] SPLIT_PARTITIONS = 5'b01100;

  // ===========================================================================
  // Turn order: the oldest waiting request first
  // ===========================================================================
  // An engine is served from its turn until it drops its request, a cycle
  // after its image is written, so it never waits for a second turn
  reg     [NUM_ENGINES-1:0] served_reg;
  reg     [NUM_ENGINES-1:0] waiting_reg;
  reg     [NUM_ENGINES-1:0] older_reg                            [0:NUM_ENGINES-1];

  wire    [NUM_ENGINES-1:0] waiting = load_request & ~served_reg;
  wire    [NUM_ENGINES-1:0] arriving = waiting & ~waiting_reg;

  // older[j][i]: engine j has waited longer than engine i. Requests of the
  // same cycle are ordered by engine.
  reg     [NUM_ENGINES-1:0] older                                [0:NUM_ENGINES-1];
  reg     [NUM_ENGINES-1:0] oldest;
  integer                   i;
  integer                   j;
  always @(*) begin
    for (j = 0; j < NUM_ENGINES; j = j + 1) begin
      for (i = 0; i < NUM_ENGINES; i = i + 1) begin
        if (arriving[i] && arriving[j]) begin
          older[j][i] = j < i;
        end else if (arriving[i]) begin
          older[j][i] = 1'b1;
        end else if (arriving[j]) begin
          older[j][i] = 1'b0;
        end else begin
          older[j][i] = older_reg[j][i];
        end
      end
    end
    for (i = 0; i < NUM_ENGINES; i = i + 1) begin
      oldest[i] = waiting[i];
      for (j = 0; j < NUM_ENGINES; j = j + 1) begin
        if (j != i && waiting[j] && older[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  integer row;
  always @(posedge clk) begin
    for (row = 0; row < NUM_ENGINES; row = row + 1) begin
      if (!rst_n) begin
        older_reg[row] <= {NUM_ENGINES{1'b0}};
      end else begin
        older_reg[row] <= older[row];
      end
    end
  end

  // ===========================================================================
  // Beats of the load whose turn it is
  // ===========================================================================
  reg [NUM_ENGINES-1:0] grant_reg;
  reg tag_reg;
  reg [5:0] received_reg;

  wire turn = |grant_reg;
  // The memory interface serves one load at a time and the turn outlasts its
  // last beat, but the reads of a resume come back as context returns too,
  // with the mask of the resuming engine alone. A beat is taken only when
  // its mask holds the engine whose turn it is.
  wire beat_mine = turn && return_valid && (return_kind == `JK_READ_CONTEXT) &&
      (|(return_engine_mask & grant_reg));

  reg [BEAT_WORDS*FIELD_W-1:0] beat_fields;
  integer word;
  always @(*) begin
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin
      beat_fields[FIELD_W*word+:FIELD_W] = {
        return_data[32*word+`JK_IMAGE_SHIFT0_LSB+:8],
        return_data[32*word+`JK_IMAGE_ESTIMATE_LSB+:15]
      };
    end
  end

  // ===========================================================================
  // Turn: passed on at the last beat, given once every bank has room
  // ===========================================================================
  wire beat_taken = beat_mine && (received_reg != BEATS[5:0]);
  wire last_beat = beat_taken && (received_reg == BEATS[5:0] - 6'd1);

  wire [PARTITIONS-1:0] bank_room;
  wire give = !turn && (&bank_room) && (|waiting);

  always @(posedge clk) begin
    if (!rst_n) begin
      served_reg   <= {NUM_ENGINES{1'b0}};
      waiting_reg  <= {NUM_ENGINES{1'b0}};
      grant_reg    <= {NUM_ENGINES{1'b0}};
      tag_reg      <= 1'b0;
      received_reg <= 6'd0;
    end else begin
      served_reg  <= (served_reg | (oldest & {NUM_ENGINES{give}})) & load_request;
      waiting_reg <= waiting & ~(oldest &{NUM_ENGINES{give}});
      if (give) begin
        grant_reg    <= oldest;
        received_reg <= 6'd0;
      end else if (last_beat) begin
        grant_reg    <= {NUM_ENGINES{1'b0}};
        tag_reg      <= ~tag_reg;
        received_reg <= BEATS[5:0];
      end else if (beat_taken) begin
        received_reg <= received_reg + 6'd1;
      end
    end
  end

  assign load_grant = grant_reg;

  // ===========================================================================
  // Loads received and not yet written, each under its tag
  // ===========================================================================
  reg [1:0] pending_reg;
  reg write_tag_reg;
  reg written_reg;
  reg [NUM_ENGINES-1:0] tag_mask_reg[0:1];
  reg [NUM_ENGINES-1:0] image_mask_reg;

  // A load is written once its last entry leaves every bank, so the written
  // pulse goes out with the last lane writes
  wire [PARTITIONS-1:0] bank_finishing;
  wire drained = (pending_reg != 2'd0) && (&bank_finishing);
  wire first_beat = beat_taken && (received_reg == 6'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= 2'd0;
      write_tag_reg <= 1'b0;
      written_reg   <= 1'b0;
    end else begin
      written_reg <= drained;
      if (drained) begin
        write_tag_reg <= ~write_tag_reg;
      end
      case ({
        last_beat, drained
      })
        2'b10:   pending_reg <= pending_reg + 2'd1;
        2'b01:   pending_reg <= pending_reg - 2'd1;
        default: pending_reg <= pending_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_mask_reg[0] <= {NUM_ENGINES{1'b0}};
      tag_mask_reg[1] <= {NUM_ENGINES{1'b0}};
    end else if (first_beat) begin
      tag_mask_reg[tag_reg] <= return_engine_mask;
    end
  end

  // The mask follows the write tag a cycle late, so the written pulse still
  // reaches the engines of the load it ends. A first beat written straight
  // from the bus brings its own mask.
  always @(posedge clk) begin
    if (!rst_n) begin
      image_mask_reg <= {NUM_ENGINES{1'b0}};
    end else if (first_beat && (tag_reg == write_tag_reg)) begin
      image_mask_reg <= return_engine_mask;
    end else begin
      image_mask_reg <= tag_mask_reg[write_tag_reg];
    end
  end

  assign image_mask    = image_mask_reg;
  assign image_written = written_reg;

  // ===========================================================================
  // Staged beats: beat k is half k[0] of the line read in slot k >> 1
  // ===========================================================================
  wire [4:0] image_beat = {READ_ORDER[4*received_reg[4:1]+:4], received_reg[0]};

  // Every partition's range starts on a beat boundary, so a beat feeds one bank
  reg [PARTITIONS-1:0] beat_partition;
  reg [START_W-1:0] beat_start;
  integer partition;
  always @(*) begin
    beat_partition = {PARTITIONS{1'b0}};
    beat_start     = {START_W{1'b0}};
    for (partition = 0; partition < PARTITIONS; partition = partition + 1) begin
      if ({3'b000, image_beat} >= BASES[8*partition+:8] / 8 &&
          {3'b000, image_beat} < (BASES[8*partition+:8] + COUNTS[8*partition+:8] + 7) / 8) begin
        // Beat within the bank, modulo 16
        beat_partition[partition] = 1'b1;
        beat_start = image_beat[3:0] - BASES[8*partition+3+:4];
      end
    end
  end

  wire [ENTRY_W-1:0] beat_entry = {tag_reg, beat_start, beat_fields};
  wire beat_direct = tag_reg == write_tag_reg;

  // ===========================================================================
  // Staging FIFO and write lanes of each bank
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < PARTITIONS; bank = bank + 1) begin : g_bank
      localparam integer DEPTH = STAGING_DEPTHS[32*bank+:32];
      localparam [7:0] COUNT = COUNTS[8*bank+:8];
      localparam [7:0] BASE = BASES[8*bank+:8];
      localparam [7:0] END_BEAT = (BASE + COUNT + 8'd7) >> 3;
      localparam [7:0] IMAGE_BEATS = END_BEAT - (BASE >> 3);
      localparam integer COUNT_W = $clog2(DEPTH + 1);
      localparam [31:0] ROOM_VALUE = DEPTH - {24'd0, IMAGE_BEATS};
      localparam [COUNT_W-1:0] ROOM = ROOM_VALUE[COUNT_W-1:0];
      localparam SPLIT = SPLIT_PARTITIONS[bank];
      localparam ODD_LANE = (bank == 3) ? PARTITIONS : PARTITIONS + 1;
      localparam [2:0] LAST_STEP = SPLIT ? 3'd3 : 3'd7;

      // Staging
      wire staging_valid;
      wire [ENTRY_W-1:0] staging_entry;
      wire [COUNT_W-1:0] staging_count;
      reg [2:0] step_reg;
      wire entry_tag = staging_entry[ENTRY_W-1];
      wire entry_ready = staging_valid && (entry_tag == write_tag_reg);
      wire last_step = step_reg == LAST_STEP;
      wire push = beat_taken && beat_partition[bank];

      // A beat of the load being written that finds the bank empty writes
      // its first word from the bus, and its entry goes on from step 1
      wire direct = push && beat_direct && (staging_count == {COUNT_W{1'b0}});

      // Entries of the load being written that have left
      reg [3:0] popped_reg;
      wire popping = entry_ready && last_step;

      // A turn is given only with room for a whole image, and the next turn
      // waits for this one's last beat, so a beat is never refused; the FIFO
      // checker flags one that would be
      /* verilator lint_off PINCONNECTEMPTY */
      jk_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_staging (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push),
          .s_ready(),
          .s_data (beat_entry),
          .m_valid(staging_valid),
          .m_ready(popping),
          .m_data (staging_entry),
          .count  (staging_count)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign bank_room[bank] = staging_count <= ROOM;
      assign bank_finishing[bank] = (popped_reg == IMAGE_BEATS[3:0]) ||
          (popping && (popped_reg == IMAGE_BEATS[3:0] - 4'd1));

      always @(posedge clk) begin
        if (!rst_n) begin
          step_reg <= 3'd0;
        end else if (entry_ready) begin
          step_reg <= last_step ? 3'd0 : step_reg + 3'd1;
        end else if (direct) begin
          step_reg <= 3'd1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          popped_reg <= 4'd0;
        end else if (drained) begin
          popped_reg <= 4'd0;
        end else if (popping) begin
          popped_reg <= popped_reg + 4'd1;
        end
      end

      // Bank index of the first word written this cycle
      wire [START_W-1:0] entry_start = staging_entry[ENTRY_W-2-:START_W];
      wire [INDEX_W-1:0] load_index = SPLIT ? {entry_start, step_reg[1:0], 1'b0} :
          {entry_start, step_reg};
      wire [FIELD_W-1:0] entry_fields[0:BEAT_WORDS-1];
      genvar entry_word;
      for (entry_word = 0; entry_word < BEAT_WORDS; entry_word = entry_word + 1) begin : g_word
        assign entry_fields[entry_word] = staging_entry[FIELD_W*entry_word+:FIELD_W];
      end
      wire [2:0] first_word = SPLIT ? {step_reg[1:0], 1'b0} : step_reg;
      wire [INDEX_W-1:0] direct_index = {beat_start, 3'b000};
      wire load_first = (entry_ready && ({1'b0, load_index} < COUNT)) ||
          (direct && ({1'b0, direct_index} < COUNT));

      // Lane registers ahead of the broadcast to the engines
      reg write_reg;
      reg [INDEX_W-1:0] index_reg;
      reg [FIELD_W-1:0] fields_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg <= 1'b0;
        end else begin
          write_reg <= load_first;
        end
      end

      // The split bank's lanes carry the address within each half
      wire [INDEX_W-1:0] first_index = direct ? direct_index : load_index;

      always @(posedge clk) begin
        if (load_first) begin
          index_reg  <= SPLIT ? {1'b0, first_index[INDEX_W-1:1]} : first_index;
          fields_reg <= direct ? beat_fields[0+:FIELD_W] : entry_fields[first_word];
        end
      end

      assign image_write_enable[bank] = write_reg;
      assign image_write_index[INDEX_W*bank+:INDEX_W] = index_reg;
      assign image_write_fields[FIELD_W*bank+:FIELD_W] = fields_reg;

      if (SPLIT) begin : g_odd
        // Second word of the pair, for the odd half
        wire load_second = (entry_ready && ({1'b0, load_index} + 8'd1 < COUNT)) ||
            (direct && ({1'b0, direct_index} + 8'd1 < COUNT));
        reg second_reg;
        reg [FIELD_W-1:0] second_fields_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            second_reg <= 1'b0;
          end else begin
            second_reg <= load_second;
          end
        end

        always @(posedge clk) begin
          if (load_second) begin
            second_fields_reg <= direct ? beat_fields[FIELD_W+:FIELD_W] :
                entry_fields[{step_reg[1:0], 1'b1}];
          end
        end

        assign image_write_enable[ODD_LANE] = second_reg;
        assign image_write_fields[FIELD_W*ODD_LANE+:FIELD_W] = second_fields_reg;
      end
    end
  endgenerate

endmodule

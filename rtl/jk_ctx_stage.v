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
  localparam ENTRY_W = START_W + BEAT_WORDS * FIELD_W;

  // Issue order of the loader's 64-byte reads, as in jk_ctx
  // verilog_format: off
  localparam [4*16-1:0] READ_ORDER = {
    4'd10, 4'd5, 4'd13, 4'd7, 4'd15, 4'd8, 4'd14, 4'd9,
    4'd12, 4'd2, 4'd3,  4'd11, 4'd1, 4'd0, 4'd6,  4'd4
  };
  // verilog_format: on

  // Staging depth in beats, packed by partition
  localparam [32*PARTITIONS-1:0] STAGING_DEPTHS = {32'd2, 32'd5, 32'd5, 32'd2, 32'd2};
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

  // Partition 3 holds more than 64 contexts: even and odd halves
  localparam SPLIT_PARTITION = 3;
  localparam ODD_LANE = PARTITIONS;

  // ===========================================================================
  // Beats of the granted load, registered off the return bus
  // ===========================================================================
  reg [NUM_ENGINES-1:0] grant_reg;
  reg [NUM_ENGINES-1:0] mask_reg;
  reg beat_reg;
  reg [BEAT_WORDS*FIELD_W-1:0] beat_fields_reg;
  reg [5:0] received_reg;
  reg written_reg;

  wire busy = |grant_reg;
  wire                   beat_mine = busy && return_valid &&
      (return_kind == `JK_READ_CONTEXT) && (|(return_engine_mask & grant_reg));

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

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 1'b0;
      mask_reg <= {NUM_ENGINES{1'b0}};
    end else begin
      beat_reg <= beat_mine;
      if (beat_mine) begin
        mask_reg <= return_engine_mask;
      end
    end
  end

  always @(posedge clk) begin
    beat_fields_reg <= beat_fields;
  end

  // ===========================================================================
  // Grant: one load at a time until its image is in the banks
  // ===========================================================================
  wire [NUM_ENGINES-1:0] request_lowest = load_request & (~load_request + 1'b1);
  wire beat_taken = beat_reg && (received_reg != BEATS[5:0]);

  wire [PARTITIONS-1:0] bank_idle;
  wire drained = busy && (received_reg == BEATS[5:0]) && (&bank_idle);

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg    <= {NUM_ENGINES{1'b0}};
      received_reg <= 6'd0;
      written_reg  <= 1'b0;
    end else begin
      written_reg <= drained;
      if (drained) begin
        grant_reg    <= {NUM_ENGINES{1'b0}};
        received_reg <= 6'd0;
      end else if (!busy && !written_reg) begin
        // The engine that was served drops its request a cycle after the
        // written pulse, so no grant is made in that cycle
        grant_reg <= request_lowest;
      end else if (beat_taken) begin
        received_reg <= received_reg + 6'd1;
      end
    end
  end

  assign load_grant    = grant_reg;
  assign image_mask    = mask_reg;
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

  wire [ENTRY_W-1:0] beat_entry = {beat_start, beat_fields_reg};

  // ===========================================================================
  // Staging FIFO and write lanes of each bank
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < PARTITIONS; bank = bank + 1) begin : g_bank
      localparam integer DEPTH = STAGING_DEPTHS[32*bank+:32];
      localparam [7:0] COUNT = COUNTS[8*bank+:8];
      localparam SPLIT = (bank == SPLIT_PARTITION);
      localparam [2:0] LAST_STEP = SPLIT ? 3'd3 : 3'd7;

      // Staging
      wire staging_valid;
      wire [ENTRY_W-1:0] staging_entry;
      wire [$clog2(DEPTH+1)-1:0] staging_count;
      reg [2:0] step_reg;
      wire last_step = step_reg == LAST_STEP;

      // The staging depth covers a whole image returned back to back, so a
      // beat is never refused; the FIFO checker flags one that would be
      /* verilator lint_off PINCONNECTEMPTY */
      jk_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_staging (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(beat_taken && beat_partition[bank]),
          .s_ready(),
          .s_data (beat_entry),
          .m_valid(staging_valid),
          .m_ready(last_step),
          .m_data (staging_entry),
          .count  (staging_count)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign bank_idle[bank] = (staging_count == 0);

      always @(posedge clk) begin
        if (!rst_n) begin
          step_reg <= 3'd0;
        end else if (staging_valid) begin
          step_reg <= last_step ? 3'd0 : step_reg + 3'd1;
        end
      end

      // Bank index of the first word written this cycle
      wire [START_W-1:0] entry_start = staging_entry[ENTRY_W-1-:START_W];
      wire [INDEX_W-1:0] load_index = SPLIT ? {entry_start, step_reg[1:0], 1'b0} :
          {entry_start, step_reg};
      wire [FIELD_W-1:0] entry_fields[0:BEAT_WORDS-1];
      genvar entry_word;
      for (entry_word = 0; entry_word < BEAT_WORDS; entry_word = entry_word + 1) begin : g_word
        assign entry_fields[entry_word] = staging_entry[FIELD_W*entry_word+:FIELD_W];
      end
      wire [2:0] first_word = SPLIT ? {step_reg[1:0], 1'b0} : step_reg;
      wire load_first = staging_valid && ({1'b0, load_index} < COUNT);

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
      always @(posedge clk) begin
        if (load_first) begin
          index_reg  <= SPLIT ? {1'b0, load_index[INDEX_W-1:1]} : load_index;
          fields_reg <= entry_fields[first_word];
        end
      end

      assign image_write_enable[bank] = write_reg;
      assign image_write_index[INDEX_W*bank+:INDEX_W] = index_reg;
      assign image_write_fields[FIELD_W*bank+:FIELD_W] = fields_reg;

      if (SPLIT) begin : g_odd
        // Second word of the pair, for the odd half
        wire load_second = staging_valid && ({1'b0, load_index} + 8'd1 < COUNT);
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
            second_fields_reg <= entry_fields[{step_reg[1:0], 1'b1}];
          end
        end

        assign image_write_enable[ODD_LANE] = second_reg;
        assign image_write_fields[FIELD_W*ODD_LANE+:FIELD_W] = second_fields_reg;
      end
    end
  endgenerate

endmodule

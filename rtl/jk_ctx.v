// =============================================================================
// jk_ctx.v
// Context banks of one engine and the image loader
// =============================================================================

`include "jk_defs.vh"
`include "jk_ad_state.vh"

module jk_ctx #(
    parameter NUM_ENGINES = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // Load control from the slice engine
    input  wire                   load_start,
    input  wire                   load_issue,
    input  wire [           39:0] load_address,
    input  wire [            3:0] load_channel,
    input  wire [NUM_ENGINES-1:0] load_mask,
    output wire                   load_done,
    output wire                   load_error,
    output wire [            3:0] load_status,
    // Image reads to the memory interface
    output wire                   m_read_valid,
    input  wire                   m_read_ready,
    output wire [           39:0] m_read_address,
    output wire                   m_read_beats,
    output wire [            3:0] m_read_channel,
    output wire [NUM_ENGINES-1:0] m_read_mask,
    // Read return bus
    input  wire                   return_valid,
    input  wire [            2:0] return_kind,
    input  wire                   return_mine,
    /* verilator lint_off UNUSEDSIGNAL */  // image words keep only their defined fields
    input  wire [          255:0] return_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   return_poison,
    input  wire                   return_poison_window,
    // Five banks, one per partition
    input  wire [            4:0] bank_read_enable,
    input  wire [           34:0] bank_read_address,
    output wire [          319:0] bank_read_data,
    input  wire [            4:0] bank_write_enable,
    input  wire [           34:0] bank_write_address,
    input  wire [          319:0] bank_write_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam READS = 16;
  localparam BEATS = 32;
  localparam PARTITIONS = `JK_PARTITIONS;

  // Image words keep the estimate and both shifts
  localparam FIELD_W = 23;
  localparam BEAT_WORDS = 8;
  localparam START_W = 4;
  localparam ENTRY_W = START_W + BEAT_WORDS * FIELD_W;

  // Issue order of the 64-byte reads. It spreads the beats of partitions 2
  // and 3, the banks that write longest, over the whole return, which keeps
  // their staging FIFOs at five beats.
  // verilog_format: off
  localparam [4*READS-1:0] READ_ORDER = {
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

  // Bank word of an image word's fields
  function [63:0] image_state;
    input [FIELD_W-1:0] fields;
    reg [14:0] estimate;
    reg [ 4:0] q_half;
    begin
      estimate = fields[14:0];
      q_half = estimate[14] ? ~estimate[13:9] : estimate[13:9];
      image_state = 64'd0;
      image_state[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] = estimate;
      image_state[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] = estimate;
      image_state[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB] = fields[18:15];
      image_state[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB] = fields[22:19];
      image_state[`JK_STATE_MPS] = estimate[14];
      image_state[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB] = q_half;
      image_state[`JK_STATE_QTRIPLE_MSB:`JK_STATE_QTRIPLE_LSB] =
          {2'b00, q_half} + {1'b0, q_half, 1'b0};
    end
  endfunction

  // ===========================================================================
  // Load control
  // ===========================================================================
  reg loading_reg;
  reg done_reg;
  reg error_reg;
  reg [3:0] status_reg;
  reg issue_reg;
  reg [39:0] address_reg;
  reg [3:0] channel_reg;
  reg [NUM_ENGINES-1:0] mask_reg;
  reg [4:0] issued_reg;
  reg [5:0] received_reg;

  wire issuing = loading_reg && issue_reg && (issued_reg != READS[4:0]);
  wire read_taken = issuing && m_read_ready;
  wire                  beat_taken = loading_reg && return_valid &&
      (return_kind == `JK_READ_CONTEXT) && return_mine && (received_reg != BEATS[5:0]);

  wire [PARTITIONS-1:0] staging_empty;
  wire staging_idle = &staging_empty;
  wire load_finished = loading_reg && (received_reg == BEATS[5:0]) && staging_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg  <= 1'b0;
      done_reg     <= 1'b0;
      error_reg    <= 1'b0;
      status_reg   <= `JK_STATUS_OK;
      issued_reg   <= 5'd0;
      received_reg <= 6'd0;
    end else if (load_start) begin
      loading_reg  <= 1'b1;
      done_reg     <= 1'b0;
      error_reg    <= 1'b0;
      status_reg   <= `JK_STATUS_OK;
      issued_reg   <= 5'd0;
      received_reg <= 6'd0;
    end else begin
      if (read_taken) begin
        issued_reg <= issued_reg + 5'd1;
      end
      if (beat_taken) begin
        received_reg <= received_reg + 6'd1;
      end
      // The first poisoned beat names the status
      if (beat_taken && return_poison && !error_reg) begin
        error_reg  <= 1'b1;
        status_reg <= return_poison_window ? `JK_STATUS_WINDOW : `JK_STATUS_READ;
      end
      if (load_finished) begin
        loading_reg <= 1'b0;
        done_reg    <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_start) begin
      issue_reg   <= load_issue;
      address_reg <= load_address;
      channel_reg <= load_channel;
      mask_reg    <= load_mask;
    end
  end

  assign load_done   = done_reg;
  assign load_error  = done_reg && error_reg;
  assign load_status = done_reg ? status_reg : `JK_STATUS_OK;

  // ===========================================================================
  // Image reads, 64 bytes each
  // ===========================================================================
  wire [3:0] read_line = READ_ORDER[4*issued_reg[3:0]+:4];

  assign m_read_valid   = issuing;
  assign m_read_address = address_reg + {30'd0, read_line, 6'd0};
  assign m_read_beats   = 1'b1;
  assign m_read_channel = channel_reg;
  assign m_read_mask    = mask_reg;

  // ===========================================================================
  // Returning beats: beat k is half k[0] of the line read in slot k >> 1
  // ===========================================================================
  wire [4:0] image_beat = {READ_ORDER[4*received_reg[4:1]+:4], received_reg[0]};

  // Every partition's range starts on a beat boundary, so a beat feeds one bank
  reg  [PARTITIONS-1:0] beat_partition;
  reg  [   START_W-1:0] beat_start;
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

  reg [BEAT_WORDS*FIELD_W-1:0] beat_fields;
  integer word;
  always @(*) begin
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin
      beat_fields[FIELD_W*word+:FIELD_W] = {return_data[32*word+16+:8], return_data[32*word+:15]};
    end
  end

  wire [ENTRY_W-1:0] beat_entry = {beat_start, beat_fields};

  // ===========================================================================
  // Banks with their staging FIFOs
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < PARTITIONS; bank = bank + 1) begin : g_bank
      localparam integer DEPTH = STAGING_DEPTHS[32*bank+:32];
      localparam [7:0] COUNT = COUNTS[8*bank+:8];
      localparam SPLIT = (bank == SPLIT_PARTITION);
      localparam [2:0] LAST_STEP = SPLIT ? 3'd3 : 3'd7;

      // Staging
      wire                       staging_valid;
      wire [        ENTRY_W-1:0] staging_entry;
      wire [$clog2(DEPTH+1)-1:0] staging_count;
      reg  [                2:0] step_reg;
      wire                       last_step = step_reg == LAST_STEP;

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

      assign staging_empty[bank] = (staging_count == 0);

      always @(posedge clk) begin
        if (!rst_n) begin
          step_reg <= 3'd0;
        end else if (staging_valid) begin
          step_reg <= last_step ? 3'd0 : step_reg + 3'd1;
        end
      end

      // Bank index of the first word written this cycle
      wire [START_W-1:0] entry_start = staging_entry[ENTRY_W-1-:START_W];
      wire [6:0] load_index = SPLIT ? {entry_start, step_reg[1:0], 1'b0} : {entry_start, step_reg};
      wire [FIELD_W-1:0] entry_fields[0:BEAT_WORDS-1];
      genvar entry_word;
      for (entry_word = 0; entry_word < BEAT_WORDS; entry_word = entry_word + 1) begin : g_word
        assign entry_fields[entry_word] = staging_entry[FIELD_W*entry_word+:FIELD_W];
      end
      wire [2:0] first_word = SPLIT ? {step_reg[1:0], 1'b0} : step_reg;
      wire [FIELD_W-1:0] fields_first = entry_fields[first_word];
      wire load_first = staging_valid && ({1'b0, load_index} < COUNT);

      wire [6:0] port_read_address = bank_read_address[7*bank+:7];
      wire [6:0] port_write_address = bank_write_address[7*bank+:7];
      wire [63:0] port_write_data = bank_write_data[64*bank+:64];

      if (SPLIT) begin : g_halves
        // =====================================================================
        // Even and odd halves, each a full macro, two loader writes a cycle
        // =====================================================================
        wire [FIELD_W-1:0] fields_second = entry_fields[{step_reg[1:0], 1'b1}];
        wire load_second = staging_valid && ({1'b0, load_index} + 8'd1 < COUNT);

        wire read_odd = port_read_address[0];
        wire write_odd = port_write_address[0];
        reg read_odd_reg;
        always @(posedge clk) begin
          if (bank_read_enable[bank]) begin
            read_odd_reg <= read_odd;
          end
        end

        wire [63:0] even_read_data;
        wire [63:0] odd_read_data;

        wire even_write = loading_reg ? load_first : (bank_write_enable[bank] && !write_odd);
        wire odd_write = loading_reg ? load_second : (bank_write_enable[bank] && write_odd);
        wire [6:0] half_write_address = loading_reg ? {1'b0, load_index[6:1]} :
            {1'b0, port_write_address[6:1]};

        jk_ram_1r1w #(
            .WIDTH(64),
            .DEPTH(128)
        ) u_even (
            .clk          (clk),
            .read_enable  (bank_read_enable[bank] && !read_odd),
            .read_address ({1'b0, port_read_address[6:1]}),
            .read_data    (even_read_data),
            .write_enable (even_write),
            .write_address(half_write_address),
            .write_data   (loading_reg ? image_state(fields_first) : port_write_data)
        );

        jk_ram_1r1w #(
            .WIDTH(64),
            .DEPTH(128)
        ) u_odd (
            .clk          (clk),
            .read_enable  (bank_read_enable[bank] && read_odd),
            .read_address ({1'b0, port_read_address[6:1]}),
            .read_data    (odd_read_data),
            .write_enable (odd_write),
            .write_address(half_write_address),
            .write_data   (loading_reg ? image_state(fields_second) : port_write_data)
        );

        assign bank_read_data[64*bank+:64] = read_odd_reg ? odd_read_data : even_read_data;

      end else begin : g_single
        // =====================================================================
        // One macro, one loader write a cycle
        // =====================================================================
        jk_ram_1r1w #(
            .WIDTH(64),
            .DEPTH(128)
        ) u_ram (
            .clk          (clk),
            .read_enable  (bank_read_enable[bank]),
            .read_address (port_read_address),
            .read_data    (bank_read_data[64*bank+:64]),
            .write_enable (loading_reg ? load_first : bank_write_enable[bank]),
            .write_address(loading_reg ? load_index : port_write_address),
            .write_data   (loading_reg ? image_state(fields_first) : port_write_data)
        );
      end
    end
  endgenerate

endmodule

// =============================================================================
// jk_ctx.v
// Context banks of one engine and the image loader
// =============================================================================

`include "jk_defs.vh"
`include "jk_ad_state.vh"

module jk_ctx #(
    parameter NUM_ENGINES = 8
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    // Load control from the slice engine
    input  wire                                          load_start,
    input  wire                                          load_issue,
    input  wire [                                  39:0] load_address,
    input  wire [                                   3:0] load_channel,
    input  wire [                       NUM_ENGINES-1:0] load_mask,
    output wire                                          load_done,
    output wire                                          load_error,
    output wire [                                   3:0] load_status,
    // Turn at the shared staging unit
    output wire                                          image_request,
    input  wire                                          image_grant,
    // Image reads to the memory interface
    output wire                                          m_read_valid,
    input  wire                                          m_read_ready,
    output wire [                                  39:0] m_read_address,
    output wire                                          m_read_beats,
    output wire [                                   3:0] m_read_channel,
    output wire [                       NUM_ENGINES-1:0] m_read_mask,
    // Read return bus
    input  wire                                          return_valid,
    input  wire [                                   2:0] return_kind,
    input  wire                                          return_mine,
    input  wire                                          return_poison,
    input  wire                                          return_poison_window,
    // Image writes of the staging unit
    input  wire                                          image_mine,
    input  wire [                   `JK_IMAGE_LANES-1:0] image_write_enable,
    input  wire [`JK_PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] image_write_index,
    input  wire [                `JK_IMAGE_FIELDS_W-1:0] image_write_fields,
    input  wire                                          image_written,
    // Five banks, one per partition
    input  wire [                    `JK_PARTITIONS-1:0] bank_read_enable,
    input  wire [`JK_PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] bank_read_address,
    output wire [`JK_PARTITIONS*`JK_CONTEXT_STATE_W-1:0] bank_read_data,
    input  wire [                    `JK_PARTITIONS-1:0] bank_write_enable,
    input  wire [`JK_PARTITIONS*`JK_CONTEXT_INDEX_W-1:0] bank_write_address,
    input  wire [`JK_PARTITIONS*`JK_CONTEXT_STATE_W-1:0] bank_write_data,
    // Estimates of the save area
    input  wire                                          save_read_enable,
    input  wire [                                   7:0] save_read_index,
    output wire [                                  29:0] save_read_data,
    input  wire                                          restore_write_enable,
    input  wire [                                   7:0] restore_write_index,
    input  wire [                                  29:0] restore_write_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam READS = 16;
  localparam BEATS = 32;
  localparam PARTITIONS = `JK_PARTITIONS;
  localparam FIELD_W = `JK_IMAGE_FIELD_W;
  localparam INDEX_W = `JK_CONTEXT_INDEX_W;
  localparam STATE_W = `JK_CONTEXT_STATE_W;

  // Issue order of the 64-byte reads. Partitions 3 and 2, whose banks write
  // longest, come first and alternate, the small banks fill the gaps, and
  // the three lines that feed no bank come last.
  // verilog_format: off
  localparam [4*READS-1:0] READ_ORDER = {
    4'd15, 4'd14, 4'd13, 4'd1, 4'd5, 4'd11, 4'd4, 4'd10,
    4'd12, 4'd9,  4'd3,  4'd8, 4'd0, 4'd7,  4'd2, 4'd6
  };
  // verilog_format: on

  // Partitions 2 and 3 take two image writes a cycle: even and odd halves
  localparam [PARTITIONS-1:0] SPLIT_PARTITIONS = 5'b01100;
  localparam ODD_GROUP_W = 16;
  localparam ODD_COPIES = (STATE_W + ODD_GROUP_W - 1) / ODD_GROUP_W;

  // Bank word of an image word's fields
  function [STATE_W-1:0] image_state;
    input [FIELD_W-1:0] fields;
    reg [14:0] estimate;
    reg [ 4:0] q_half;
    begin
      estimate = fields[14:0];
      q_half = estimate[14] ? ~estimate[13:9] : estimate[13:9];
      image_state = {STATE_W{1'b0}};
      image_state[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] = estimate;
      image_state[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] = estimate;
      image_state[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB] = fields[18:15];
      image_state[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB] = fields[22:19];
      image_state[`JK_STATE_MPS] = estimate[14];
      image_state[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB] = q_half;
    end
  endfunction

  // ===========================================================================
  // Load control
  // ===========================================================================
  // The engine that issues starts its load with load_start. The others only
  // clear their status then and start with the gang's first image beat, so a
  // frame whose load never comes leaves them idle.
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

  wire issuing = loading_reg && issue_reg && image_grant && (issued_reg != READS[4:0]);
  wire read_taken = issuing && m_read_ready;
  wire                  beat_taken = return_valid && (return_kind == `JK_READ_CONTEXT) &&
      return_mine && (received_reg != BEATS[5:0]);
  wire load_finished = loading_reg && image_written && image_mine;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg  <= 1'b0;
      done_reg     <= 1'b0;
      error_reg    <= 1'b0;
      status_reg   <= `JK_STATUS_OK;
      issue_reg    <= 1'b0;
      issued_reg   <= 5'd0;
      received_reg <= 6'd0;
    end else if (load_start) begin
      loading_reg  <= load_issue;
      done_reg     <= 1'b0;
      error_reg    <= 1'b0;
      status_reg   <= `JK_STATUS_OK;
      issue_reg    <= load_issue;
      issued_reg   <= 5'd0;
      received_reg <= 6'd0;
    end else begin
      if (read_taken) begin
        issued_reg <= issued_reg + 5'd1;
      end
      if (beat_taken) begin
        loading_reg  <= 1'b1;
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
      address_reg <= load_address;
      channel_reg <= load_channel;
      mask_reg    <= load_mask;
    end
  end

  assign image_request = loading_reg && issue_reg;

  assign load_done     = done_reg;
  assign load_error    = done_reg && error_reg;
  assign load_status   = done_reg ? status_reg : `JK_STATUS_OK;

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
  // Save reads and restore writes of the estimates
  // ===========================================================================
  // Both use the bank ports while the partitions are idle. A save read and
  // the read half of a restore take the read port in the cycle of their
  // enable. The save data are registered a cycle later. A restore keeps the
  // shifts of the word it read and writes it back two cycles after its
  // enable, with the MPS and q >> 1 of the new estimates.
  localparam [8*PARTITIONS-1:0] IMAGE_BASES = {
    8'd`JK_IMAGE_BASE_4, 8'd`JK_IMAGE_BASE_3, 8'd`JK_IMAGE_BASE_2, 8'd`JK_IMAGE_BASE_1,
    8'd`JK_IMAGE_BASE_0
  };
  localparam [8*PARTITIONS-1:0] IMAGE_ENDS = {
    8'd`JK_IMAGE_BASE_4 + 8'd`JK_CONTEXTS_4, 8'd`JK_IMAGE_BASE_3 + 8'd`JK_CONTEXTS_3,
    8'd`JK_IMAGE_BASE_2 + 8'd`JK_CONTEXTS_2, 8'd`JK_IMAGE_BASE_1 + 8'd`JK_CONTEXTS_1,
    8'd`JK_IMAGE_BASE_0 + 8'd`JK_CONTEXTS_0
  };
  localparam ESTIMATE_W = `JK_STATE_P0_MSB - `JK_STATE_P0_LSB + 1;
  localparam ESTIMATES_W = 2 * ESTIMATE_W;

  wire side_enable = save_read_enable || restore_write_enable;
  wire [7:0] side_index = save_read_enable ? save_read_index : restore_write_index;

  // Partition and context of the image index, none for an unused index
  reg [PARTITIONS-1:0] side_partition;
  reg [INDEX_W-1:0] side_context;
  integer part;
  always @(*) begin
    side_partition = {PARTITIONS{1'b0}};
    side_context   = {INDEX_W{1'b0}};
    for (part = 0; part < PARTITIONS; part = part + 1) begin
      if (side_index >= IMAGE_BASES[8*part+:8] && side_index < IMAGE_ENDS[8*part+:8]) begin
        side_partition[part] = 1'b1;
        side_context = side_index[INDEX_W-1:0] - IMAGE_BASES[8*part+:INDEX_W];
      end
    end
  end

  wire [PARTITIONS-1:0] side_read = side_partition & {PARTITIONS{side_enable}};

  reg save_reg;
  reg restore_reg;
  reg [PARTITIONS-1:0] side_partition_reg;
  reg [INDEX_W-1:0] side_context_reg;
  reg [ESTIMATES_W-1:0] restore_estimates_reg;
  reg [ESTIMATES_W-1:0] save_data_reg;
  reg [PARTITIONS-1:0] restore_write_reg;
  reg [INDEX_W-1:0] restore_context_reg;
  reg [STATE_W-1:0] restore_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      save_reg           <= 1'b0;
      restore_reg        <= 1'b0;
      side_partition_reg <= {PARTITIONS{1'b0}};
      restore_write_reg  <= {PARTITIONS{1'b0}};
    end else begin
      save_reg           <= save_read_enable;
      restore_reg        <= restore_write_enable && !save_read_enable;
      side_partition_reg <= side_read;
      restore_write_reg  <= side_partition_reg & {PARTITIONS{restore_reg}};
    end
  end

  always @(posedge clk) begin
    if (side_enable) begin
      side_context_reg      <= side_context;
      restore_estimates_reg <= restore_write_data;
    end
  end

  // Estimates and shifts read for the access a cycle ago
  localparam SIDE_W = `JK_STATE_S1_MSB + 1;
  reg [SIDE_W-1:0] side_word;
  integer read_part;
  always @(*) begin
    side_word = {SIDE_W{1'b0}};
    for (read_part = 0; read_part < PARTITIONS; read_part = read_part + 1) begin
      side_word = side_word | ({SIDE_W{side_partition_reg[read_part]}} &
          bank_read_data[STATE_W*read_part+:SIDE_W]);
    end
  end

  // Restored word: new estimates, kept shifts, and the MPS and q >> 1 of
  // the mean of the estimates' top six bits
  wire [ESTIMATE_W-1:0] restore_p0 = restore_estimates_reg[0+:ESTIMATE_W];
  wire [ESTIMATE_W-1:0] restore_p1 = restore_estimates_reg[ESTIMATE_W+:ESTIMATE_W];
  /* verilator lint_off UNUSEDSIGNAL */  // q >> 1 drops the low bit of the mean
  wire [6:0] restore_mean = {1'b0, restore_p0[14:9]} + {1'b0, restore_p1[14:9]};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [STATE_W-1:0] restore_word;
  always @(*) begin
    restore_word = {STATE_W{1'b0}};
    restore_word[`JK_STATE_P0_MSB:`JK_STATE_P0_LSB] = restore_p0;
    restore_word[`JK_STATE_P1_MSB:`JK_STATE_P1_LSB] = restore_p1;
    restore_word[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB] = side_word[`JK_STATE_S0_MSB:`JK_STATE_S0_LSB];
    restore_word[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB] = side_word[`JK_STATE_S1_MSB:`JK_STATE_S1_LSB];
    restore_word[`JK_STATE_MPS] = restore_mean[6];
    restore_word[`JK_STATE_QHALF_MSB:`JK_STATE_QHALF_LSB] = restore_mean[5:1] ^
        {5{restore_mean[6]}};
  end

  always @(posedge clk) begin
    if (save_reg) begin
      save_data_reg <= side_word[ESTIMATES_W-1:0];
    end
    if (restore_reg) begin
      restore_context_reg <= side_context_reg;
      restore_word_reg    <= restore_word;
    end
  end

  assign save_read_data = save_data_reg;

  // ===========================================================================
  // Banks
  // ===========================================================================
  // While the engine loads, its banks take the staging unit's writes and the
  // partitions write nothing
  genvar bank;
  generate
    for (bank = 0; bank < PARTITIONS; bank = bank + 1) begin : g_bank
      wire port_read_enable = bank_read_enable[bank] || side_read[bank];
      wire [INDEX_W-1:0] port_read_address = side_read[bank] ? side_context :
          bank_read_address[INDEX_W*bank+:INDEX_W];
      wire port_write_enable = bank_write_enable[bank] || restore_write_reg[bank];
      wire [INDEX_W-1:0] port_write_address = restore_write_reg[bank] ? restore_context_reg :
          bank_write_address[INDEX_W*bank+:INDEX_W];
      wire [STATE_W-1:0] port_write_data = restore_write_reg[bank] ? restore_word_reg :
          bank_write_data[STATE_W*bank+:STATE_W];

      wire [INDEX_W-1:0] image_index = image_write_index[INDEX_W*bank+:INDEX_W];
      wire [FIELD_W-1:0] image_first = image_write_fields[FIELD_W*bank+:FIELD_W];
      wire image_write = image_mine && image_write_enable[bank];

      if (SPLIT_PARTITIONS[bank]) begin : g_halves
        // =====================================================================
        // Even and odd halves, each a full macro, two image writes a cycle
        // =====================================================================
        localparam ODD_LANE = (bank == 3) ? PARTITIONS : PARTITIONS + 1;

        wire [FIELD_W-1:0] image_second = image_write_fields[FIELD_W*ODD_LANE+:FIELD_W];
        wire image_write_second = image_mine && image_write_enable[ODD_LANE];

        wire read_odd = port_read_address[0];
        wire write_odd = port_write_address[0];

        // The half select is held in one copy per group of read bits, so
        // that each reaches only its own multiplexers before the decoder.
        // The attribute keeps synthesis from joining the equal copies.
        (* dont_touch = "true" *)
        reg [ODD_COPIES-1:0] read_odd_reg;
        always @(posedge clk) begin
          if (!rst_n) begin
            read_odd_reg <= {ODD_COPIES{1'b0}};
          end else if (port_read_enable) begin
            read_odd_reg <= {ODD_COPIES{read_odd}};
          end
        end

        wire [STATE_W-1:0] even_read_data;
        wire [STATE_W-1:0] odd_read_data;

        wire even_write = loading_reg ? image_write : (port_write_enable && !write_odd);
        wire odd_write = loading_reg ? image_write_second : (port_write_enable && write_odd);
        wire [INDEX_W-1:0] half_write_address = loading_reg ? image_index :
            {1'b0, port_write_address[INDEX_W-1:1]};

        jk_ram_1r1w #(
            .WIDTH(STATE_W),
            .DEPTH(128)
        ) u_even (
            .clk          (clk),
            .read_enable  (port_read_enable && !read_odd),
            .read_address ({1'b0, port_read_address[INDEX_W-1:1]}),
            .read_data    (even_read_data),
            .write_enable (even_write),
            .write_address(half_write_address),
            .write_data   (loading_reg ? image_state(image_first) : port_write_data)
        );

        jk_ram_1r1w #(
            .WIDTH(STATE_W),
            .DEPTH(128)
        ) u_odd (
            .clk          (clk),
            .read_enable  (port_read_enable && read_odd),
            .read_address ({1'b0, port_read_address[INDEX_W-1:1]}),
            .read_data    (odd_read_data),
            .write_enable (odd_write),
            .write_address(half_write_address),
            .write_data   (loading_reg ? image_state(image_second) : port_write_data)
        );

        genvar group;
        for (group = 0; group < ODD_COPIES; group = group + 1) begin : g_select
          localparam HALF_LOW = ODD_GROUP_W * group;
          localparam LOW = STATE_W * bank + HALF_LOW;
          localparam GROUP_W = (STATE_W - HALF_LOW < ODD_GROUP_W) ? STATE_W - HALF_LOW : ODD_GROUP_W;
          assign bank_read_data[LOW+:GROUP_W] = read_odd_reg[group] ?
              odd_read_data[HALF_LOW+:GROUP_W] : even_read_data[HALF_LOW+:GROUP_W];
        end

      end else begin : g_single
        // =====================================================================
        // One macro, one image write a cycle
        // =====================================================================
        jk_ram_1r1w #(
            .WIDTH(STATE_W),
            .DEPTH(128)
        ) u_ram (
            .clk          (clk),
            .read_enable  (port_read_enable),
            .read_address (port_read_address),
            .read_data    (bank_read_data[STATE_W*bank+:STATE_W]),
            .write_enable (loading_reg ? image_write : port_write_enable),
            .write_address(loading_reg ? image_index : port_write_address),
            .write_data   (loading_reg ? image_state(image_first) : port_write_data)
        );
      end
    end
  endgenerate

endmodule

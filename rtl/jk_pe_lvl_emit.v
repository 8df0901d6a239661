// =============================================================================
// jk_pe_lvl_emit.v
// Coefficient buffers and TU and run-level record output
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl_emit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        slice_start,
    input  wire        enable,
    // Items in record order
    input  wire        s_item_valid,
    output wire        s_item_ready,
    input  wire [65:0] s_item_data,
    // Coefficient buffer banks
    input  wire        claim_valid,
    input  wire        claim_bank,
    output wire [ 1:0] bank_free,
    input  wire        fixed_write_valid,
    input  wire        fixed_write_bank,
    input  wire [15:0] fixed_write_mask,
    input  wire [15:0] fixed_write_two,
    input  wire        level_write_valid,
    input  wire        level_write_bank,
    input  wire [ 3:0] level_write_index,
    input  wire [14:0] level_write_value,
    input  wire        sign_write_valid,
    input  wire        sign_write_bank,
    input  wire [ 3:0] sign_write_first,
    input  wire [ 2:0] sign_write_count,
    input  wire [ 3:0] sign_write_values,
    input  wire        sign_write_last,
    // Records
    output wire        m_record_valid,
    input  wire        m_record_ready,
    output wire [63:0] m_record_data,
    output wire        m_record_end,
    // Status
    output wire        marker_sent,
    output wire        idle
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam ITEM_DEPTH = 4;
  localparam ITEM_COUNT_W = 3;
  localparam ENTRIES = 32;
  localparam [1:0] ITEM_TU = `JK_TOKEN_TU;
  localparam [1:0] ITEM_CTU_END = `JK_TOKEN_CTU_END;
  localparam [1:0] ITEM_GROUP = `JK_TOKEN_GROUP;
  localparam ITEM_BANK = 22;

  function [3:0] highest_set;
    input [15:0] value;
    integer i;
    begin
      highest_set = 4'd0;
      for (i = 0; i < 16; i = i + 1) if (value[i]) highest_set = i[3:0];
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Two banks of sixteen coefficients, entry 16 x bank + j
  reg  [            14:0] level_reg             [0:ENTRIES-1];
  reg  [     ENTRIES-1:0] sign_reg;
  reg  [     ENTRIES-1:0] final_reg;
  reg  [             1:0] signs_done_reg;
  reg  [             1:0] busy_reg;

  // Walk through the group at the head
  reg                     walk_started_reg;
  reg  [            15:0] walk_map_reg;
  reg  [             3:0] walk_index_reg;
  reg  [             9:0] previous_position_reg;
  reg                     first_in_tu_reg;

  // Output register
  reg                     output_valid_reg;
  reg  [            63:0] output_data_reg;
  reg                     output_end_reg;

  // ===========================================================================
  // Item queue
  // ===========================================================================
  wire                    item_valid;
  wire [            65:0] item_data;
  wire                    item_pop;
  wire [ITEM_COUNT_W-1:0] item_count;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue's own ready also counts this cycle's pop
  wire                    item_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jk_fifo #(
      .WIDTH(66),
      .DEPTH(ITEM_DEPTH)
  ) u_items (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_item_valid),
      .s_ready(item_queue_ready),
      .s_data (s_item_data),
      .m_valid(item_valid),
      .m_ready(item_pop),
      .m_data (item_data),
      .count  (item_count)
  );

  wire [ 1:0] item_kind = item_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB];
  wire [15:0] item_map = item_data[`JK_GROUP_MAP_MSB:`JK_GROUP_MAP_LSB];
  wire [ 5:0] item_group = item_data[`JK_GROUP_INDEX_MSB:`JK_GROUP_INDEX_LSB];
  wire        item_bank = item_data[ITEM_BANK];

  // ===========================================================================
  // Next run-level record
  // ===========================================================================
  wire [15:0] map_now = walk_started_reg ? walk_map_reg : item_map;
  wire [ 3:0] index_now = walk_started_reg ? walk_index_reg : 4'd0;
  wire [ 3:0] scan_index = highest_set(map_now);
  wire [ 9:0] position = {item_group, scan_index};
  wire [15:0] map_left = map_now & ~(16'd1 << scan_index);
  wire [ 4:0] entry = {item_bank, index_now};
  wire        entry_ready = final_reg[entry] && signs_done_reg[item_bank];
  wire [15:0] level_magnitude = {1'b0, level_reg[entry]};
  wire [15:0] level_signed = sign_reg[entry] ? -level_magnitude : level_magnitude;
  wire [ 9:0] run = first_in_tu_reg ? 10'd0 : previous_position_reg - position - 10'd1;

  wire [63:0] run_level_record = {`JK_RECORD_RUN_LEVEL, 1'b0, position, run, level_signed, 23'd0};

  // ===========================================================================
  // Item handling
  // ===========================================================================
  wire        output_free = !output_valid_reg || m_record_ready;
  wire        is_group = item_kind == ITEM_GROUP;
  wire        is_tu = item_kind == ITEM_TU;
  wire        is_marker = item_kind == ITEM_CTU_END;

  wire        push_tu = enable && item_valid && is_tu && output_free;
  wire        push_marker = enable && item_valid && is_marker && output_free;
  wire        push_level = enable && item_valid && is_group && output_free && entry_ready;
  wire        push = push_tu || push_marker || push_level;
  wire        group_end = push_level && (map_left == 16'd0);

  // A stopped emitter drops every item; a record already waiting in the
  // output still goes out, and the slice engine discards it
  wire        discard = !enable && item_valid;
  wire        release_bank = group_end || (discard && is_group);

  assign item_pop = push_tu || push_marker || group_end || discard;

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      walk_started_reg <= 1'b0;
      first_in_tu_reg  <= 1'b1;
    end else begin
      if (push_tu) begin
        first_in_tu_reg <= 1'b1;
      end
      if (push_level) begin
        first_in_tu_reg  <= 1'b0;
        walk_started_reg <= !group_end;
      end else if (discard) begin
        walk_started_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_map_reg   <= 16'd0;
      walk_index_reg <= 4'd0;
    end else if (push_level) begin
      walk_map_reg   <= map_left;
      walk_index_reg <= index_now + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (push_level) begin
      previous_position_reg <= position;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      output_valid_reg <= 1'b0;
      output_end_reg   <= 1'b0;
    end else if (push) begin
      output_valid_reg <= 1'b1;
      output_end_reg   <= push_marker;
    end else if (m_record_ready) begin
      output_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      output_data_reg <= push_tu ? item_data[63:0] : push_level ? run_level_record : 64'd0;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  integer t;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      busy_reg       <= 2'b00;
      signs_done_reg <= 2'b00;
      final_reg      <= {ENTRIES{1'b0}};
    end else begin
      if (claim_valid) begin
        busy_reg[claim_bank] <= 1'b1;
      end
      if (release_bank) begin
        busy_reg[item_bank]         <= 1'b0;
        signs_done_reg[item_bank]   <= 1'b0;
        final_reg[16*item_bank+:16] <= 16'd0;
      end
      if (fixed_write_valid) begin
        final_reg[16*fixed_write_bank+:16] <= final_reg[16*fixed_write_bank+:16] | fixed_write_mask;
      end
      if (level_write_valid) begin
        final_reg[{level_write_bank, level_write_index}] <= 1'b1;
      end
      if (sign_write_valid && sign_write_last) begin
        signs_done_reg[sign_write_bank] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < 16; t = t + 1) begin
      if (fixed_write_valid && fixed_write_mask[t]) begin
        level_reg[16*fixed_write_bank+t] <= fixed_write_two[t] ? 15'd2 : 15'd1;
      end
    end
    if (level_write_valid) begin
      level_reg[{level_write_bank, level_write_index}] <= level_write_value;
    end
  end

  // First decoded sign at bit 3
  wire [3:0] sign_aligned = sign_write_values << (3'd4 - sign_write_count);

  always @(posedge clk) begin
    for (t = 0; t < 4; t = t + 1) begin
      if (sign_write_valid && (t < sign_write_count)) begin
        sign_reg[{sign_write_bank, sign_write_first+t[3:0]}] <= sign_aligned[3-t];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // An item is taken only while the queue has room before this cycle's pop,
  // which keeps the record walk off the token path
  assign s_item_ready = item_count != ITEM_DEPTH[ITEM_COUNT_W-1:0];
  assign bank_free = ~busy_reg;
  assign marker_sent = push_marker;
  assign idle = (item_count == {ITEM_COUNT_W{1'b0}}) && !item_valid && !output_valid_reg;

  assign m_record_valid = output_valid_reg;
  assign m_record_data = output_data_reg;
  assign m_record_end = output_end_reg;

endmodule

// =============================================================================
// jk_pe_significance.v
// Partition 3: coded-group flags and significance maps
// =============================================================================

`include "jk_defs.vh"

module jk_pe_significance (
    input  wire                           clk,
    input  wire                           rst_n,
    // Slice
    input  wire                           slice_start,
    input  wire [          `JK_ROW_W-1:0] slice_first_row,
    input  wire [                    3:0] slice_row_step,
    input  wire [                   13:0] slice_ctus,
    input  wire [                    7:0] frame_columns,
    /* verilator lint_off UNUSEDSIGNAL */
    // Common partition ports; the TU records already carry the geometry
    input  wire [          `JK_ROW_W-1:0] frame_rows,
    input  wire [                   10:0] frame_width8,
    input  wire [                    9:0] frame_height8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `JK_BIN_CAP_W-1:0] bin_cap,
    // Stop point
    input  wire                           stop_valid,
    input  wire [          `JK_ROW_W-1:0] stop_row,
    input  wire [       `JK_COLUMN_W-1:0] stop_column,
    input  wire [    `JK_PARTITION_W-1:0] stop_rank,
    // Progress and errors
    output wire                           ctu_done_valid,
    output wire [          `JK_ROW_W-1:0] ctu_done_row,
    output wire [       `JK_COLUMN_W-1:0] ctu_done_column,
    output wire                           error_valid,
    output wire [       `JK_STATUS_W-1:0] error_status,
    output wire [          `JK_ROW_W-1:0] error_row,
    output wire [       `JK_COLUMN_W-1:0] error_column,
    output wire                           slice_done,
    output wire [                    2:0] bins_decoded,
    // TU descriptors in, TU descriptors and groups out
    input  wire                           s_token_valid,
    output wire                           s_token_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The TU record is rebuilt from its fields, the rest of it being zero
    input  wire [        `JK_TOKEN_W-1:0] s_token_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                           m_token_valid,
    input  wire                           m_token_ready,
    output wire [        `JK_TOKEN_W-1:0] m_token_data,
    // Context bank
    output wire                           bank_read_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] bank_read_address,
    input  wire [`JK_CONTEXT_STATE_W-1:0] bank_read_data,
    output wire                           bank_write_enable,
    output wire [`JK_CONTEXT_INDEX_W-1:0] bank_write_address,
    output wire [`JK_CONTEXT_STATE_W-1:0] bank_write_data,
    // Substream bits
    input  wire [    `JK_WINDOW_BITS-1:0] bits_window,
    input  wire [                    5:0] bits_valid,
    input  wire [    `JK_WINDOW_BITS-1:0] bits_past_end,
    input  wire [    `JK_WINDOW_BITS-1:0] bits_poison_window,
    input  wire [    `JK_WINDOW_BITS-1:0] bits_poison_read,
    input  wire                           bits_length_zero,
    input  wire                           bits_at_end,
    output wire [                    5:0] bits_consume,
    // Decoder state read-out and restore
    input  wire                           decoder_settle,
    output wire [                    8:0] decoder_range,
    output wire [                    8:0] decoder_offset,
    input  wire                           decoder_restore_valid,
    input  wire [                    8:0] decoder_restore_range,
    input  wire [                    8:0] decoder_restore_offset
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd3;

  // Token slots
  localparam SLOT_COUNT = 4;
  localparam SLOT_W = 2;
  localparam [2:0] SLOTS = 3'd4;
  localparam PAYLOAD_W = 22;
  localparam [1:0] SLOT_TU = 2'd0;
  localparam [1:0] SLOT_CTU_END = 2'd1;
  localparam [1:0] SLOT_GROUP = 2'd2;

  // Contexts
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_SIGNIFICANCE = 7'd4;
  localparam [`JK_CONTEXT_INDEX_W-1:0] SET_STEP = 7'd18;

  // Result tags
  localparam TAG_W = 11;

  // States
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_INIT = 4'd1;
  localparam [3:0] STATE_TOKEN = 4'd2;
  localparam [3:0] STATE_GROUP = 4'd3;
  localparam [3:0] STATE_FLAG_WAIT = 4'd4;
  localparam [3:0] STATE_SIGNIFICANCE = 4'd5;
  localparam [3:0] STATE_TERMINATE = 4'd6;
  localparam [3:0] STATE_CTU_END = 4'd7;
  localparam [3:0] STATE_CAP = 4'd8;
  localparam [3:0] STATE_DONE = 4'd9;
  localparam [3:0] STATE_HALT = 4'd10;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [                    3:0] state_reg;
  reg  [                    3:0] state_next;

  // Current TU
  reg  [                    1:0] tu_size_reg;
  reg                            tu_chroma_reg;
  reg  [`JK_CONTEXT_INDEX_W-1:0] set_base_reg;
  reg  [                    3:0] last_position_reg;
  reg  [                   63:0] coded_reg;

  // Current group
  reg  [                    5:0] group_reg;
  reg  [                    2:0] group_x_reg;
  reg  [                    2:0] group_y_reg;
  reg                            group_neighbor_reg;
  reg                            group_last_reg;
  reg  [                    3:0] position_reg;
  reg                            position_first_reg;

  // Group after the current one
  reg  [                    5:0] next_group_reg;
  reg  [                    2:0] next_x_reg;
  reg  [                    2:0] next_y_reg;
  reg                            next_neighbor_reg;

  // Significance maps, one per parity of coded group
  reg                            parity_reg;
  reg  [                   15:0] map_reg             [           0:1];

  // Token slots
  reg  [                    1:0] slot_kind_reg       [0:SLOT_COUNT-1];
  reg  [         SLOT_COUNT-1:0] slot_complete_reg;
  reg  [          PAYLOAD_W-1:0] slot_payload_reg    [0:SLOT_COUNT-1];
  wire [             SLOT_W-1:0] slot_head;
  wire [             SLOT_W-1:0] slot_tail;
  wire [               SLOT_W:0] slot_count;

  // ===========================================================================
  // Front end
  // ===========================================================================
  reg                            request_valid;
  reg  [     `JK_BIN_KIND_W-1:0] request_kind;
  wire [`JK_CONTEXT_INDEX_W-1:0] request_context;
  wire                           request_ready;
  wire                           result_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every request of this partition decodes one bin, at bit 0
  wire [                    3:0] result_values;
  wire [                    2:0] result_count;
  // Tokens carry no position, and the partition ends with its tokens
  wire [          `JK_ROW_W-1:0] row;
  wire [       `JK_COLUMN_W-1:0] column;
  wire                           reports_quiet;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           result_error;
  wire [       `JK_STATUS_W-1:0] result_status;
  wire                           allowed;
  wire                           last_ctu;
  wire [                    2:0] cap_headroom;
  wire                           tag_push_ready;
  wire                           tag_valid;
  wire                           decoder_stopped_reg;
  wire [              TAG_W-1:0] tag_data;

  // Result tags, one per accepted request
  reg                            tag_wait;
  reg                            tag_significance;
  reg                            tag_group_end;
  reg                            tag_nonempty;
  reg                            tag_parity;
  reg  [                    3:0] tag_position;

  reg                            ctu_finish;
  wire                           raise_error;
  wire [       `JK_STATUS_W-1:0] raise_status;

  jk_pe_front #(
      .PARTITION      (PARTITION),
      .TAG_W          (TAG_W),
      .STOP_REGISTERED(0)
  ) front (
      .clk(clk),
      .rst_n(rst_n),
      .slice_start(slice_start),
      .slice_first_row(slice_first_row),
      .slice_row_step(slice_row_step),
      .slice_ctus(slice_ctus),
      .frame_columns(frame_columns),
      .bin_cap(bin_cap),
      .stop_valid(stop_valid),
      .stop_row(stop_row),
      .stop_column(stop_column),
      .stop_rank(stop_rank),
      .allowed(allowed),
      .ctu_advance(ctu_finish),
      .cap_reload(ctu_finish),
      .row(row),
      .column(column),
      .last_ctu(last_ctu),
      .cap_headroom(cap_headroom),
      .s_bin_valid(request_valid),
      .s_bin_ready(request_ready),
      .s_bin_kind(request_kind),
      .s_bin_context(request_context),
      .s_bin_count(3'd1),
      .s_bin_tag({
        tag_wait, tag_significance, tag_group_end, tag_nonempty, tag_parity, tag_position, slot_tail
      }),
      .tag_room(tag_push_ready),
      .m_bin_valid(result_valid),
      .m_bin_values(result_values),
      .m_bin_count(result_count),
      .m_bin_error(result_error),
      .m_bin_status(result_status),
      .m_bin_tag(tag_data),
      .in_flight(tag_valid),
      .decoder_stopped(decoder_stopped_reg),
      .report_ctu(ctu_finish),
      .raise(raise_error),
      .raise_status(raise_status),
      .ctu_done_valid(ctu_done_valid),
      .ctu_done_row(ctu_done_row),
      .ctu_done_column(ctu_done_column),
      .error_valid(error_valid),
      .error_status(error_status),
      .error_row(error_row),
      .error_column(error_column),
      .reports_quiet(reports_quiet),
      .bins_decoded(bins_decoded),
      .bank_read_enable(bank_read_enable),
      .bank_read_address(bank_read_address),
      .bank_read_data(bank_read_data),
      .bank_write_enable(bank_write_enable),
      .bank_write_address(bank_write_address),
      .bank_write_data(bank_write_data),
      .bits_window(bits_window),
      .bits_valid(bits_valid),
      .bits_past_end(bits_past_end),
      .bits_poison_window(bits_poison_window),
      .bits_poison_read(bits_poison_read),
      .bits_length_zero(bits_length_zero),
      .bits_at_end(bits_at_end),
      .bits_consume(bits_consume),
      .decoder_settle(decoder_settle),
      .decoder_range(decoder_range),
      .decoder_offset(decoder_offset),
      .decoder_restore_valid(decoder_restore_valid),
      .decoder_restore_range(decoder_restore_range),
      .decoder_restore_offset(decoder_restore_offset)
  );

  wire request_fire = request_valid && request_ready;

  wire result_wait = tag_data[10];
  wire result_significance = tag_data[9];
  wire result_group_end = tag_data[8];
  wire result_nonempty = tag_data[7];
  wire result_parity = tag_data[6];
  wire [3:0] result_position = tag_data[5:2];
  wire [SLOT_W-1:0] result_slot = tag_data[1:0];

  wire result_good = result_valid && !result_error && !decoder_stopped_reg && tag_valid;
  wire result_bad = result_valid && result_error && !decoder_stopped_reg;
  wire result_bin = result_values[0];

  // Map of a group with its last bin in place
  wire [15:0] result_map = map_reg[result_parity] | ({15'd0, result_bin} << result_position);
  wire result_empty = result_good && result_significance && result_group_end &&
      result_nonempty && (result_map == 16'd0);

  // ===========================================================================
  // Stop point and liveness
  // ===========================================================================
  wire working = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE) &&
      (state_reg != STATE_HALT);
  wire failing = result_bad || result_empty;
  wire halt_now = working && (!allowed || failing);
  wire issue_ok = working && allowed && !failing;

  wire wait_result = result_good && result_wait;

  // ===========================================================================
  // Input TU record
  // ===========================================================================
  wire [1:0] in_kind = s_token_data[`JK_TOKEN_KIND_MSB:`JK_TOKEN_KIND_LSB];
  wire [1:0] in_component = s_token_data[`JK_TU_COMPONENT_MSB:`JK_TU_COMPONENT_LSB];
  wire [1:0] in_size = s_token_data[`JK_TU_SIZE_MSB:`JK_TU_SIZE_LSB];
  wire [4:0] in_last_x = s_token_data[`JK_TU_LAST_X_MSB:`JK_TU_LAST_X_LSB];
  wire [4:0] in_last_y = s_token_data[`JK_TU_LAST_Y_MSB:`JK_TU_LAST_Y_LSB];
  wire [PAYLOAD_W-1:0] in_payload = s_token_data[`JK_TU_COMPONENT_MSB:`JK_TU_LAST_Y_LSB];
  wire in_chroma = in_component != `JK_COMPONENT_LUMA;
  wire [5:0] in_last_group;
  wire [3:0] in_last_position;

  // 4 + 18 x set: luma 4x4, 8x8, larger, then chroma 4x4, larger
  reg [`JK_CONTEXT_INDEX_W-1:0] in_set_base;
  always @(*) begin
    if (!in_chroma) begin
      in_set_base = CONTEXT_SIGNIFICANCE + ((in_size == 2'd0) ? 7'd0 :
          (in_size == 2'd1) ? SET_STEP : {SET_STEP[5:0], 1'b0});
    end else begin
      in_set_base = CONTEXT_SIGNIFICANCE + ((in_size == 2'd0) ? 7'd54 : 7'd72);
    end
  end

  // ===========================================================================
  // Group after the current one
  // ===========================================================================
  // Registered every cycle. A flag of 0 resolves to the next group from this
  // copy, which is current because the flag took two cycles to return.
  wire [5:0] follow_group = group_reg - 6'd1;
  wire [2:0] follow_x;
  wire [2:0] follow_y;

  jk_pe_significance_scan scan (
      .last_size    (in_size),
      .last_x       (in_last_x),
      .last_y       (in_last_y),
      .last_group   (in_last_group),
      .last_position(in_last_position),
      .follow_size  (tu_size_reg),
      .follow_group (follow_group),
      .follow_x     (follow_x),
      .follow_y     (follow_y)
  );

  wire [2:0] follow_x_right = follow_x + 3'd1;
  wire [2:0] follow_y_below = follow_y + 3'd1;
  wire follow_right = (follow_x != 3'd7) && coded_reg[{follow_y, follow_x_right}];
  wire follow_below = (follow_y != 3'd7) && coded_reg[{follow_y_below, follow_x}];
  wire follow_neighbor = follow_right || follow_below;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_group_reg    <= 6'd0;
      next_x_reg        <= 3'd0;
      next_y_reg        <= 3'd0;
      next_neighbor_reg <= 1'b0;
    end else begin
      next_group_reg    <= follow_group;
      next_x_reg        <= follow_x;
      next_y_reg        <= follow_y;
      next_neighbor_reg <= follow_neighbor;
    end
  end

  // CTU progress and bin cap
  wire                 cap_spent = cap_headroom == 3'd0;
  wire                 slot_free = slot_count != SLOTS;
  wire [         15:3] current_map = parity_reg ? map_reg[1][15:3] : map_reg[0][15:3];

  // ===========================================================================
  // Context modeler
  // ===========================================================================
  reg  [          3:0] eff_state;
  reg  [          5:0] eff_group;
  reg  [          2:0] eff_group_x;
  reg  [          2:0] eff_group_y;
  reg                  eff_neighbor;
  reg                  eff_last;
  reg                  eff_zero;
  reg  [          3:0] eff_position;
  reg                  eff_first;
  reg                  coded_flag;
  reg                  coded_set;

  reg                  request_wanted;
  reg                  slot_needed;
  reg  [          3:0] issue_state;
  reg                  tu_setup;
  reg                  allocate;
  reg  [          1:0] allocate_kind;
  reg                  allocate_complete;
  reg  [PAYLOAD_W-1:0] allocate_payload;
  reg                  group_start;
  reg  [         15:0] map_initial;
  reg                  raise_cap;

  always @(*) begin
    // Resolve a coded-group flag
    eff_state    = state_reg;
    eff_group    = group_reg;
    eff_group_x  = group_x_reg;
    eff_group_y  = group_y_reg;
    eff_neighbor = group_neighbor_reg;
    eff_last     = group_last_reg;
    eff_zero     = group_reg == 6'd0;
    eff_position = position_reg;
    eff_first    = position_first_reg;
    coded_flag   = 1'b0;
    if (wait_result && (state_reg == STATE_FLAG_WAIT)) begin
      if (result_bin) begin
        coded_flag   = 1'b1;
        eff_state    = STATE_SIGNIFICANCE;
        eff_position = 4'd15;
        eff_first    = 1'b1;
      end else begin
        eff_state    = STATE_GROUP;
        eff_group    = next_group_reg;
        eff_group_x  = next_x_reg;
        eff_group_y  = next_y_reg;
        eff_neighbor = next_neighbor_reg;
        eff_last     = 1'b0;
        eff_zero     = next_group_reg == 6'd0;
      end
    end

    // The last group and group 0 are coded without a flag
    if ((eff_state == STATE_GROUP) && (eff_last || eff_zero) &&
        !(eff_last && (last_position_reg == 4'd0))) begin
      eff_state    = STATE_SIGNIFICANCE;
      eff_position = eff_last ? last_position_reg - 4'd1 : 4'd15;
      eff_first    = 1'b1;
    end
  end

  always @(*) begin
    coded_set = coded_flag;
    map_initial = eff_last ? (16'd1 << last_position_reg) : 16'd0;

    // Request of the resolved state
    request_wanted = 1'b0;
    request_kind = `JK_BIN_CONTEXT;
    tag_wait = 1'b0;
    tag_significance = 1'b0;
    tag_group_end = 1'b0;
    tag_nonempty = 1'b0;
    tag_parity = parity_reg;
    tag_position = eff_position;
    slot_needed = 1'b0;
    issue_state = eff_state;
    tu_setup = 1'b0;
    allocate = 1'b0;
    allocate_kind = SLOT_GROUP;
    allocate_complete = 1'b1;
    allocate_payload = {eff_group, 16'd0};
    group_start = 1'b0;
    raise_cap = 1'b0;
    ctu_finish = 1'b0;
    case (eff_state)
      STATE_INIT: begin
        if (!bits_length_zero) begin
          request_wanted = 1'b1;
          request_kind   = `JK_BIN_INIT;
        end
        issue_state = STATE_TOKEN;
      end
      STATE_TOKEN: begin
        if (s_token_valid && slot_free) begin
          if (in_kind == `JK_TOKEN_CTU_END) begin
            issue_state = (last_ctu && !bits_length_zero) ? STATE_TERMINATE : STATE_CTU_END;
          end else if (in_kind == `JK_TOKEN_TU) begin
            tu_setup         = 1'b1;
            allocate         = 1'b1;
            allocate_kind    = SLOT_TU;
            allocate_payload = in_payload;
            issue_state      = STATE_GROUP;
          end
        end
      end
      STATE_GROUP: begin
        if (eff_last) begin
          // Last position at index 0: the group holds no other bin
          slot_needed      = 1'b1;
          allocate         = 1'b1;
          allocate_payload = {eff_group, 16'd1};
          issue_state      = eff_zero ? STATE_TOKEN : STATE_GROUP;
        end else begin
          request_wanted = 1'b1;
          tag_wait       = 1'b1;
          issue_state    = STATE_FLAG_WAIT;
        end
      end
      STATE_SIGNIFICANCE: begin
        request_wanted   = 1'b1;
        tag_significance = 1'b1;
        tag_group_end    = eff_position == 4'd0;
        tag_nonempty     = !eff_last && !eff_zero;
        tag_parity       = eff_first ? !parity_reg : parity_reg;
        group_start      = eff_first;
        if (eff_position == 4'd0) begin
          slot_needed       = 1'b1;
          allocate          = 1'b1;
          allocate_complete = 1'b0;
          issue_state       = eff_zero ? STATE_TOKEN : STATE_GROUP;
        end else begin
          issue_state = STATE_SIGNIFICANCE;
        end
      end
      STATE_TERMINATE: begin
        request_wanted = 1'b1;
        request_kind   = `JK_BIN_TERMINATE;
        issue_state    = STATE_CTU_END;
      end
      STATE_CTU_END: begin
        if ((!tag_valid || decoder_stopped_reg) && slot_free) begin
          allocate         = 1'b1;
          allocate_kind    = SLOT_CTU_END;
          allocate_payload = {PAYLOAD_W{1'b0}};
          ctu_finish       = 1'b1;
          issue_state      = last_ctu ? STATE_DONE : STATE_TOKEN;
        end
      end
      STATE_CAP: begin
        if (!tag_valid) begin
          raise_cap   = 1'b1;
          issue_state = STATE_HALT;
        end
      end
      default: begin
      end
    endcase

    // Bin cap
    if (request_wanted && (request_kind != `JK_BIN_INIT) && cap_spent) begin
      request_wanted = 1'b0;
      slot_needed    = 1'b0;
      allocate       = 1'b0;
      group_start    = 1'b0;
      issue_state    = STATE_CAP;
    end

    // Issue
    request_valid = issue_ok && request_wanted && (!slot_needed || slot_free) && tag_push_ready;
    if (!issue_ok) begin
      state_next = halt_now ? STATE_HALT : state_reg;
    end else if (request_wanted && !(request_valid && request_ready)) begin
      state_next = eff_state;
    end else if (slot_needed && !slot_free) begin
      state_next = eff_state;
    end else begin
      state_next = issue_state;
    end
    if (!issue_ok || (request_wanted && !(request_valid && request_ready)) ||
        (slot_needed && !slot_free)) begin
      tu_setup    = 1'b0;
      allocate    = 1'b0;
      group_start = 1'b0;
    end
    if (!issue_ok) begin
      raise_cap  = 1'b0;
      ctu_finish = 1'b0;
      coded_set  = 1'b0;
    end
  end

  // ===========================================================================
  // Request context
  // ===========================================================================
  // The context is formed from the registers alone, for the current group
  // and for the group after it, and a coded-group flag returning this cycle
  // only selects between the two. The flag result and the state resolution
  // above are thus kept off the bank address, which feeds the bank's
  // forwarding compare. The state decodes come from copies of their own, so
  // that the FSM's state register does not load these selects.
  (* dont_touch = "true" *)
  reg significance_state_reg;
  (* dont_touch = "true" *)
  reg flag_wait_state_reg;

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      significance_state_reg <= 1'b0;
      flag_wait_state_reg    <= 1'b0;
    end else begin
      significance_state_reg <= state_next == STATE_SIGNIFICANCE;
      flag_wait_state_reg    <= state_next == STATE_FLAG_WAIT;
    end
  end

  wire group_zero = group_reg == 6'd0;
  wire next_zero = next_group_reg == 6'd0;

  // Flag at the current position of the group
  wire [`JK_CONTEXT_INDEX_W-1:0] position_context;

  jk_pe_significance_template position_template (
      .set_base     (set_base_reg),
      .neighbor     (group_neighbor_reg),
      .group_zero   (group_zero),
      .first        (position_first_reg),
      .flag_position(position_reg),
      .group_map    (current_map),
      .flag_context (position_context)
  );

  // First flag of the current group: the one below the last position in the
  // last group, at position 15 in the others and after a flag of 1
  wire entry_significance = (group_last_reg || group_zero) &&
      !(group_last_reg && (last_position_reg == 4'd0));
  wire [3:0] entry_position = (group_last_reg && !flag_wait_state_reg) ?
      last_position_reg - 4'd1 : 4'd15;
  wire [`JK_CONTEXT_INDEX_W-1:0] entry_context;

  jk_pe_significance_template entry_template (
      .set_base     (set_base_reg),
      .neighbor     (group_neighbor_reg),
      .group_zero   (group_zero),
      .first        (1'b1),
      .flag_position(entry_position),
      .group_map    (current_map),
      .flag_context (entry_context)
  );

  wire [`JK_CONTEXT_INDEX_W-1:0] current_context = significance_state_reg ? position_context :
      (flag_wait_state_reg || entry_significance) ? entry_context :
      {5'd0, tu_chroma_reg, group_neighbor_reg};

  // Group after a flag of 0: its first flag when it is group 0, else its own
  // coded-group flag
  wire [`JK_CONTEXT_INDEX_W-1:0] next_significance;

  jk_pe_significance_template next_template (
      .set_base     (set_base_reg),
      .neighbor     (next_neighbor_reg),
      .group_zero   (1'b1),
      .first        (1'b1),
      .flag_position(4'd15),
      .group_map    (current_map),
      .flag_context (next_significance)
  );

  wire [`JK_CONTEXT_INDEX_W-1:0] next_context = next_zero ? next_significance :
      {5'd0, tu_chroma_reg, next_neighbor_reg};

  assign request_context = (flag_wait_state_reg && wait_result && !result_bin) ? next_context :
      current_context;

  // A group's end passes to the group after it, or ends the TU
  wire group_end = allocate && (allocate_kind == SLOT_GROUP);

  assign s_token_ready = ((state_reg == STATE_DONE) || (state_reg == STATE_HALT)) ||
      ((eff_state == STATE_TOKEN) && issue_ok && slot_free);

  // ===========================================================================
  // FSM registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (slice_start) begin
      state_reg <= STATE_INIT;
    end else begin
      state_reg <= state_next;
    end
  end

  // TU and group
  wire position_step = request_fire && (eff_state == STATE_SIGNIFICANCE);
  always @(posedge clk) begin
    if (!rst_n) begin
      tu_size_reg        <= 2'd0;
      tu_chroma_reg      <= 1'b0;
      set_base_reg       <= CONTEXT_SIGNIFICANCE;
      last_position_reg  <= 4'd0;
      coded_reg          <= 64'd0;
      group_reg          <= 6'd0;
      group_x_reg        <= 3'd0;
      group_y_reg        <= 3'd0;
      group_neighbor_reg <= 1'b0;
      group_last_reg     <= 1'b0;
      position_reg       <= 4'd0;
      position_first_reg <= 1'b0;
    end else begin
      if (tu_setup) begin
        tu_size_reg        <= in_size;
        tu_chroma_reg      <= in_chroma;
        set_base_reg       <= in_set_base;
        last_position_reg  <= in_last_position;
        coded_reg          <= 64'd1 << {in_last_y[4:2], in_last_x[4:2]};
        group_reg          <= in_last_group;
        group_x_reg        <= in_last_x[4:2];
        group_y_reg        <= in_last_y[4:2];
        group_neighbor_reg <= 1'b0;
        group_last_reg     <= 1'b1;
      end else if (group_end) begin
        group_reg          <= follow_group;
        group_x_reg        <= follow_x;
        group_y_reg        <= follow_y;
        group_neighbor_reg <= follow_neighbor;
        group_last_reg     <= 1'b0;
      end else begin
        group_reg          <= eff_group;
        group_x_reg        <= eff_group_x;
        group_y_reg        <= eff_group_y;
        group_neighbor_reg <= eff_neighbor;
        group_last_reg     <= eff_last;
      end
      if (coded_set) begin
        coded_reg[{group_y_reg, group_x_reg}] <= 1'b1;
      end
      position_reg       <= position_step ? eff_position - 4'd1 : eff_position;
      position_first_reg <= eff_first && !position_step;
    end
  end

  // Maps: a group's first request flips the parity and clears its map, which
  // wins over a late result of the group two before it.
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      parity_reg <= 1'b0;
      map_reg[0] <= 16'd0;
      map_reg[1] <= 16'd0;
    end else begin
      if (result_good && result_significance) begin
        map_reg[result_parity] <= result_map;
      end
      if (group_start) begin
        parity_reg           <= !parity_reg;
        map_reg[!parity_reg] <= map_initial;
      end
    end
  end

  // ===========================================================================
  // Token slots
  // ===========================================================================
  // Slots are taken in syntax order; a group's slot is filled when its last
  // significance bin returns, after later TU records may already be complete.
  wire halted = state_reg == STATE_HALT;

  jk_pe_slot_ring #(
      .SLOT_W(SLOT_W)
  ) ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_start  (slice_start),
      .halted       (halted),
      .allocate     (allocate),
      .slot_complete(slot_complete_reg),
      .slot_head    (slot_head),
      .slot_tail    (slot_tail),
      .slot_count   (slot_count),
      .head_valid   (m_token_valid),
      .head_ready   (m_token_ready)
  );

  integer index;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      slot_complete_reg <= {SLOT_COUNT{1'b0}};
      for (index = 0; index < SLOT_COUNT; index = index + 1) begin
        slot_kind_reg[index]    <= SLOT_TU;
        slot_payload_reg[index] <= {PAYLOAD_W{1'b0}};
      end
    end else begin
      for (index = 0; index < SLOT_COUNT; index = index + 1) begin
        if (allocate && (slot_tail == index[SLOT_W-1:0])) begin
          slot_kind_reg[index]     <= allocate_kind;
          slot_complete_reg[index] <= allocate_complete;
          slot_payload_reg[index]  <= allocate_payload;
        end
        if (result_good && result_group_end && !result_empty &&
            (result_slot == index[SLOT_W-1:0])) begin
          slot_payload_reg[index][15:0] <= result_map;
          slot_complete_reg[index]      <= 1'b1;
        end
      end
    end
  end

  wire [            1:0] head_kind = slot_kind_reg[slot_head];
  wire [  PAYLOAD_W-1:0] head_payload = slot_payload_reg[slot_head];
  reg  [`JK_TOKEN_W-1:0] head_token;
  always @(*) begin
    case (head_kind)
      SLOT_TU:      head_token = {`JK_TOKEN_TU, `JK_RECORD_TU, head_payload, 38'd0};
      SLOT_CTU_END: head_token = {`JK_TOKEN_CTU_END, 64'd0};
      default:      head_token = {`JK_TOKEN_GROUP, 42'd0, head_payload};
    endcase
  end

  assign m_token_data = head_token;

  // ===========================================================================
  // Reports
  // ===========================================================================
  assign raise_error = (working && allowed && failing) || raise_cap;
  assign raise_status = result_bad ? result_status : result_empty ? `JK_STATUS_SYNTAX :
      `JK_STATUS_BINCAP;

  assign slice_done = ((state_reg == STATE_DONE) || halted) && (slot_count == 3'd0) && !tag_valid;

endmodule

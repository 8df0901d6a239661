// =============================================================================
// jk_pe_transform.v
// Partition 2: transform trees, coded-block flags, last positions
// =============================================================================

`include "jk_defs.vh"

module jk_pe_transform (
    input  wire                           clk,
    input  wire                           rst_n,
    // Slice
    input  wire                           slice_start,
    input  wire [          `JK_ROW_W-1:0] slice_first_row,
    input  wire [                    3:0] slice_row_step,
    input  wire [                   13:0] slice_ctus,
    input  wire [                    7:0] frame_columns,
    /* verilator lint_off UNUSEDSIGNAL */
    // Common partition ports; the CU descriptors already carry the geometry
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
    // CU descriptors in, TU descriptors out
    input  wire                           s_cu_valid,
    output wire                           s_cu_ready,
    input  wire [      `JK_CU_DESC_W-1:0] s_cu_data,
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
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd2;

  // Token slots
  localparam SLOT_W = 2;
  localparam [2:0] SLOTS = 3'd4;
  localparam PAYLOAD_W = 22;

  // Contexts
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_ROOT_CBF = 7'd0;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_CBF_LUMA = 7'd4;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_CBF_CB = 7'd6;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_CBF_CR = 7'd7;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_LAST_X_LUMA = 7'd8;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_LAST_Y_LUMA = 7'd22;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_LAST_X_CHROMA = 7'd36;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_LAST_Y_CHROMA = 7'd50;

  // Result tags
  localparam [2:0] TAG_PLAIN = 3'd0;
  localparam [2:0] TAG_CBF_CB = 3'd1;
  localparam [2:0] TAG_SUFFIX_X = 3'd2;
  localparam [2:0] TAG_SUFFIX_Y = 3'd3;
  localparam TAG_W = 7;

  // States
  `include "jk_pe_transform_states.vh"

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Context offset of the last-position prefix for a TU of 4 << size
  function [`JK_CONTEXT_INDEX_W-1:0] prefix_offset;
    input [1:0] size;
    begin
      case (size)
        2'd0:    prefix_offset = 7'd0;
        2'd1:    prefix_offset = 7'd2;
        2'd2:    prefix_offset = 7'd5;
        default: prefix_offset = 7'd9;
      endcase
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [                    4:0] state_reg;
  reg  [                    4:0] state_next;

  reg                            cbf_cb_reg;

  // Current CU and transform node
  wire [                    1:0] cu_size;
  wire                           cu_last;
  wire [                    7:0] node_z;
  reg  [                    7:0] node_z_next;
  wire [                    1:0] node_size;
  reg  [                    1:0] node_size_next;
  wire [                    1:0] component;
  reg  [                    1:0] component_next;
  wire [                    2:0] prefix_bin;
  reg  [                    2:0] prefix_bin_next;
  wire [                    2:0] prefix_x;
  reg  [                    2:0] prefix_x_next;
  wire [                    2:0] prefix_y;
  reg  [                    2:0] prefix_y_next;
  wire                           cbf_cr;
  reg                            cbf_cr_next;
  wire [             SLOT_W-1:0] tu_slot;
  wire [                    1:0] cu_first_size;
  wire                           tree_end;
  wire                           node_depth_zero;
  wire [                    7:0] node_next_z;
  wire [                    1:0] node_next_size;
  wire [                    2:0] prefix_limit;
  wire [          PAYLOAD_W-1:0] tu_payload;

  // Token slots
  wire [             SLOT_W-1:0] slot_tail;
  wire [                    2:0] slot_count;

  // ===========================================================================
  // Front end
  // ===========================================================================
  reg                            request_valid;
  reg  [     `JK_BIN_KIND_W-1:0] request_kind;
  reg  [`JK_CONTEXT_INDEX_W-1:0] request_context;
  reg  [                    2:0] request_count;
  wire                           request_ready;
  wire                           result_valid;
  wire [                    3:0] result_values;
  wire [                    2:0] result_count;
  wire                           result_error;
  wire [       `JK_STATUS_W-1:0] result_status;
  wire                           allowed;
  wire                           last_ctu;
  wire [                    2:0] cap_headroom;
  /* verilator lint_off UNUSEDSIGNAL */
  // Tokens carry no position, and the partition ends with its tokens
  wire [          `JK_ROW_W-1:0] row;
  wire [       `JK_COLUMN_W-1:0] column;
  wire                           reports_quiet;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           tag_push_ready;
  wire                           tag_valid;
  wire                           decoder_stopped_reg;
  wire [              TAG_W-1:0] tag_data;

  // Result tags, one per accepted request
  reg                            tag_wait;
  reg  [                    2:0] tag_kind;
  reg                            tag_complete;

  reg                            ctu_finish;
  wire                           raise;
  wire [       `JK_STATUS_W-1:0] raise_status;

  jk_pe_front #(
      .PARTITION      (PARTITION),
      .TAG_W          (TAG_W),
      .STOP_REGISTERED(0)
  ) front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slice_start           (slice_start),
      .slice_first_row       (slice_first_row),
      .slice_row_step        (slice_row_step),
      .slice_ctus            (slice_ctus),
      .frame_columns         (frame_columns),
      .bin_cap               (bin_cap),
      .stop_valid            (stop_valid),
      .stop_row              (stop_row),
      .stop_column           (stop_column),
      .stop_rank             (stop_rank),
      .allowed               (allowed),
      .ctu_advance           (ctu_finish),
      .cap_reload            (ctu_finish),
      .row                   (row),
      .column                (column),
      .last_ctu              (last_ctu),
      .cap_headroom          (cap_headroom),
      .s_bin_valid           (request_valid),
      .s_bin_ready           (request_ready),
      .s_bin_kind            (request_kind),
      .s_bin_context         (request_context),
      .s_bin_count           (request_count),
      .s_bin_tag             ({tag_wait, tag_kind, tag_complete, tu_slot}),
      .tag_room              (tag_push_ready),
      .m_bin_valid           (result_valid),
      .m_bin_values          (result_values),
      .m_bin_count           (result_count),
      .m_bin_error           (result_error),
      .m_bin_status          (result_status),
      .m_bin_tag             (tag_data),
      .in_flight             (tag_valid),
      .decoder_stopped       (decoder_stopped_reg),
      .report_ctu            (ctu_finish),
      .raise                 (raise),
      .raise_status          (raise_status),
      .ctu_done_valid        (ctu_done_valid),
      .ctu_done_row          (ctu_done_row),
      .ctu_done_column       (ctu_done_column),
      .error_valid           (error_valid),
      .error_status          (error_status),
      .error_row             (error_row),
      .error_column          (error_column),
      .reports_quiet         (reports_quiet),
      .bins_decoded          (bins_decoded),
      .bank_read_enable      (bank_read_enable),
      .bank_read_address     (bank_read_address),
      .bank_read_data        (bank_read_data),
      .bank_write_enable     (bank_write_enable),
      .bank_write_address    (bank_write_address),
      .bank_write_data       (bank_write_data),
      .bits_window           (bits_window),
      .bits_valid            (bits_valid),
      .bits_past_end         (bits_past_end),
      .bits_poison_window    (bits_poison_window),
      .bits_poison_read      (bits_poison_read),
      .bits_length_zero      (bits_length_zero),
      .bits_at_end           (bits_at_end),
      .bits_consume          (bits_consume),
      .decoder_settle        (decoder_settle),
      .decoder_range         (decoder_range),
      .decoder_offset        (decoder_offset),
      .decoder_restore_valid (decoder_restore_valid),
      .decoder_restore_range (decoder_restore_range),
      .decoder_restore_offset(decoder_restore_offset)
  );

  wire result_wait = tag_data[6];
  wire [2:0] result_kind = tag_data[5:3];
  wire result_complete = tag_data[2];
  wire [SLOT_W-1:0] result_slot = tag_data[1:0];

  wire result_good = result_valid && !result_error && !decoder_stopped_reg;
  wire result_bad = result_valid && result_error && !decoder_stopped_reg;
  wire result_bin = result_values[0];
  wire [3:0] result_mask = (4'd1 << result_count) - 4'd1;
  wire [4:0] result_field = {1'b0, result_values & result_mask};

  // ===========================================================================
  // Stop point and liveness
  // ===========================================================================
  wire working = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE) &&
      (state_reg != STATE_HALT);
  wire halt_now = working && (!allowed || result_bad);
  wire issue_ok = working && allowed && !result_bad;

  // Results the FSM waits for
  wire wait_result = result_good && tag_valid && result_wait;

  // CU descriptor fields at the input
  wire [1:0] in_cu_size = s_cu_data[`JK_CU_DESC_SIZE_MSB:`JK_CU_DESC_SIZE_LSB];
  wire in_cu_skip = s_cu_data[`JK_CU_DESC_SKIP];
  wire in_cu_intra = s_cu_data[`JK_CU_DESC_INTRA];
  wire in_cu_last = s_cu_data[`JK_CU_DESC_LAST];
  wire [1:0] in_cu_first_size = (in_cu_size == 2'd3) ? 2'd3 : in_cu_size + 2'd1;

  // CTU progress
  wire [4:0] cu_done_state = !cu_last ? STATE_CU :
      (last_ctu && !bits_length_zero) ? STATE_TERMINATE : STATE_CTU_END;

  // Token slots
  wire slot_free = slot_count != SLOTS;

  // A skip CU needs no bin; with the cap spent a coded one goes to BINCAP
  wire cu_pop_ok = (request_ready && tag_push_ready) || (cap_headroom == 3'd0);

  // ===========================================================================
  // Context modeler
  // ===========================================================================
  // A waiting state first takes the result of its bin; the state it resolves
  // to then issues its request in the same cycle.
  wire [4:0] eff_state;
  wire [7:0] eff_node_z;
  wire [1:0] eff_node_size;
  wire [1:0] eff_component;
  wire [2:0] eff_prefix_bin;
  wire [2:0] eff_prefix_x;
  wire [2:0] eff_prefix_y;
  wire eff_cbf_cr;
  wire tu_write_resolved;
  reg tu_write;
  wire tu_finished;
  wire [4:0] after_state;
  wire [7:0] after_node_z;
  wire [1:0] after_node_size;
  wire [1:0] after_component;
  reg [1:0] eff_tu_size;

  reg [2:0] request_bins;
  reg request_wanted;
  reg slot_needed;
  reg [4:0] issue_state;
  reg cu_take;
  reg allocate;
  reg allocate_end;
  reg raise_cap;
  reg cap_stop;

  // Waiting state resolved by its result
  jk_pe_transform_resolve resolve (
      .state          (state_reg),
      .wait_result    (wait_result),
      .result_bin     (result_bin),
      .cu_first_size  (cu_first_size),
      .cu_done_state  (cu_done_state),
      .tree_end       (tree_end),
      .node_z         (node_z),
      .node_size      (node_size),
      .node_next_z    (node_next_z),
      .node_next_size (node_next_size),
      .component      (component),
      .prefix_bin     (prefix_bin),
      .prefix_limit   (prefix_limit),
      .prefix_x       (prefix_x),
      .prefix_y       (prefix_y),
      .cbf_cb         (cbf_cb_reg),
      .cbf_cr         (cbf_cr),
      .eff_state      (eff_state),
      .eff_node_z     (eff_node_z),
      .eff_node_size  (eff_node_size),
      .eff_component  (eff_component),
      .eff_prefix_bin (eff_prefix_bin),
      .eff_prefix_x   (eff_prefix_x),
      .eff_prefix_y   (eff_prefix_y),
      .eff_cbf_cr     (eff_cbf_cr),
      .tu_write       (tu_write_resolved),
      .tu_finished    (tu_finished),
      .after_state    (after_state),
      .after_node_z   (after_node_z),
      .after_node_size(after_node_size),
      .after_component(after_component)
  );

  always @(*) begin
    // Request of the resolved state
    tu_write        = tu_write_resolved;
    eff_tu_size     = (eff_component == `JK_COMPONENT_LUMA) ? eff_node_size : cu_size;
    request_wanted  = 1'b0;
    request_kind    = `JK_BIN_CONTEXT;
    request_context = 7'd0;
    request_count   = 3'd1;
    tag_wait        = 1'b0;
    tag_kind        = TAG_PLAIN;
    tag_complete    = 1'b0;
    slot_needed     = 1'b0;
    issue_state     = eff_state;
    cu_take         = 1'b0;
    allocate        = 1'b0;
    allocate_end    = 1'b0;
    raise_cap       = 1'b0;
    ctu_finish      = 1'b0;
    node_z_next     = eff_node_z;
    node_size_next  = eff_node_size;
    component_next  = eff_component;
    prefix_bin_next = eff_prefix_bin;
    case (eff_state)
      STATE_INIT: begin
        if (bits_length_zero) begin
          issue_state = STATE_CU;
        end else begin
          request_wanted = 1'b1;
          request_kind   = `JK_BIN_INIT;
          request_count  = 3'd0;
          issue_state    = STATE_CU;
        end
      end
      STATE_CU: begin
        if (s_cu_valid && cu_pop_ok) begin
          cu_take = 1'b1;
          if (in_cu_skip) begin
            issue_state = in_cu_last ? ((last_ctu && !bits_length_zero) ? STATE_TERMINATE :
                STATE_CTU_END) : STATE_CU;
          end else if (!in_cu_intra) begin
            request_wanted  = 1'b1;
            request_context = CONTEXT_ROOT_CBF;
            tag_wait        = 1'b1;
            issue_state     = STATE_ROOT_WAIT;
          end else begin
            request_wanted  = 1'b1;
            request_context = {5'd0, in_cu_first_size};
            tag_wait        = 1'b1;
            node_z_next     = 8'd0;
            node_size_next  = in_cu_first_size;
            issue_state     = STATE_SPLIT_WAIT;
          end
        end
      end
      STATE_NODE: begin
        request_wanted = 1'b1;
        tag_wait       = 1'b1;
        if (eff_node_size != 2'd0) begin
          request_context = {5'd0, eff_node_size};
          issue_state     = STATE_SPLIT_WAIT;
        end else begin
          request_context = CONTEXT_CBF_LUMA;
          issue_state     = STATE_CBF_LUMA_WAIT;
        end
      end
      STATE_CBF_LUMA: begin
        request_wanted  = 1'b1;
        request_context = CONTEXT_CBF_LUMA + {6'd0, node_depth_zero};
        tag_wait        = 1'b1;
        issue_state     = STATE_CBF_LUMA_WAIT;
      end
      STATE_CBF_CB: begin
        request_wanted  = 1'b1;
        request_context = CONTEXT_CBF_CB;
        tag_kind        = TAG_CBF_CB;
        issue_state     = STATE_CBF_CR;
      end
      STATE_CBF_CR: begin
        request_wanted  = 1'b1;
        request_context = CONTEXT_CBF_CR;
        tag_wait        = 1'b1;
        issue_state     = STATE_CBF_CR_WAIT;
      end
      STATE_PREFIX_X: begin
        request_wanted = 1'b1;
        request_context = ((eff_component == `JK_COMPONENT_LUMA) ? CONTEXT_LAST_X_LUMA :
            CONTEXT_LAST_X_CHROMA) + prefix_offset(eff_tu_size) + {4'd0, eff_prefix_bin};
        tag_wait = 1'b1;
        slot_needed = eff_prefix_bin == 3'd0;
        allocate = eff_prefix_bin == 3'd0;
        issue_state = STATE_PREFIX_X_WAIT;
      end
      STATE_PREFIX_Y: begin
        request_wanted = 1'b1;
        request_context = ((eff_component == `JK_COMPONENT_LUMA) ? CONTEXT_LAST_Y_LUMA :
            CONTEXT_LAST_Y_CHROMA) + prefix_offset(eff_tu_size) + {4'd0, eff_prefix_bin};
        tag_wait = 1'b1;
        issue_state = STATE_PREFIX_Y_WAIT;
      end
      STATE_SUFFIX_X: begin
        request_wanted = 1'b1;
        request_kind   = `JK_BIN_BYPASS;
        request_count  = eff_prefix_x - 3'd1;
        tag_kind       = TAG_SUFFIX_X;
        tag_complete   = eff_prefix_y < 3'd2;
        issue_state    = (eff_prefix_y >= 3'd2) ? STATE_SUFFIX_Y : after_state;
        if (eff_prefix_y < 3'd2) begin
          node_z_next    = after_node_z;
          node_size_next = after_node_size;
          component_next = after_component;
        end
      end
      STATE_SUFFIX_Y: begin
        request_wanted = 1'b1;
        request_kind   = `JK_BIN_BYPASS;
        request_count  = eff_prefix_y - 3'd1;
        tag_kind       = TAG_SUFFIX_Y;
        tag_complete   = 1'b1;
        issue_state    = after_state;
        node_z_next    = after_node_z;
        node_size_next = after_node_size;
        component_next = after_component;
      end
      STATE_TERMINATE: begin
        request_wanted = 1'b1;
        request_kind   = `JK_BIN_TERMINATE;
        issue_state    = STATE_CTU_END;
      end
      STATE_CTU_END: begin
        if ((!tag_valid || decoder_stopped_reg) && slot_free) begin
          allocate     = 1'b1;
          allocate_end = 1'b1;
          ctu_finish   = 1'b1;
          issue_state  = last_ctu ? STATE_DONE : STATE_CU;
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

    // Bin cap: a bypass request is cut at the cap so the error falls on its bin
    request_bins = (request_kind == `JK_BIN_INIT) ? 3'd0 :
        (request_kind == `JK_BIN_BYPASS) ? request_count : 3'd1;
    cap_stop = request_wanted && (request_bins > cap_headroom);
    if (cap_stop) begin
      slot_needed  = 1'b0;
      allocate     = 1'b0;
      tag_wait     = 1'b0;
      tag_kind     = TAG_PLAIN;
      tag_complete = 1'b0;
      if ((request_kind == `JK_BIN_BYPASS) && (cap_headroom != 3'd0)) begin
        request_count = cap_headroom;
        request_bins  = cap_headroom;
      end else begin
        request_wanted = 1'b0;
      end
      issue_state = STATE_CAP;
    end

    // Issue
    request_valid = issue_ok && request_wanted && (!slot_needed || slot_free) && tag_push_ready;
    if (!issue_ok) begin
      state_next = halt_now ? STATE_HALT : state_reg;
    end else if (request_wanted) begin
      state_next = request_valid && request_ready ? issue_state : eff_state;
    end else if ((eff_state == STATE_CU) && !cu_take) begin
      state_next = STATE_CU;
    end else begin
      state_next = issue_state;
    end
    if (!issue_ok || (request_wanted && !(request_valid && request_ready))) begin
      cu_take         = 1'b0;
      allocate        = 1'b0;
      allocate_end    = 1'b0;
      node_z_next     = eff_node_z;
      node_size_next  = eff_node_size;
      component_next  = eff_component;
      prefix_bin_next = eff_prefix_bin;
    end
    if (!issue_ok) begin
      raise_cap  = 1'b0;
      ctu_finish = 1'b0;
      tu_write   = 1'b0;
    end
    prefix_x_next = eff_prefix_x;
    prefix_y_next = eff_prefix_y;
    cbf_cr_next   = eff_cbf_cr;
  end

  assign s_cu_ready = ((state_reg == STATE_DONE) || (state_reg == STATE_HALT)) ||
      ((eff_state == STATE_CU) && issue_ok && cu_pop_ok);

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

  // ===========================================================================
  // Current CU and transform node
  // ===========================================================================
  jk_pe_transform_node node (
      .clk            (clk),
      .rst_n          (rst_n),
      .cu_take        (cu_take),
      .cu_x_in        (s_cu_data[`JK_CU_DESC_X_MSB:`JK_CU_DESC_X_LSB]),
      .cu_y_in        (s_cu_data[`JK_CU_DESC_Y_MSB:`JK_CU_DESC_Y_LSB]),
      .cu_size_in     (in_cu_size),
      .cu_last_in     (in_cu_last),
      .node_z_next    (node_z_next),
      .node_size_next (node_size_next),
      .component_next (component_next),
      .prefix_bin_next(prefix_bin_next),
      .prefix_x_next  (prefix_x_next),
      .prefix_y_next  (prefix_y_next),
      .cbf_cr_next    (cbf_cr_next),
      .tu_slot_load   (allocate && !allocate_end),
      .slot_tail      (slot_tail),
      .payload_x      (eff_prefix_x),
      .payload_y      (eff_prefix_y),
      .cu_size        (cu_size),
      .cu_last        (cu_last),
      .cu_first_size  (cu_first_size),
      .node_z         (node_z),
      .node_size      (node_size),
      .component      (component),
      .prefix_bin     (prefix_bin),
      .prefix_x       (prefix_x),
      .prefix_y       (prefix_y),
      .cbf_cr         (cbf_cr),
      .tu_slot        (tu_slot),
      .tree_end       (tree_end),
      .node_depth_zero(node_depth_zero),
      .node_next_z    (node_next_z),
      .node_next_size (node_next_size),
      .prefix_limit   (prefix_limit),
      .tu_payload     (tu_payload)
  );

  // cbf_cb returns ahead of cbf_cr, which is the one the FSM waits for
  always @(posedge clk) begin
    if (!rst_n) begin
      cbf_cb_reg <= 1'b0;
    end else if (result_good && tag_valid && (result_kind == TAG_CBF_CB)) begin
      cbf_cb_reg <= result_bin;
    end
  end

  // ===========================================================================
  // Token slots
  // ===========================================================================
  wire halted = state_reg == STATE_HALT;
  wire result_fill = result_good && tag_valid;

  jk_pe_transform_slots slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_start  (slice_start),
      .halted       (halted),
      .allocate     (allocate),
      .allocate_end (allocate_end),
      .slot_tail    (slot_tail),
      .slot_count   (slot_count),
      .tu_write     (tu_write),
      .tu_slot      (tu_slot),
      .tu_payload   (tu_payload),
      .tu_finished  (tu_finished),
      .fill_valid   (result_fill),
      .fill_slot    (result_slot),
      .fill_x       (result_kind == TAG_SUFFIX_X),
      .fill_y       (result_kind == TAG_SUFFIX_Y),
      .fill_complete(result_complete),
      .fill_field   (result_field),
      .m_token_valid(m_token_valid),
      .m_token_ready(m_token_ready),
      .m_token_data (m_token_data)
  );

  // ===========================================================================
  // Reports
  // ===========================================================================
  assign raise = (working && allowed && result_bad) || raise_cap;
  assign raise_status = result_bad ? result_status : `JK_STATUS_BINCAP;

  assign slice_done = ((state_reg == STATE_DONE) || halted) && (slot_count == 3'd0) && !tag_valid;

endmodule

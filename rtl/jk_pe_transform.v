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
    output wire [                    5:0] bits_consume
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd2;

  // Token slots
  localparam SLOT_COUNT = 4;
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
  localparam [4:0] STATE_IDLE = 5'd0;
  localparam [4:0] STATE_INIT = 5'd1;
  localparam [4:0] STATE_CU = 5'd2;
  localparam [4:0] STATE_ROOT_WAIT = 5'd3;
  localparam [4:0] STATE_NODE = 5'd4;
  localparam [4:0] STATE_SPLIT_WAIT = 5'd5;
  localparam [4:0] STATE_CBF_LUMA = 5'd6;
  localparam [4:0] STATE_CBF_LUMA_WAIT = 5'd7;
  localparam [4:0] STATE_CBF_CB = 5'd8;
  localparam [4:0] STATE_CBF_CR = 5'd9;
  localparam [4:0] STATE_CBF_CR_WAIT = 5'd10;
  localparam [4:0] STATE_PREFIX_X = 5'd11;
  localparam [4:0] STATE_PREFIX_X_WAIT = 5'd12;
  localparam [4:0] STATE_PREFIX_Y = 5'd13;
  localparam [4:0] STATE_PREFIX_Y_WAIT = 5'd14;
  localparam [4:0] STATE_SUFFIX_X = 5'd15;
  localparam [4:0] STATE_SUFFIX_Y = 5'd16;
  localparam [4:0] STATE_TERMINATE = 5'd17;
  localparam [4:0] STATE_CTU_END = 5'd18;
  localparam [4:0] STATE_CAP = 5'd19;
  localparam [4:0] STATE_DONE = 5'd20;
  localparam [4:0] STATE_HALT = 5'd21;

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

  // Coordinate of a prefix before its suffix
  function [4:0] prefix_base;
    input [2:0] prefix;
    begin
      prefix_base = (prefix < 3'd2) ? {2'b00, prefix} : (5'd1 << (prefix - 3'd1));
    end
  endfunction

  // Largest node size code whose grid the z index is aligned to
  function [1:0] z_alignment;
    input [5:0] z;
    begin
      if (z[5:0] == 6'd0) z_alignment = 2'd3;
      else if (z[3:0] == 4'd0) z_alignment = 2'd2;
      else if (z[1:0] == 2'd0) z_alignment = 2'd1;
      else z_alignment = 2'd0;
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [                    4:0] state_reg;
  reg  [                    4:0] state_next;

  // Current CU
  reg  [                    2:0] cu_x_reg;
  reg  [                    2:0] cu_y_reg;
  reg  [                    1:0] cu_size_reg;
  reg                            cu_last_reg;

  // Transform node and last position
  reg  [                    7:0] node_z_reg;
  reg  [                    7:0] node_z_next;
  reg  [                    1:0] node_size_reg;
  reg  [                    1:0] node_size_next;
  reg  [                    1:0] component_reg;
  reg  [                    1:0] component_next;
  reg  [                    2:0] prefix_bin_reg;
  reg  [                    2:0] prefix_bin_next;
  reg  [                    2:0] prefix_x_reg;
  reg  [                    2:0] prefix_x_next;
  reg  [                    2:0] prefix_y_reg;
  reg  [                    2:0] prefix_y_next;
  reg                            cbf_cb_reg;
  reg                            cbf_cr_reg;
  reg                            cbf_cr_next;
  reg  [             SLOT_W-1:0] tu_slot_reg;

  // Token slots
  reg  [         SLOT_COUNT-1:0] slot_end_reg;
  reg  [         SLOT_COUNT-1:0] slot_complete_reg;
  reg  [          PAYLOAD_W-1:0] slot_payload_reg    [0:SLOT_COUNT-1];
  reg  [             SLOT_W-1:0] slot_head_reg;
  reg  [             SLOT_W-1:0] slot_tail_reg;
  reg  [                    2:0] slot_count_reg;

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
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_start       (slice_start),
      .slice_first_row   (slice_first_row),
      .slice_row_step    (slice_row_step),
      .slice_ctus        (slice_ctus),
      .frame_columns     (frame_columns),
      .bin_cap           (bin_cap),
      .stop_valid        (stop_valid),
      .stop_row          (stop_row),
      .stop_column       (stop_column),
      .stop_rank         (stop_rank),
      .allowed           (allowed),
      .ctu_advance       (ctu_finish),
      .cap_reload        (ctu_finish),
      .row               (row),
      .column            (column),
      .last_ctu          (last_ctu),
      .cap_headroom      (cap_headroom),
      .s_bin_valid       (request_valid),
      .s_bin_ready       (request_ready),
      .s_bin_kind        (request_kind),
      .s_bin_context     (request_context),
      .s_bin_count       (request_count),
      .s_bin_tag         ({tag_wait, tag_kind, tag_complete, tu_slot_reg}),
      .tag_room          (tag_push_ready),
      .m_bin_valid       (result_valid),
      .m_bin_values      (result_values),
      .m_bin_count       (result_count),
      .m_bin_error       (result_error),
      .m_bin_status      (result_status),
      .m_bin_tag         (tag_data),
      .in_flight         (tag_valid),
      .decoder_stopped   (decoder_stopped_reg),
      .report_ctu        (ctu_finish),
      .raise             (raise),
      .raise_status      (raise_status),
      .ctu_done_valid    (ctu_done_valid),
      .ctu_done_row      (ctu_done_row),
      .ctu_done_column   (ctu_done_column),
      .error_valid       (error_valid),
      .error_status      (error_status),
      .error_row         (error_row),
      .error_column      (error_column),
      .reports_quiet     (reports_quiet),
      .bins_decoded      (bins_decoded),
      .bank_read_enable  (bank_read_enable),
      .bank_read_address (bank_read_address),
      .bank_read_data    (bank_read_data),
      .bank_write_enable (bank_write_enable),
      .bank_write_address(bank_write_address),
      .bank_write_data   (bank_write_data),
      .bits_window       (bits_window),
      .bits_valid        (bits_valid),
      .bits_past_end     (bits_past_end),
      .bits_poison_window(bits_poison_window),
      .bits_poison_read  (bits_poison_read),
      .bits_length_zero  (bits_length_zero),
      .bits_at_end       (bits_at_end),
      .bits_consume      (bits_consume)
  );

  wire              result_wait = tag_data[6];
  wire [       2:0] result_kind = tag_data[5:3];
  wire              result_complete = tag_data[2];
  wire [SLOT_W-1:0] result_slot = tag_data[1:0];

  wire              result_good = result_valid && !result_error && !decoder_stopped_reg;
  wire              result_bad = result_valid && result_error && !decoder_stopped_reg;
  wire              result_bin = result_values[0];
  wire [       3:0] result_mask = (4'd1 << result_count) - 4'd1;
  wire [       4:0] result_field = {1'b0, result_values & result_mask};

  // ===========================================================================
  // Stop point and liveness
  // ===========================================================================
  wire working = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE) &&
      (state_reg != STATE_HALT);
  wire halt_now = working && (!allowed || result_bad);
  wire issue_ok = working && allowed && !result_bad;

  // Results the FSM waits for
  wire wait_result = result_good && tag_valid && result_wait;

  // ===========================================================================
  // Geometry of the current CU and node
  // ===========================================================================
  wire [1:0] cu_first_size = (cu_size_reg == 2'd3) ? 2'd3 : cu_size_reg + 2'd1;
  wire [8:0] node_z_after = {1'b0, node_z_reg} + (9'd1 << {node_size_reg, 1'b0});
  wire [8:0] cu_area = 9'd4 << {cu_size_reg, 1'b0};
  wire tree_end = node_z_after == cu_area;
  wire [1:0] node_alignment = z_alignment(node_z_after[5:0]);
  wire [1:0] node_size_after = (node_alignment < cu_first_size) ? node_alignment : cu_first_size;
  wire node_depth_zero = {1'b0, node_size_reg} == {1'b0, cu_size_reg} + 3'd1;

  // CU descriptor fields at the input
  wire [2:0] in_cu_x = s_cu_data[`JK_CU_DESC_X_MSB:`JK_CU_DESC_X_LSB];
  wire [2:0] in_cu_y = s_cu_data[`JK_CU_DESC_Y_MSB:`JK_CU_DESC_Y_LSB];
  wire [1:0] in_cu_size = s_cu_data[`JK_CU_DESC_SIZE_MSB:`JK_CU_DESC_SIZE_LSB];
  wire in_cu_skip = s_cu_data[`JK_CU_DESC_SKIP];
  wire in_cu_intra = s_cu_data[`JK_CU_DESC_INTRA];
  wire in_cu_last = s_cu_data[`JK_CU_DESC_LAST];
  wire [1:0] in_cu_first_size = (in_cu_size == 2'd3) ? 2'd3 : in_cu_size + 2'd1;

  // CTU progress
  wire [4:0] cu_done_state = !cu_last_reg ? STATE_CU :
      (last_ctu && !bits_length_zero) ? STATE_TERMINATE : STATE_CTU_END;

  // Token slots
  wire slot_free = slot_count_reg != SLOTS;

  // A skip CU needs no bin; with the cap spent a coded one goes to BINCAP
  wire cu_pop_ok = (request_ready && tag_push_ready) || (cap_headroom == 3'd0);

  // ===========================================================================
  // Context modeler
  // ===========================================================================
  // A waiting state first takes the result of its bin; the state it resolves
  // to then issues its request in the same cycle.
  reg [4:0] eff_state;
  reg [7:0] eff_node_z;
  reg [1:0] eff_node_size;
  reg [1:0] eff_component;
  reg [2:0] eff_prefix_bin;
  reg [2:0] eff_prefix_x;
  reg [2:0] eff_prefix_y;
  reg eff_cbf_cr;
  reg tu_write;
  reg tu_finished;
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

  // Last position of the TU in progress
  wire [1:0] tu_size = (component_reg == `JK_COMPONENT_LUMA) ? node_size_reg : cu_size_reg;
  wire [3:0] tu_luma_x = {cu_x_reg, 1'b0} + {node_z_reg[6], node_z_reg[4], node_z_reg[2],
      node_z_reg[0]};
  wire [3:0] tu_luma_y = {cu_y_reg, 1'b0} + {node_z_reg[7], node_z_reg[5], node_z_reg[3],
      node_z_reg[1]};
  wire [3:0] tu_x = (component_reg == `JK_COMPONENT_LUMA) ? tu_luma_x : {1'b0, cu_x_reg};
  wire [3:0] tu_y = (component_reg == `JK_COMPONENT_LUMA) ? tu_luma_y : {1'b0, cu_y_reg};
  wire [2:0] prefix_limit = {1'b0, tu_size} + 3'd2;
  wire [PAYLOAD_W-1:0] tu_payload = {
    component_reg, tu_size, tu_x, tu_y, prefix_base(eff_prefix_x), prefix_base(eff_prefix_y)
  };

  // Transform node after the current one
  wire [4:0] node_next_state = tree_end ? STATE_CBF_CB : STATE_NODE;
  wire [7:0] node_next_z = tree_end ? node_z_reg : node_z_after[7:0];
  wire [1:0] node_next_size = tree_end ? node_size_reg : node_size_after;

  // Element after a finished TU
  reg [4:0] after_state;
  reg [7:0] after_node_z;
  reg [1:0] after_node_size;
  reg [1:0] after_component;
  always @(*) begin
    after_node_z    = node_z_reg;
    after_node_size = node_size_reg;
    after_component = component_reg;
    if (component_reg == `JK_COMPONENT_LUMA) begin
      after_state     = node_next_state;
      after_node_z    = node_next_z;
      after_node_size = node_next_size;
    end else if ((component_reg == `JK_COMPONENT_CB) && cbf_cr_reg) begin
      after_state     = STATE_PREFIX_X;
      after_component = `JK_COMPONENT_CR;
    end else begin
      after_state = cu_done_state;
    end
  end

  always @(*) begin
    // Resolve a waiting state
    eff_state      = state_reg;
    eff_node_z     = node_z_reg;
    eff_node_size  = node_size_reg;
    eff_component  = component_reg;
    eff_prefix_bin = prefix_bin_reg;
    eff_prefix_x   = prefix_x_reg;
    eff_prefix_y   = prefix_y_reg;
    eff_cbf_cr     = cbf_cr_reg;
    tu_write       = 1'b0;
    tu_finished    = 1'b0;
    if (wait_result) begin
      case (state_reg)
        STATE_ROOT_WAIT: begin
          if (result_bin) begin
            eff_state     = STATE_NODE;
            eff_node_z    = 8'd0;
            eff_node_size = cu_first_size;
          end else begin
            eff_state = cu_done_state;
          end
        end
        STATE_SPLIT_WAIT: begin
          if (result_bin) begin
            eff_state     = STATE_NODE;
            eff_node_size = node_size_reg - 2'd1;
          end else begin
            eff_state = STATE_CBF_LUMA;
          end
        end
        STATE_CBF_LUMA_WAIT: begin
          if (result_bin) begin
            eff_state      = STATE_PREFIX_X;
            eff_component  = `JK_COMPONENT_LUMA;
            eff_prefix_bin = 3'd0;
          end else begin
            eff_state     = node_next_state;
            eff_node_z    = node_next_z;
            eff_node_size = node_next_size;
          end
        end
        STATE_CBF_CR_WAIT: begin
          eff_cbf_cr     = result_bin;
          eff_prefix_bin = 3'd0;
          if (cbf_cb_reg) begin
            eff_state     = STATE_PREFIX_X;
            eff_component = `JK_COMPONENT_CB;
          end else if (result_bin) begin
            eff_state     = STATE_PREFIX_X;
            eff_component = `JK_COMPONENT_CR;
          end else begin
            eff_state = cu_done_state;
          end
        end
        STATE_PREFIX_X_WAIT: begin
          if (result_bin && (prefix_bin_reg + 3'd1 < prefix_limit)) begin
            eff_state      = STATE_PREFIX_X;
            eff_prefix_bin = prefix_bin_reg + 3'd1;
          end else begin
            eff_state      = STATE_PREFIX_Y;
            eff_prefix_bin = 3'd0;
            eff_prefix_x   = prefix_bin_reg + {2'b00, result_bin};
          end
        end
        STATE_PREFIX_Y_WAIT: begin
          if (result_bin && (prefix_bin_reg + 3'd1 < prefix_limit)) begin
            eff_state      = STATE_PREFIX_Y;
            eff_prefix_bin = prefix_bin_reg + 3'd1;
          end else begin
            eff_prefix_y   = prefix_bin_reg + {2'b00, result_bin};
            eff_prefix_bin = 3'd0;
            tu_write       = 1'b1;
            if (prefix_x_reg >= 3'd2) begin
              eff_state = STATE_SUFFIX_X;
            end else if (eff_prefix_y >= 3'd2) begin
              eff_state = STATE_SUFFIX_Y;
            end else begin
              tu_finished   = 1'b1;
              eff_state     = after_state;
              eff_node_z    = after_node_z;
              eff_node_size = after_node_size;
              eff_component = after_component;
            end
          end
        end
        default: begin
        end
      endcase
    end

    // Request of the resolved state
    eff_tu_size     = (eff_component == `JK_COMPONENT_LUMA) ? eff_node_size : cu_size_reg;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      cu_x_reg       <= 3'd0;
      cu_y_reg       <= 3'd0;
      cu_size_reg    <= 2'd0;
      cu_last_reg    <= 1'b0;
      node_z_reg     <= 8'd0;
      node_size_reg  <= 2'd0;
      component_reg  <= `JK_COMPONENT_LUMA;
      prefix_bin_reg <= 3'd0;
      prefix_x_reg   <= 3'd0;
      prefix_y_reg   <= 3'd0;
      cbf_cr_reg     <= 1'b0;
      tu_slot_reg    <= {SLOT_W{1'b0}};
    end else begin
      if (cu_take) begin
        cu_x_reg    <= in_cu_x;
        cu_y_reg    <= in_cu_y;
        cu_size_reg <= in_cu_size;
        cu_last_reg <= in_cu_last;
      end
      node_z_reg     <= node_z_next;
      node_size_reg  <= node_size_next;
      component_reg  <= component_next;
      prefix_bin_reg <= prefix_bin_next;
      prefix_x_reg   <= prefix_x_next;
      prefix_y_reg   <= prefix_y_next;
      cbf_cr_reg     <= cbf_cr_next;
      if (allocate && !allocate_end) begin
        tu_slot_reg <= slot_tail_reg;
      end
    end
  end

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
  // Slots are taken in syntax order and filled in place, since a TU's last
  // position is complete only when its suffix bins return.
  wire                  token_pop = m_token_valid && m_token_ready;
  wire                  halted = state_reg == STATE_HALT;
  wire [SLOT_COUNT-1:0] slot_live;
  genvar slot;
  generate
    for (slot = 0; slot < SLOT_COUNT; slot = slot + 1) begin : g_live
      wire [SLOT_W-1:0] distance = slot[SLOT_W-1:0] - slot_head_reg;
      assign slot_live[slot] = {1'b0, distance} < slot_count_reg;
    end
  endgenerate

  // A halted partition keeps only the finished tokens ahead of the first
  // unfinished one; the rest belong to the abandoned CTU.
  wire slot_trim = halted && ((slot_live & ~slot_complete_reg) != {SLOT_COUNT{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      slot_head_reg  <= {SLOT_W{1'b0}};
      slot_tail_reg  <= {SLOT_W{1'b0}};
      slot_count_reg <= 3'd0;
    end else begin
      slot_head_reg <= slot_head_reg + {{(SLOT_W - 1) {1'b0}}, token_pop};
      slot_tail_reg  <= slot_tail_reg + {{(SLOT_W - 1) {1'b0}}, allocate} -
          {{(SLOT_W - 1) {1'b0}}, slot_trim};
      slot_count_reg <= slot_count_reg + {2'd0, allocate} - {2'd0, token_pop} - {2'd0, slot_trim};
    end
  end

  integer index;
  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      slot_complete_reg <= {SLOT_COUNT{1'b0}};
      slot_end_reg      <= {SLOT_COUNT{1'b0}};
      for (index = 0; index < SLOT_COUNT; index = index + 1) begin
        slot_payload_reg[index] <= {PAYLOAD_W{1'b0}};
      end
    end else begin
      for (index = 0; index < SLOT_COUNT; index = index + 1) begin
        if (allocate && (slot_tail_reg == index[SLOT_W-1:0])) begin
          slot_complete_reg[index] <= allocate_end;
          slot_end_reg[index]      <= allocate_end;
        end
        if (tu_write && (tu_slot_reg == index[SLOT_W-1:0])) begin
          slot_payload_reg[index] <= tu_payload;
          if (tu_finished) begin
            slot_complete_reg[index] <= 1'b1;
          end
        end
        if (result_good && tag_valid && (result_slot == index[SLOT_W-1:0])) begin
          if (result_kind == TAG_SUFFIX_X) begin
            slot_payload_reg[index][9:5] <= slot_payload_reg[index][9:5] | result_field;
          end
          if (result_kind == TAG_SUFFIX_Y) begin
            slot_payload_reg[index][4:0] <= slot_payload_reg[index][4:0] | result_field;
          end
          if (result_complete) begin
            slot_complete_reg[index] <= 1'b1;
          end
        end
      end
    end
  end

  assign m_token_valid = (slot_count_reg != 3'd0) && slot_complete_reg[slot_head_reg];
  assign m_token_data = slot_end_reg[slot_head_reg] ? {`JK_TOKEN_CTU_END, 64'd0} : {
    `JK_TOKEN_TU, `JK_RECORD_TU, slot_payload_reg[slot_head_reg], 38'd0
  };

  // ===========================================================================
  // Reports
  // ===========================================================================
  assign raise = (working && allowed && result_bad) || raise_cap;
  assign raise_status = result_bad ? result_status : `JK_STATUS_BINCAP;

  assign slice_done = ((state_reg == STATE_DONE) || halted) && (slot_count_reg == 3'd0) &&
      !tag_valid;

endmodule

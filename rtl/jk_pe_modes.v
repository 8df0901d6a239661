// =============================================================================
// jk_pe_modes.v
// Partition 0: coding quadtree, skip and prediction modes
// =============================================================================

`include "jk_defs.vh"

module jk_pe_modes (
    input  wire                           clk,
    input  wire                           rst_n,
    // Slice
    input  wire                           slice_start,
    input  wire [          `JK_ROW_W-1:0] slice_first_row,
    input  wire [                    3:0] slice_row_step,
    input  wire [                   13:0] slice_ctus,
    input  wire [                    7:0] frame_columns,
    input  wire [          `JK_ROW_W-1:0] frame_rows,
    input  wire [                   10:0] frame_width8,
    input  wire [                    9:0] frame_height8,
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
    output wire                           ctu_begin_valid,
    // Neighbor properties and CU descriptors
    input  wire                           ctu_start_allowed,
    input  wire                           s_above_valid,
    output wire                           s_above_ready,
    input  wire [                   63:0] s_above_data,
    output wire                           m_below_valid,
    input  wire                           m_below_ready,
    output wire [                   63:0] m_below_data,
    output wire                           m_cu_valid,
    input  wire                           m_cu_ready,
    output wire [      `JK_CU_DESC_W-1:0] m_cu_data,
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
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd0;

  localparam UNIT_FIFO_DEPTH = 4;
  localparam UNIT_COUNT_W = 3;
  localparam [UNIT_COUNT_W-1:0] UNIT_CREDITS = UNIT_FIFO_DEPTH;

  // Node kinds
  `include "jk_pe_modes_kinds.vh"

  // States
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_INIT = 4'd1;
  localparam [3:0] STATE_INIT_WAIT = 4'd2;
  localparam [3:0] STATE_CTU_WAIT = 4'd3;
  localparam [3:0] STATE_NODE = 4'd4;
  localparam [3:0] STATE_SPLIT_WAIT = 4'd5;
  localparam [3:0] STATE_SKIP_ISSUE = 4'd6;
  localparam [3:0] STATE_SKIP_WAIT = 4'd7;
  localparam [3:0] STATE_MODE_ISSUE = 4'd8;
  localparam [3:0] STATE_MODE_WAIT = 4'd9;
  localparam [3:0] STATE_CTU_END = 4'd10;
  localparam [3:0] STATE_TERMINATE = 4'd11;
  localparam [3:0] STATE_TERMINATE_WAIT = 4'd12;
  localparam [3:0] STATE_DONE = 4'd13;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [                    3:0] state_reg;
  reg  [                    3:0] state_next;

  // Slice geometry
  reg  [          `JK_ROW_W-1:0] last_row_reg;
  reg  [                   10:0] width8_reg;
  reg  [                    9:0] height8_reg;
  reg                            length_zero_reg;

  // Picture area of the CTU in blocks
  reg  [                    3:0] width_left_reg;
  reg  [                    3:0] height_left_reg;
  reg  [                    5:0] z_last_reg;

  // Current node
  reg  [                    5:0] node_z_reg;
  reg  [                    5:0] node_z_next;
  reg  [                    1:0] node_depth_reg;

  // Copy of the node depth for the property grid, whose 64 blocks would
  // otherwise load the depth that the request logic reads. The attribute
  // keeps synthesis from joining the equal registers.
  (* dont_touch = "true" *)
  reg  [                    1:0] grid_depth_reg;
  reg  [                    1:0] node_depth_next;

  // CU descriptor space
  reg  [       UNIT_COUNT_W-1:0] unit_credit_reg;

  // ===========================================================================
  // Front end
  // ===========================================================================
  reg                            request_valid;
  reg  [     `JK_BIN_KIND_W-1:0] request_kind;
  reg  [`JK_CONTEXT_INDEX_W-1:0] request_context;
  wire                           request_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // One bin is in flight at a time, so the queue never fills and the tag
  // carries nothing
  wire                           tag_room;
  wire                           result_tag;
  // Every request is a single bin, so only bit 0 carries a value
  wire [                    3:0] result_values;
  wire [                    2:0] result_count;
  wire                           in_flight;
  wire                           decoder_stopped;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           result_valid;
  wire                           result_error;
  wire [       `JK_STATUS_W-1:0] result_status;
  wire                           allowed;
  wire [          `JK_ROW_W-1:0] row_reg;
  wire [       `JK_COLUMN_W-1:0] column_reg;
  wire                           last_ctu;
  wire [                    2:0] cap_headroom;
  wire                           reports_quiet;

  reg                            ctu_begin;
  reg                            ctu_end;
  reg                            raise;
  reg  [       `JK_STATUS_W-1:0] raise_status;
  reg                            report_ctu;

  jk_pe_front #(
      .PARTITION      (PARTITION),
      .TAG_W          (1),
      .STOP_REGISTERED(1)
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
      .ctu_advance           (ctu_end && !last_ctu),
      .cap_reload            (ctu_begin),
      .row                   (row_reg),
      .column                (column_reg),
      .last_ctu              (last_ctu),
      .cap_headroom          (cap_headroom),
      .s_bin_valid           (request_valid),
      .s_bin_ready           (request_ready),
      .s_bin_kind            (request_kind),
      .s_bin_context         (request_context),
      .s_bin_count           (3'd1),
      .s_bin_tag             (1'b0),
      .tag_room              (tag_room),
      .m_bin_valid           (result_valid),
      .m_bin_values          (result_values),
      .m_bin_count           (result_count),
      .m_bin_error           (result_error),
      .m_bin_status          (result_status),
      .m_bin_tag             (result_tag),
      .in_flight             (in_flight),
      .decoder_stopped       (decoder_stopped),
      .report_ctu            (report_ctu),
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

  wire result_bin = result_values[0];
  wire active = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE);
  wire stop_now = active && !allowed;

  // ===========================================================================
  // Current node
  // ===========================================================================
  // Block position from the z-order index
  wire [2:0] node_x = {node_z_reg[4], node_z_reg[2], node_z_reg[0]};
  wire [2:0] node_y = {node_z_reg[5], node_z_reg[3], node_z_reg[1]};
  wire [1:0] child_depth = node_depth_reg + 2'd1;

  // ===========================================================================
  // CTU geometry
  // ===========================================================================
  wire [10:0] width_rest = width8_reg - {1'b0, column_reg, 3'b000};
  wire [9:0] height_rest = height8_reg - {row_reg, 3'b000};
  wire [3:0] width_left = (width_rest >= 11'd8) ? 4'd8 : width_rest[3:0];
  wire [3:0] height_left = (height_rest >= 10'd8) ? 4'd8 : height_rest[3:0];
  wire [2:0] last_x = width_left[2:0] - 3'd1;
  wire [2:0] last_y = height_left[2:0] - 3'd1;
  wire [5:0] z_last = {last_y[2], last_x[2], last_y[1], last_x[1], last_y[0], last_x[0]};

  wire first_frame_row = row_reg == {`JK_ROW_W{1'b0}};
  wire last_frame_row = row_reg == last_row_reg;

  // ===========================================================================
  // Control
  // ===========================================================================
  wire cap_open = cap_headroom != 3'd0;
  wire unit_room = unit_credit_reg != {UNIT_COUNT_W{1'b0}};
  wire below_free = !m_below_valid || m_below_ready;

  reg unit_done;
  reg unit_skip;
  reg unit_intra;
  reg unit_reserve;
  reg finish;

  // Neighbor properties and contexts
  wire [1:0] node_kind_now;
  wire [`JK_CONTEXT_INDEX_W-1:0] node_split_context;
  wire [`JK_CONTEXT_INDEX_W-1:0] child_split_context;
  wire [`JK_CONTEXT_INDEX_W-1:0] node_skip_context;
  wire [`JK_CONTEXT_INDEX_W-1:0] node_mode_context;
  wire [5:0] follow_z;
  wire [1:0] follow_depth;
  wire follow_end;
  wire [5:0] held_z;
  wire [1:0] held_depth;
  wire [1:0] held_kind;
  wire held_end;
  wire [`JK_CONTEXT_INDEX_W-1:0] held_split_context;
  wire [`JK_CONTEXT_INDEX_W-1:0] held_skip_context;
  wire [`JK_CONTEXT_INDEX_W-1:0] held_coded_context;

  jk_pe_modes_context neighbors (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctu_begin          (ctu_begin),
      .ctu_end            (ctu_end),
      .first_column       (column_reg == {`JK_COLUMN_W{1'b0}}),
      .first_frame_row    (first_frame_row),
      .last_frame_row     (last_frame_row),
      .width_left         (width_left_reg),
      .height_left        (height_left_reg),
      .z_last             (z_last_reg),
      .node_z             (node_z_reg),
      .node_x             (node_x),
      .node_y             (node_y),
      .node_depth         (node_depth_reg),
      .grid_depth         (grid_depth_reg),
      .child_depth        (child_depth),
      .node_kind_now      (node_kind_now),
      .node_split_context (node_split_context),
      .child_split_context(child_split_context),
      .node_skip_context  (node_skip_context),
      .node_mode_context  (node_mode_context),
      .follow_z           (follow_z),
      .follow_depth       (follow_depth),
      .follow_end         (follow_end),
      .held_z             (held_z),
      .held_depth         (held_depth),
      .held_kind          (held_kind),
      .held_end           (held_end),
      .held_split_context (held_split_context),
      .held_skip_context  (held_skip_context),
      .held_coded_context (held_coded_context),
      .unit_done          (unit_done),
      .unit_skip          (unit_skip),
      .unit_intra         (unit_intra),
      .s_above_data       (s_above_data),
      .m_below_valid      (m_below_valid),
      .m_below_ready      (m_below_ready),
      .m_below_data       (m_below_data)
  );

  // Walk and requests
  always @(*) begin
    state_next      = state_reg;
    request_valid   = 1'b0;
    request_kind    = `JK_BIN_CONTEXT;
    request_context = {`JK_CONTEXT_INDEX_W{1'b0}};
    node_z_next     = node_z_reg;
    node_depth_next = node_depth_reg;
    ctu_begin       = 1'b0;
    ctu_end         = 1'b0;
    unit_done       = 1'b0;
    unit_skip       = 1'b0;
    unit_intra      = 1'b0;
    unit_reserve    = 1'b0;
    raise           = 1'b0;
    raise_status    = `JK_STATUS_OK;
    report_ctu      = 1'b0;
    finish          = 1'b0;

    case (state_reg)
      STATE_INIT: begin
        if (length_zero_reg) begin
          state_next = STATE_CTU_WAIT;
        end else begin
          request_valid = 1'b1;
          request_kind  = `JK_BIN_INIT;
          if (request_ready) state_next = STATE_INIT_WAIT;
        end
      end

      STATE_INIT_WAIT: begin
        if (result_valid) begin
          if (result_error) begin
            raise        = 1'b1;
            raise_status = result_status;
          end else begin
            state_next = STATE_CTU_WAIT;
          end
        end
      end

      STATE_CTU_WAIT: begin
        if (ctu_start_allowed && (first_frame_row || s_above_valid)) begin
          ctu_begin       = 1'b1;
          node_z_next     = 6'd0;
          node_depth_next = 2'd0;
          state_next      = STATE_NODE;
        end
      end

      // Walk: outside nodes are passed over and implicit splits descended,
      // one step a cycle; only picture-edge CTUs take these steps
      STATE_NODE: begin
        case (node_kind_now)
          KIND_OUTSIDE: begin
            if (follow_end) begin
              state_next = STATE_CTU_END;
            end else begin
              node_z_next     = follow_z;
              node_depth_next = follow_depth;
            end
          end
          KIND_IMPLICIT: begin
            node_depth_next = child_depth;
          end
          KIND_SPLIT: begin
            if (!cap_open) begin
              raise        = 1'b1;
              raise_status = `JK_STATUS_BINCAP;
            end else begin
              request_valid   = 1'b1;
              request_context = node_split_context;
              if (request_ready) state_next = STATE_SPLIT_WAIT;
            end
          end
          default: begin
            state_next = STATE_SKIP_ISSUE;
          end
        endcase
      end

      STATE_SKIP_ISSUE: begin
        if (!cap_open) begin
          raise        = 1'b1;
          raise_status = `JK_STATUS_BINCAP;
        end else if (unit_room) begin
          request_valid   = 1'b1;
          request_context = node_skip_context;
          if (request_ready) begin
            unit_reserve = 1'b1;
            state_next   = STATE_SKIP_WAIT;
          end
        end
      end

      STATE_MODE_ISSUE: begin
        if (!cap_open) begin
          raise        = 1'b1;
          raise_status = `JK_STATUS_BINCAP;
        end else begin
          request_valid   = 1'b1;
          request_context = node_mode_context;
          if (request_ready) state_next = STATE_MODE_WAIT;
        end
      end

      // A split of 1 goes to the first child, which shares the node's
      // neighbors and is wholly inside the picture
      STATE_SPLIT_WAIT: begin
        if (result_valid) begin
          if (result_error) begin
            raise        = 1'b1;
            raise_status = result_status;
          end else if (result_bin) begin
            node_depth_next = child_depth;
            if (child_depth == 2'd3) begin
              request_valid   = cap_open && unit_room;
              request_context = node_skip_context;
              if (request_valid && request_ready) begin
                unit_reserve = 1'b1;
                state_next   = STATE_SKIP_WAIT;
              end else begin
                state_next = STATE_SKIP_ISSUE;
              end
            end else begin
              request_valid   = cap_open;
              request_context = child_split_context;
              state_next      = (request_valid && request_ready) ? STATE_SPLIT_WAIT : STATE_NODE;
            end
          end else begin
            request_valid   = cap_open && unit_room;
            request_context = node_skip_context;
            if (request_valid && request_ready) begin
              unit_reserve = 1'b1;
              state_next   = STATE_SKIP_WAIT;
            end else begin
              state_next = STATE_SKIP_ISSUE;
            end
          end
        end
      end

      STATE_SKIP_WAIT: begin
        if (result_valid) begin
          if (result_error) begin
            raise        = 1'b1;
            raise_status = result_status;
          end else if (result_bin) begin
            unit_done = 1'b1;
            unit_skip = 1'b1;
          end else begin
            request_valid = cap_open;
            request_context = node_mode_context;
            state_next = (request_valid && request_ready) ? STATE_MODE_WAIT : STATE_MODE_ISSUE;
          end
        end
      end

      STATE_MODE_WAIT: begin
        if (result_valid) begin
          if (result_error) begin
            raise        = 1'b1;
            raise_status = result_status;
          end else begin
            unit_done  = 1'b1;
            unit_intra = result_bin;
          end
        end
      end

      STATE_CTU_END: begin
        if (last_frame_row || below_free) begin
          ctu_end = 1'b1;
          if (!last_ctu) begin
            report_ctu = 1'b1;
            state_next = STATE_CTU_WAIT;
          end else if (length_zero_reg) begin
            report_ctu = 1'b1;
            finish     = 1'b1;
          end else begin
            state_next = STATE_TERMINATE;
          end
        end
      end

      STATE_TERMINATE: begin
        if (!cap_open) begin
          raise        = 1'b1;
          raise_status = `JK_STATUS_BINCAP;
        end else begin
          request_valid = 1'b1;
          request_kind  = `JK_BIN_TERMINATE;
          if (request_ready) state_next = STATE_TERMINATE_WAIT;
        end
      end

      STATE_TERMINATE_WAIT: begin
        if (result_valid) begin
          if (result_error) begin
            raise        = 1'b1;
            raise_status = result_status;
          end else begin
            report_ctu = 1'b1;
            finish     = 1'b1;
          end
        end
      end

      default: begin
      end
    endcase

    // Finished CU: move to the following node and issue its first bin now
    // when the prefetched node needs one
    if (unit_done) begin
      if (held_end) begin
        state_next = STATE_CTU_END;
      end else begin
        node_z_next     = held_z;
        node_depth_next = held_depth;
        if (held_kind == KIND_SPLIT) begin
          request_valid   = cap_open;
          request_context = held_split_context;
          state_next      = (request_valid && request_ready) ? STATE_SPLIT_WAIT : STATE_NODE;
        end else if (held_kind == KIND_UNIT) begin
          request_valid   = cap_open && unit_room;
          request_context = unit_skip ? held_skip_context : held_coded_context;
          if (request_valid && request_ready) begin
            unit_reserve = 1'b1;
            state_next   = STATE_SKIP_WAIT;
          end else begin
            state_next = STATE_SKIP_ISSUE;
          end
        end else begin
          state_next = STATE_NODE;
        end
      end
    end

    if (raise || finish) begin
      state_next = STATE_DONE;
    end

    // Abandon the CTU at once
    if (stop_now) begin
      request_valid = 1'b0;
      ctu_begin     = 1'b0;
      unit_done     = 1'b0;
      unit_reserve  = 1'b0;
      ctu_end       = 1'b0;
      raise         = 1'b0;
      report_ctu    = 1'b0;
      state_next    = STATE_DONE;
    end

    if (slice_start) begin
      state_next = STATE_INIT;
    end
  end

  // ===========================================================================
  // State and slice registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_row_reg    <= {`JK_ROW_W{1'b0}};
      width8_reg      <= 11'd0;
      height8_reg     <= 10'd0;
      length_zero_reg <= 1'b0;
    end else if (slice_start) begin
      last_row_reg    <= frame_rows - {{(`JK_ROW_W - 1) {1'b0}}, 1'b1};
      width8_reg      <= frame_width8;
      height8_reg     <= frame_height8;
      length_zero_reg <= bits_length_zero;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      width_left_reg  <= 4'd0;
      height_left_reg <= 4'd0;
      z_last_reg      <= 6'd0;
    end else if (ctu_begin) begin
      width_left_reg  <= width_left;
      height_left_reg <= height_left;
      z_last_reg      <= z_last;
    end
  end

  // Current node
  always @(posedge clk) begin
    if (!rst_n) begin
      node_z_reg     <= 6'd0;
      node_depth_reg <= 2'd0;
      grid_depth_reg <= 2'd0;
    end else begin
      node_z_reg     <= node_z_next;
      node_depth_reg <= node_depth_next;
      grid_depth_reg <= node_depth_next;
    end
  end

  assign s_above_ready = (state_reg == STATE_DONE) || (ctu_begin && !first_frame_row);

  // ===========================================================================
  // CU descriptors
  // ===========================================================================
  wire [`JK_CU_DESC_W-1:0] unit_data;
  assign unit_data[`JK_CU_DESC_X_MSB:`JK_CU_DESC_X_LSB] = node_x;
  assign unit_data[`JK_CU_DESC_Y_MSB:`JK_CU_DESC_Y_LSB] = node_y;
  assign unit_data[`JK_CU_DESC_SIZE_MSB:`JK_CU_DESC_SIZE_LSB] = 2'd3 - node_depth_reg;
  assign unit_data[`JK_CU_DESC_SKIP] = unit_skip;
  assign unit_data[`JK_CU_DESC_INTRA] = unit_intra;
  assign unit_data[`JK_CU_DESC_LAST] = held_end;

  /* verilator lint_off UNUSEDSIGNAL */
  // Space is reserved ahead of every push; the bound checker watches s_ready
  wire unit_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UNIT_COUNT_W-1:0] unit_fifo_count;

  jk_fifo #(
      .WIDTH(`JK_CU_DESC_W),
      .DEPTH(UNIT_FIFO_DEPTH)
  ) unit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(unit_done),
      .s_ready(unit_push_ready),
      .s_data (unit_data),
      .m_valid(m_cu_valid),
      .m_ready(m_cu_ready),
      .m_data (m_cu_data),
      .count  (unit_fifo_count)
  );

  // Space is reserved with the skip flag request, because the CU completes
  // on a result that can't wait
  wire unit_pop = m_cu_valid && m_cu_ready;
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_credit_reg <= UNIT_CREDITS;
    end else if (slice_start) begin
      unit_credit_reg <= UNIT_CREDITS - unit_fifo_count + {{(UNIT_COUNT_W - 1) {1'b0}}, unit_pop};
    end else begin
      unit_credit_reg <= unit_credit_reg - {{(UNIT_COUNT_W - 1) {1'b0}}, unit_reserve} +
          {{(UNIT_COUNT_W - 1) {1'b0}}, unit_pop};
    end
  end

  assign ctu_begin_valid = ctu_begin;

  // Done once the outputs and reports are out
  assign slice_done = (state_reg == STATE_DONE) &&
      (unit_fifo_count == {UNIT_COUNT_W{1'b0}}) && !m_below_valid &&
      reports_quiet;

endmodule

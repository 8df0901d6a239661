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
    output wire [                    5:0] bits_consume
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [`JK_PARTITION_W-1:0] PARTITION = 3'd0;

  localparam UNIT_FIFO_DEPTH = 4;
  localparam UNIT_COUNT_W = 3;
  localparam [UNIT_COUNT_W-1:0] UNIT_CREDITS = UNIT_FIFO_DEPTH;

  // Contexts
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_SKIP = 7'd9;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_PREDICTION = 7'd12;

  // Node kinds
  localparam [1:0] KIND_OUTSIDE = 2'd0;
  localparam [1:0] KIND_IMPLICIT = 2'd1;
  localparam [1:0] KIND_SPLIT = 2'd2;
  localparam [1:0] KIND_UNIT = 2'd3;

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
  // Node helpers
  // ===========================================================================
  function [1:0] node_kind;
    input [2:0] x;
    input [2:0] y;
    input [1:0] depth;
    input [3:0] width_limit;
    input [3:0] height_limit;
    reg [3:0] size8;
    begin
      size8 = 4'd8 >> depth;
      if (({1'b0, x} >= width_limit) || ({1'b0, y} >= height_limit)) begin
        node_kind = KIND_OUTSIDE;
      end else if (depth == 2'd3) begin
        node_kind = KIND_UNIT;
      end else if (({1'b0, x} + size8 <= width_limit) && ({1'b0, y} + size8 <= height_limit)) begin
        node_kind = KIND_SPLIT;
      end else begin
        node_kind = KIND_IMPLICIT;
      end
    end
  endfunction

  // Depth of the node that follows a finished one at the given z index
  function [1:0] climb_depth;
    input [1:0] depth;
    input [5:0] z;
    reg [1:0] result;
    begin
      result = depth;
      if ((result == 2'd3) && (z[1:0] == 2'd0)) result = 2'd2;
      if ((result == 2'd2) && (z[3:2] == 2'd0)) result = 2'd1;
      if ((result == 2'd1) && (z[5:4] == 2'd0)) result = 2'd0;
      climb_depth = result;
    end
  endfunction

  // Block (x, y) inside the aligned node at (origin_x, origin_y)
  function covers;
    input [2:0] x;
    input [2:0] y;
    input [2:0] origin_x;
    input [2:0] origin_y;
    input [1:0] depth;
    reg [2:0] keep;
    begin
      keep   = {depth != 2'd0, depth[1], depth == 2'd3};
      covers = (((x ^ origin_x) & keep) == 3'd0) && (((y ^ origin_y) & keep) == 3'd0);
    end
  endfunction

  function [`JK_CONTEXT_INDEX_W-1:0] split_context;
    input [1:0] depth;
    input [1:0] left_depth;
    input [1:0] above_depth;
    begin
      split_context = {3'd0, depth, 2'b00} - {5'd0, depth} +
          {6'd0, left_depth > depth} + {6'd0, above_depth > depth};
    end
  endfunction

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

  // Properties: the CTU grid, the left column and the row above
  reg  [                  255:0] grid_reg;
  reg  [                  255:0] grid_next;
  reg  [                   31:0] left_column_reg;
  reg  [                   31:0] above_row_reg;

  // Current node
  reg  [                    5:0] node_z_reg;
  reg  [                    5:0] node_z_next;
  reg  [                    1:0] node_depth_reg;
  reg  [                    1:0] node_depth_next;

  // The node after the current one and its requests
  reg  [                    5:0] follow_z_reg;
  reg  [                    1:0] follow_depth_reg;
  reg  [                    1:0] follow_kind_reg;
  reg                            follow_end_reg;
  reg  [`JK_CONTEXT_INDEX_W-1:0] follow_split_context_reg;
  reg  [`JK_CONTEXT_INDEX_W-1:0] follow_skip_context_reg;
  reg  [`JK_CONTEXT_INDEX_W-1:0] follow_coded_context_reg;

  // CU descriptor space
  reg  [       UNIT_COUNT_W-1:0] unit_credit_reg;

  // Below properties
  reg                            below_valid_reg;
  reg  [                   63:0] below_data_reg;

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
      .ctu_advance       (ctu_end && !last_ctu),
      .cap_reload        (ctu_begin),
      .row               (row_reg),
      .column            (column_reg),
      .last_ctu          (last_ctu),
      .cap_headroom      (cap_headroom),
      .s_bin_valid       (request_valid),
      .s_bin_ready       (request_ready),
      .s_bin_kind        (request_kind),
      .s_bin_context     (request_context),
      .s_bin_count       (3'd1),
      .s_bin_tag         (1'b0),
      .tag_room          (tag_room),
      .m_bin_valid       (result_valid),
      .m_bin_values      (result_values),
      .m_bin_count       (result_count),
      .m_bin_error       (result_error),
      .m_bin_status      (result_status),
      .m_bin_tag         (result_tag),
      .in_flight         (in_flight),
      .decoder_stopped   (decoder_stopped),
      .report_ctu        (report_ctu),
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

  wire result_bin = result_values[0];
  wire active = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE);
  wire stop_now = active && !allowed;

  // ===========================================================================
  // Current node and its neighbors
  // ===========================================================================
  // Block position from the z-order index
  wire [2:0] node_x = {node_z_reg[4], node_z_reg[2], node_z_reg[0]};
  wire [2:0] node_y = {node_z_reg[5], node_z_reg[3], node_z_reg[1]};
  wire [1:0] node_kind_now = node_kind(
      node_x, node_y, node_depth_reg, width_left_reg, height_left_reg
  );
  wire [1:0] child_depth = node_depth_reg + 2'd1;

  wire [3:0] node_left = (node_x == 3'd0) ? left_column_reg[{node_y, 2'b00}+:4] :
      grid_reg[{node_y, node_x - 3'd1, 2'b00}+:4];
  wire [3:0] node_above = (node_y == 3'd0) ? above_row_reg[{node_x, 2'b00}+:4] :
      grid_reg[{node_y - 3'd1, node_x, 2'b00}+:4];

  // Property fields: intra, skip, depth
  wire [`JK_CONTEXT_INDEX_W-1:0] node_split_context = split_context(
      node_depth_reg, node_left[1:0], node_above[1:0]
  );
  wire [`JK_CONTEXT_INDEX_W-1:0] child_split_context = split_context(
      child_depth, node_left[1:0], node_above[1:0]
  );
  wire [`JK_CONTEXT_INDEX_W-1:0] node_skip_context =
      CONTEXT_SKIP + {6'd0, node_left[2]} + {6'd0, node_above[2]};
  wire [`JK_CONTEXT_INDEX_W-1:0] node_mode_context =
      CONTEXT_PREDICTION + {6'd0, node_left[3]} + {6'd0, node_above[3]};

  // ===========================================================================
  // Following node, registered one cycle ahead of the CU's last result
  // ===========================================================================
  // The properties of the current CU are not in the grid yet, so a neighbor
  // inside it takes its depth now and its skip flag per outcome.
  reg [6:0] advance;
  always @(*) begin
    case (node_depth_reg)
      2'd0:    advance = 7'd64;
      2'd1:    advance = 7'd16;
      2'd2:    advance = 7'd4;
      default: advance = 7'd1;
    endcase
  end

  wire [6:0] follow_z_wide = {1'b0, node_z_reg} + advance;
  wire follow_end = follow_z_wide > {1'b0, z_last_reg};
  wire [5:0] follow_z = follow_z_wide[5:0];
  wire [1:0] follow_depth = climb_depth(node_depth_reg, follow_z);
  wire [2:0] follow_x = {follow_z[4], follow_z[2], follow_z[0]};
  wire [2:0] follow_y = {follow_z[5], follow_z[3], follow_z[1]};
  wire [1:0] follow_kind = node_kind(
      follow_x, follow_y, follow_depth, width_left_reg, height_left_reg
  );

  wire follow_left_in_unit = (follow_x != 3'd0) && covers(
      follow_x - 3'd1, follow_y, node_x, node_y, node_depth_reg
  );
  wire follow_above_in_unit = (follow_y != 3'd0) && covers(
      follow_x, follow_y - 3'd1, node_x, node_y, node_depth_reg
  );

  wire [2:0] follow_left_grid = (follow_x == 3'd0) ? left_column_reg[{follow_y, 2'b00}+:3] :
      grid_reg[{follow_y, follow_x - 3'd1, 2'b00}+:3];
  wire [2:0] follow_above_grid = (follow_y == 3'd0) ? above_row_reg[{follow_x, 2'b00}+:3] :
      grid_reg[{follow_y - 3'd1, follow_x, 2'b00}+:3];

  wire [1:0] follow_left_depth = follow_left_in_unit ? node_depth_reg : follow_left_grid[1:0];
  wire [1:0] follow_above_depth = follow_above_in_unit ? node_depth_reg : follow_above_grid[1:0];
  wire follow_left_skip = !follow_left_in_unit && follow_left_grid[2];
  wire follow_above_skip = !follow_above_in_unit && follow_above_grid[2];

  always @(posedge clk) begin
    follow_z_reg <= follow_z;
    follow_depth_reg <= follow_depth;
    follow_kind_reg <= follow_kind;
    follow_end_reg <= follow_end;
    follow_split_context_reg <= split_context(follow_depth, follow_left_depth, follow_above_depth);
    follow_skip_context_reg  <= CONTEXT_SKIP +
        {6'd0, follow_left_skip || follow_left_in_unit} +
        {6'd0, follow_above_skip || follow_above_in_unit};
    follow_coded_context_reg <= CONTEXT_SKIP + {6'd0, follow_left_skip} + {6'd0, follow_above_skip};
  end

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
  wire below_free = !below_valid_reg || m_below_ready;

  reg unit_done;
  reg unit_skip;
  reg unit_intra;
  reg unit_reserve;
  reg finish;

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
      if (follow_end_reg) begin
        state_next = STATE_CTU_END;
      end else begin
        node_z_next     = follow_z_reg;
        node_depth_next = follow_depth_reg;
        if (follow_kind_reg == KIND_SPLIT) begin
          request_valid   = cap_open;
          request_context = follow_split_context_reg;
          state_next      = (request_valid && request_ready) ? STATE_SPLIT_WAIT : STATE_NODE;
        end else if (follow_kind_reg == KIND_UNIT) begin
          request_valid   = cap_open && unit_room;
          request_context = unit_skip ? follow_skip_context_reg : follow_coded_context_reg;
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
    if (slice_start) begin
      last_row_reg    <= frame_rows - {{(`JK_ROW_W - 1) {1'b0}}, 1'b1};
      width8_reg      <= frame_width8;
      height8_reg     <= frame_height8;
      length_zero_reg <= bits_length_zero;
    end
  end

  always @(posedge clk) begin
    if (ctu_begin) begin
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
    end else begin
      node_z_reg     <= node_z_next;
      node_depth_reg <= node_depth_next;
    end
  end

  // ===========================================================================
  // Property grid
  // ===========================================================================
  integer block;
  always @(*) begin
    grid_next = grid_reg;
    if (unit_done) begin
      for (block = 0; block < 64; block = block + 1) begin
        if (covers(block[2:0], block[5:3], node_x, node_y, node_depth_reg)) begin
          grid_next[4*block+:4] = {unit_intra, unit_skip, node_depth_reg};
        end
      end
    end
  end

  always @(posedge clk) begin
    grid_reg <= grid_next;
  end

  // The left column comes from the CTU before in the row, if there is one
  integer line;
  always @(posedge clk) begin
    if (ctu_end) begin
      for (line = 0; line < 8; line = line + 1) begin
        left_column_reg[4*line+:4] <= grid_reg[4*(8*line+7)+:4];
      end
    end else if (ctu_begin && (column_reg == {`JK_COLUMN_W{1'b0}})) begin
      left_column_reg <= 32'd0;
    end
  end

  always @(posedge clk) begin
    if (ctu_begin) begin
      for (line = 0; line < 8; line = line + 1) begin
        above_row_reg[4*line+:4] <= first_frame_row ? 4'd0 : s_above_data[8*line+:4];
      end
    end
  end

  assign s_above_ready = (state_reg == STATE_DONE) || (ctu_begin && !first_frame_row);

  // ===========================================================================
  // Below properties
  // ===========================================================================
  reg [63:0] below_data;
  always @(*) begin
    below_data = 64'd0;
    for (line = 0; line < 8; line = line + 1) begin
      if (line < width_left_reg) begin
        below_data[8*line+:8] = {4'd0, grid_reg[4*(56+line)+:4]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      below_valid_reg <= 1'b0;
    end else if (ctu_end && !last_frame_row) begin
      below_valid_reg <= 1'b1;
    end else if (m_below_ready) begin
      below_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ctu_end && !last_frame_row) begin
      below_data_reg <= below_data;
    end
  end

  assign m_below_valid = below_valid_reg;
  assign m_below_data  = below_data_reg;

  // ===========================================================================
  // CU descriptors
  // ===========================================================================
  wire [`JK_CU_DESC_W-1:0] unit_data;
  assign unit_data[`JK_CU_DESC_X_MSB:`JK_CU_DESC_X_LSB] = node_x;
  assign unit_data[`JK_CU_DESC_Y_MSB:`JK_CU_DESC_Y_LSB] = node_y;
  assign unit_data[`JK_CU_DESC_SIZE_MSB:`JK_CU_DESC_SIZE_LSB] = 2'd3 - node_depth_reg;
  assign unit_data[`JK_CU_DESC_SKIP] = unit_skip;
  assign unit_data[`JK_CU_DESC_INTRA] = unit_intra;
  assign unit_data[`JK_CU_DESC_LAST] = follow_end_reg;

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

  // Done once the outputs and reports are out
  assign slice_done = (state_reg == STATE_DONE) &&
      (unit_fifo_count == {UNIT_COUNT_W{1'b0}}) && !below_valid_reg &&
      reports_quiet;

endmodule

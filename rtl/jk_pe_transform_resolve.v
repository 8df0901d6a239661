// =============================================================================
// jk_pe_transform_resolve.v
// Partition 2 waiting state resolved by its result
// =============================================================================

`include "jk_defs.vh"

module jk_pe_transform_resolve (
    // Waiting state and its result
    input  wire [4:0] state,
    input  wire       wait_result,
    input  wire       result_bin,
    // Current CU, node and TU
    input  wire [1:0] cu_first_size,
    input  wire [4:0] cu_done_state,
    input  wire       tree_end,
    input  wire [7:0] node_z,
    input  wire [1:0] node_size,
    input  wire [7:0] node_next_z,
    input  wire [1:0] node_next_size,
    input  wire [1:0] component,
    input  wire [2:0] prefix_bin,
    input  wire [2:0] prefix_limit,
    input  wire [2:0] prefix_x,
    input  wire [2:0] prefix_y,
    input  wire       cbf_cb,
    input  wire       cbf_cr,
    // Resolved state
    output reg  [4:0] eff_state,
    output reg  [7:0] eff_node_z,
    output reg  [1:0] eff_node_size,
    output reg  [1:0] eff_component,
    output reg  [2:0] eff_prefix_bin,
    output reg  [2:0] eff_prefix_x,
    output reg  [2:0] eff_prefix_y,
    output reg        eff_cbf_cr,
    output reg        tu_write,
    output reg        tu_finished,
    // Element after a finished TU
    output reg  [4:0] after_state,
    output reg  [7:0] after_node_z,
    output reg  [1:0] after_node_size,
    output reg  [1:0] after_component
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  /* verilator lint_off UNUSEDPARAM */
  // The states are shared with the FSM, which uses them all
  `include "jk_pe_transform_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Resolution
  // ===========================================================================
  // Transform node after the current one
  wire [4:0] node_next_state = tree_end ? STATE_CBF_CB : STATE_NODE;

  // Element after a finished TU
  always @(*) begin
    after_node_z    = node_z;
    after_node_size = node_size;
    after_component = component;
    if (component == `JK_COMPONENT_LUMA) begin
      after_state     = node_next_state;
      after_node_z    = node_next_z;
      after_node_size = node_next_size;
    end else if ((component == `JK_COMPONENT_CB) && cbf_cr) begin
      after_state     = STATE_PREFIX_X;
      after_component = `JK_COMPONENT_CR;
    end else begin
      after_state = cu_done_state;
    end
  end

  always @(*) begin
    // Resolve a waiting state
    eff_state      = state;
    eff_node_z     = node_z;
    eff_node_size  = node_size;
    eff_component  = component;
    eff_prefix_bin = prefix_bin;
    eff_prefix_x   = prefix_x;
    eff_prefix_y   = prefix_y;
    eff_cbf_cr     = cbf_cr;
    tu_write       = 1'b0;
    tu_finished    = 1'b0;
    if (wait_result) begin
      case (state)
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
            eff_node_size = node_size - 2'd1;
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
          if (cbf_cb) begin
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
          if (result_bin && (prefix_bin + 3'd1 < prefix_limit)) begin
            eff_state      = STATE_PREFIX_X;
            eff_prefix_bin = prefix_bin + 3'd1;
          end else begin
            eff_state      = STATE_PREFIX_Y;
            eff_prefix_bin = 3'd0;
            eff_prefix_x   = prefix_bin + {2'b00, result_bin};
          end
        end
        STATE_PREFIX_Y_WAIT: begin
          if (result_bin && (prefix_bin + 3'd1 < prefix_limit)) begin
            eff_state      = STATE_PREFIX_Y;
            eff_prefix_bin = prefix_bin + 3'd1;
          end else begin
            eff_prefix_y   = prefix_bin + {2'b00, result_bin};
            eff_prefix_bin = 3'd0;
            tu_write       = 1'b1;
            if (prefix_x >= 3'd2) begin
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
  end

endmodule

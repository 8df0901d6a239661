// =============================================================================
// jk_pe_prediction_issue.v
// Request issue of partition 1
// =============================================================================

`include "jk_defs.vh"

module jk_pe_prediction_issue #(
    parameter RECORD_COUNT_W = 4,
    parameter ELEMENT_W      = 5,
    parameter TAG_W          = ELEMENT_W + 7
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           slice_start,
    input  wire                           bits_length_zero,
    // Front end state
    input  wire                           allowed,
    input  wire                           last_ctu,
    input  wire                           in_flight,
    input  wire [                    2:0] cap_headroom,
    input  wire                           tag_room,
    // CU descriptors and record space
    input  wire                           s_cu_valid,
    input  wire [      `JK_CU_DESC_W-1:0] s_cu_data,
    input  wire [     RECORD_COUNT_W-1:0] record_credit,
    output wire                           start_taken,
    output wire [     RECORD_COUNT_W-1:0] start_need,
    output wire [    `JK_CU_DESC_INTRA:0] unit,
    // Requests
    output reg                            request_valid,
    input  wire                           request_ready,
    output reg  [     `JK_BIN_KIND_W-1:0] request_kind,
    output reg  [`JK_CONTEXT_INDEX_W-1:0] request_context,
    output reg  [                    2:0] request_count,
    output reg  [              TAG_W-1:0] request_tag,
    // Results
    input  wire                           result_pop,
    input  wire                           result_bin,
    input  wire                           result_error,
    input  wire                           result_await,
    input  wire [          ELEMENT_W-1:0] head_element,
    input  wire                           result_fault,
    // CTU, record and report control
    output reg                            ctu_open,
    output reg                            ctu_end,
    output reg                            push_marker,
    output reg                            report_ctu,
    output reg                            cap_raise,
    output wire                           active,
    output wire                           stop_now,
    output wire                           done
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  `include "jk_pe_prediction_tags.vh"

  // Contexts
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MERGE_FLAG = 7'd0;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MERGE_INDEX = 7'd1;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MVP = 7'd2;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_GREATER0 = 7'd3;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_GREATER1 = 7'd4;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_MPM = 7'd5;
  localparam [`JK_CONTEXT_INDEX_W-1:0] CONTEXT_CHROMA = 7'd6;

  // Issue states
  localparam [4:0] STATE_IDLE = 5'd0;
  localparam [4:0] STATE_INIT = 5'd1;
  localparam [4:0] STATE_CTU_OPEN = 5'd2;
  localparam [4:0] STATE_CU_START = 5'd3;
  localparam [4:0] STATE_MERGE_INDEX = 5'd4;
  localparam [4:0] STATE_MERGE_FLAG = 5'd5;
  localparam [4:0] STATE_GREATER0_Y = 5'd6;
  localparam [4:0] STATE_GREATER1_X = 5'd7;
  localparam [4:0] STATE_GREATER1_Y = 5'd8;
  localparam [4:0] STATE_TAIL = 5'd9;
  localparam [4:0] STATE_PREFIX = 5'd10;
  localparam [4:0] STATE_SIGN = 5'd11;
  localparam [4:0] STATE_MVP = 5'd12;
  localparam [4:0] STATE_MPM_FLAG = 5'd13;
  localparam [4:0] STATE_MPM_INDEX = 5'd14;
  localparam [4:0] STATE_CHROMA = 5'd15;
  localparam [4:0] STATE_CHROMA_FIRST = 5'd16;
  localparam [4:0] STATE_RUN = 5'd17;
  localparam [4:0] STATE_HALT = 5'd18;
  localparam [4:0] STATE_CTU_END = 5'd19;
  localparam [4:0] STATE_TERMINATE = 5'd20;
  localparam [4:0] STATE_TERMINATE_WAIT = 5'd21;
  localparam [4:0] STATE_DONE = 5'd22;
  localparam [4:0] STATE_CU_END = 5'd31;

  // Motion-vector components of the tail, prefix and sign states
  localparam COMPONENT_X = 1'b0;
  localparam COMPONENT_Y = 1'b1;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [              4:0] state_reg;
  reg  [              4:0] state_next;
  reg                      component_reg;
  reg                      component_next;

  // Slice
  reg                      length_zero_reg;

  // Issue side of the current CU
  reg  [`JK_CU_DESC_W-1:0] unit_reg;
  reg  [              1:0] merge_count_reg;
  reg  [              4:0] prefix_count_reg;
  reg  [              4:0] run_left_reg;
  reg  [    ELEMENT_W-1:0] run_element_reg;
  reg  [              4:0] run_return_reg;

  // Awaited result and the greater flags
  reg                      await_pending_reg;
  reg                      await_value_reg;
  reg  [              3:0] greater_known_reg;
  reg  [              3:0] greater_value_reg;

  // ===========================================================================
  // Requests and the current CU
  // ===========================================================================
  wire                     request_fire = request_valid && request_ready;

  assign unit = unit_reg[`JK_CU_DESC_INTRA:0];

  // ===========================================================================
  // Known values for the issue side
  // ===========================================================================
  wire await_now = result_pop && result_await;
  wire value_known = !await_pending_reg || await_now;
  wire value = await_now ? result_bin : await_value_reg;

  reg [3:0] greater_now;
  always @(*) begin
    greater_now[0] = result_pop && (head_element == ELEMENT_GREATER0_X);
    greater_now[1] = result_pop && (head_element == ELEMENT_GREATER0_Y);
    greater_now[2] = result_pop && (head_element == ELEMENT_GREATER1_X);
    greater_now[3] = result_pop && (head_element == ELEMENT_GREATER1_Y);
  end
  wire [3:0] greater_known = greater_known_reg | greater_now;
  wire [3:0] greater_value = (greater_value_reg & ~greater_now) | ({4{result_bin}} & greater_now);

  // Flags and sign of the current component
  wire component_greater0 = greater_value[{1'b0, component_reg}];
  wire component_greater1_known = greater_known[{1'b1, component_reg}];
  wire component_greater1 = greater_value[{1'b1, component_reg}];
  wire [ELEMENT_W-1:0] component_sign = (component_reg == COMPONENT_Y) ? ELEMENT_SIGN_Y :
      ELEMENT_SIGN_X;
  wire [4:0] component_after = (component_reg == COMPONENT_X) ? STATE_TAIL : STATE_MVP;

  // ===========================================================================
  // Stop point
  // ===========================================================================
  assign active   = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE);
  assign stop_now = active && !allowed;

  // ===========================================================================
  // Bin cap
  // ===========================================================================
  wire cap_open = cap_headroom != 3'd0;
  wire cap_wide = cap_headroom[2];
  wire [2:0] cap_small = {1'b0, cap_headroom[1:0]};

  // Every request but the initialization counts toward the cap. Requests are
  // gated here, ahead of the transitions, so that a state never moves on a
  // request that is not sent.
  wire issue_open = tag_room && cap_open;

  // ===========================================================================
  // First request of a CU, also started in the cycle its previous CU ends
  // ===========================================================================
  wire start_skip = s_cu_data[`JK_CU_DESC_SKIP];
  wire start_intra = s_cu_data[`JK_CU_DESC_INTRA];
  assign start_need = s_cu_data[`JK_CU_DESC_LAST] ? 4'd2 : 4'd1;
  wire start_possible = s_cu_valid && (record_credit >= start_need) && tag_room;

  reg [`JK_CONTEXT_INDEX_W-1:0] start_context;
  reg [ELEMENT_W-1:0] start_element;
  reg [4:0] start_state;
  always @(*) begin
    if (start_skip) begin
      start_context = CONTEXT_MERGE_INDEX;
      start_element = ELEMENT_MERGE_INDEX;
      start_state   = STATE_MERGE_INDEX;
    end else if (start_intra) begin
      start_context = CONTEXT_MPM;
      start_element = ELEMENT_MPM_FLAG;
      start_state   = STATE_MPM_FLAG;
    end else begin
      start_context = CONTEXT_MERGE_FLAG;
      start_element = ELEMENT_MERGE_FLAG;
      start_state   = STATE_MERGE_FLAG;
    end
  end

  // ===========================================================================
  // Issue control
  // ===========================================================================
  // Fixed bypass runs: suffixes, the remaining intra mode and the chroma
  // mode, sent in chunks of up to four bins and cut at the cap
  reg [          4:0] run_source;
  reg [ELEMENT_W-1:0] run_element;
  reg [          4:0] run_return;
  always @(*) begin
    case (state_reg)
      STATE_PREFIX: begin
        run_source  = prefix_count_reg;
        run_element = ELEMENT_SUFFIX;
        run_return  = STATE_SIGN;
      end
      STATE_MPM_FLAG: begin
        run_source  = 5'd5;
        run_element = ELEMENT_REM_MODE;
        run_return  = STATE_CHROMA;
      end
      STATE_CHROMA_FIRST: begin
        run_source  = 5'd2;
        run_element = ELEMENT_CHROMA_MODE;
        run_return  = STATE_CU_END;
      end
      default: begin
        run_source  = run_left_reg;
        run_element = run_element_reg;
        run_return  = run_return_reg;
      end
    endcase
  end

  reg [2:0] run_chunk;
  always @(*) begin
    run_chunk = (run_source >= 5'd4) ? 3'd4 : run_source[2:0];
    if (!cap_wide && (cap_small < run_chunk)) run_chunk = cap_small;
  end

  wire [4:0] run_after = run_source - {2'd0, run_chunk};
  wire run_last = run_after == 5'd0;

  reg [ELEMENT_W-1:0] request_element;
  reg request_await;
  reg request_first;
  reg request_final_zero;
  reg request_final_one;
  reg request_last_chunk;
  reg request_unit;
  reg request_first_prefix;
  reg unit_end;
  reg want;
  reg start_cu;
  reg run_begin;
  reg finish;
  reg greater_clear;
  reg [1:0] merge_count_next;
  reg [4:0] prefix_count_next;

  always @(*) begin
    state_next           = state_reg;
    request_valid        = 1'b0;
    request_kind         = `JK_BIN_CONTEXT;
    request_context      = {`JK_CONTEXT_INDEX_W{1'b0}};
    request_count        = 3'd1;
    request_element      = ELEMENT_INIT;
    request_await        = 1'b0;
    request_first        = 1'b0;
    request_final_zero   = 1'b0;
    request_final_one    = 1'b0;
    request_last_chunk   = 1'b0;
    request_unit         = 1'b0;
    request_first_prefix = 1'b0;
    unit_end             = 1'b0;
    want                 = 1'b0;
    start_cu             = 1'b0;
    run_begin            = 1'b0;
    ctu_open             = 1'b0;
    ctu_end              = 1'b0;
    push_marker          = 1'b0;
    report_ctu           = 1'b0;
    finish               = 1'b0;
    greater_clear        = 1'b0;
    merge_count_next     = merge_count_reg;
    prefix_count_next    = prefix_count_reg;
    component_next       = component_reg;

    case (state_reg)
      STATE_INIT: begin
        if (length_zero_reg) begin
          state_next = STATE_CTU_OPEN;
        end else begin
          request_valid = tag_room;
          request_kind  = `JK_BIN_INIT;
          if (request_valid && request_ready) state_next = STATE_CTU_OPEN;
        end
      end

      // The CTU record goes out with nothing in flight, so it never meets a
      // CU record on the FIFO input
      STATE_CTU_OPEN: begin
        if (!in_flight && s_cu_valid && (record_credit != {RECORD_COUNT_W{1'b0}})) begin
          ctu_open   = 1'b1;
          state_next = STATE_CU_START;
        end
      end

      STATE_CU_START: begin
        want = s_cu_valid && (record_credit >= start_need);
        if (start_possible) start_cu = 1'b1;
      end

      STATE_MERGE_INDEX: begin
        if (value_known) begin
          if (value) begin
            want               = 1'b1;
            request_valid      = issue_open;
            request_kind       = `JK_BIN_BYPASS;
            request_element    = ELEMENT_MERGE_INDEX;
            request_final_zero = 1'b1;
            if (merge_count_reg == 2'd3) begin
              request_final_one = 1'b1;
              if (request_valid && request_ready) state_next = STATE_CU_END;
            end else begin
              request_await = 1'b1;
              if (request_valid && request_ready) merge_count_next = merge_count_reg + 2'd1;
            end
          end else begin
            unit_end = 1'b1;
          end
        end
      end

      STATE_MERGE_FLAG: begin
        if (value_known) begin
          want          = 1'b1;
          request_valid = issue_open;
          if (value) begin
            request_context    = CONTEXT_MERGE_INDEX;
            request_element    = ELEMENT_MERGE_INDEX;
            request_await      = 1'b1;
            request_final_zero = 1'b1;
            if (request_valid && request_ready) begin
              merge_count_next = 2'd1;
              state_next       = STATE_MERGE_INDEX;
            end
          end else begin
            request_context = CONTEXT_GREATER0;
            request_element = ELEMENT_GREATER0_X;
            if (request_valid && request_ready) begin
              greater_clear = 1'b1;
              state_next    = STATE_GREATER0_Y;
            end
          end
        end
      end

      STATE_GREATER0_Y: begin
        want            = 1'b1;
        request_valid   = issue_open;
        request_context = CONTEXT_GREATER0;
        request_element = ELEMENT_GREATER0_Y;
        if (request_valid && request_ready) state_next = STATE_GREATER1_X;
      end

      STATE_GREATER1_X: begin
        if (greater_known[0]) begin
          if (greater_value[0]) begin
            want            = 1'b1;
            request_valid   = issue_open;
            request_context = CONTEXT_GREATER1;
            request_element = ELEMENT_GREATER1_X;
            if (request_valid && request_ready) state_next = STATE_GREATER1_Y;
          end else begin
            state_next = STATE_GREATER1_Y;
          end
        end
      end

      STATE_GREATER1_Y: begin
        if (greater_known[1]) begin
          if (greater_value[1]) begin
            want            = 1'b1;
            request_valid   = issue_open;
            request_context = CONTEXT_GREATER1;
            request_element = ELEMENT_GREATER1_Y;
            if (request_valid && request_ready) begin
              state_next     = STATE_TAIL;
              component_next = COMPONENT_X;
            end
          end else begin
            state_next     = STATE_TAIL;
            component_next = COMPONENT_X;
          end
        end
      end

      // A component without a greater-0 flag ends at once. The X component
      // passes to the Y one, and Y's end issues the MVP flag in this cycle.
      STATE_TAIL: begin
        if (!component_greater0) begin
          if (component_reg == COMPONENT_X) begin
            state_next     = STATE_TAIL;
            component_next = COMPONENT_Y;
          end else begin
            want               = 1'b1;
            request_valid      = issue_open;
            request_context    = CONTEXT_MVP;
            request_element    = ELEMENT_MVP;
            request_final_zero = 1'b1;
            request_final_one  = 1'b1;
            if (request_valid && request_ready) state_next = STATE_CU_END;
          end
        end else if (component_greater1_known) begin
          want          = 1'b1;
          request_valid = issue_open;
          request_kind  = `JK_BIN_BYPASS;
          if (component_greater1) begin
            request_element      = ELEMENT_PREFIX;
            request_await        = 1'b1;
            request_first_prefix = 1'b1;
            if (request_valid && request_ready) begin
              prefix_count_next = 5'd1;
              state_next        = STATE_PREFIX;
            end
          end else begin
            request_element = component_sign;
            request_unit    = 1'b1;
            if (request_valid && request_ready) begin
              state_next     = component_after;
              component_next = COMPONENT_Y;
            end
          end
        end
      end

      STATE_PREFIX: begin
        if (value_known) begin
          if (value && (prefix_count_reg == PREFIX_LIMIT)) begin
            state_next = STATE_HALT;
          end else if (value) begin
            want            = 1'b1;
            request_valid   = issue_open;
            request_kind    = `JK_BIN_BYPASS;
            request_element = ELEMENT_PREFIX;
            request_await   = 1'b1;
            if (request_valid && request_ready) prefix_count_next = prefix_count_reg + 5'd1;
          end else begin
            run_begin = 1'b1;
          end
        end
      end

      STATE_SIGN: begin
        want            = 1'b1;
        request_valid   = issue_open;
        request_kind    = `JK_BIN_BYPASS;
        request_element = component_sign;
        if (request_valid && request_ready) begin
          state_next     = component_after;
          component_next = COMPONENT_Y;
        end
      end

      STATE_MVP: begin
        want               = 1'b1;
        request_valid      = issue_open;
        request_context    = CONTEXT_MVP;
        request_element    = ELEMENT_MVP;
        request_final_zero = 1'b1;
        request_final_one  = 1'b1;
        if (request_valid && request_ready) state_next = STATE_CU_END;
      end

      STATE_MPM_FLAG: begin
        if (value_known) begin
          if (value) begin
            want            = 1'b1;
            request_valid   = issue_open;
            request_kind    = `JK_BIN_BYPASS;
            request_element = ELEMENT_MPM_INDEX;
            request_await   = 1'b1;
            if (request_valid && request_ready) state_next = STATE_MPM_INDEX;
          end else begin
            run_begin = 1'b1;
          end
        end
      end

      STATE_MPM_INDEX: begin
        if (value_known) begin
          want          = 1'b1;
          request_valid = issue_open;
          if (value) begin
            request_kind    = `JK_BIN_BYPASS;
            request_element = ELEMENT_MPM_INDEX;
            if (request_valid && request_ready) state_next = STATE_CHROMA;
          end else begin
            request_context    = CONTEXT_CHROMA;
            request_element    = ELEMENT_CHROMA_FIRST;
            request_await      = 1'b1;
            request_final_zero = 1'b1;
            if (request_valid && request_ready) state_next = STATE_CHROMA_FIRST;
          end
        end
      end

      STATE_CHROMA: begin
        want               = 1'b1;
        request_valid      = issue_open;
        request_context    = CONTEXT_CHROMA;
        request_element    = ELEMENT_CHROMA_FIRST;
        request_await      = 1'b1;
        request_final_zero = 1'b1;
        if (request_valid && request_ready) state_next = STATE_CHROMA_FIRST;
      end

      STATE_CHROMA_FIRST: begin
        if (value_known) begin
          if (value) begin
            run_begin = 1'b1;
          end else begin
            unit_end = 1'b1;
          end
        end
      end

      STATE_RUN: begin
        run_begin = 1'b1;
      end

      STATE_CTU_END: begin
        if (!in_flight) begin
          ctu_end     = 1'b1;
          push_marker = 1'b1;
          if (!last_ctu) begin
            report_ctu = 1'b1;
            state_next = STATE_CTU_OPEN;
          end else if (length_zero_reg) begin
            report_ctu = 1'b1;
            finish     = 1'b1;
          end else begin
            state_next = STATE_TERMINATE;
          end
        end
      end

      STATE_TERMINATE: begin
        want            = 1'b1;
        request_valid   = issue_open;
        request_kind    = `JK_BIN_TERMINATE;
        request_element = ELEMENT_TERMINATE;
        request_await   = 1'b1;
        if (request_valid && request_ready) state_next = STATE_TERMINATE_WAIT;
      end

      STATE_TERMINATE_WAIT: begin
        if (await_now && !result_error) begin
          report_ctu = 1'b1;
          finish     = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // Fixed bypass run: the first chunk goes out in the cycle it is known
    if (run_begin) begin
      want               = 1'b1;
      request_valid      = issue_open && (run_chunk != 3'd0);
      request_kind       = `JK_BIN_BYPASS;
      request_count      = run_chunk;
      request_element    = run_element;
      request_last_chunk = run_last;
      request_final_zero = run_last && (run_element == ELEMENT_CHROMA_MODE);
      request_final_one  = request_final_zero;
      state_next         = STATE_RUN;
      if (request_valid && request_ready && run_last) state_next = run_return;
    end

    // CU end: the next CU of the CTU starts now when its descriptor is there
    if (unit_end || (state_next == STATE_CU_END)) begin
      if (unit_reg[`JK_CU_DESC_LAST]) begin
        state_next = STATE_CTU_END;
      end else begin
        state_next = STATE_CU_START;
        if (unit_end && start_possible) start_cu = 1'b1;
      end
    end

    if (start_cu) begin
      want               = cap_open || (state_reg == STATE_CU_START);
      request_valid      = cap_open;
      request_context    = start_context;
      request_element    = start_element;
      request_first      = 1'b1;
      request_await      = 1'b1;
      request_final_zero = start_skip;
      if (request_valid && request_ready) begin
        merge_count_next = 2'd1;
        state_next       = start_state;
      end else begin
        state_next = STATE_CU_START;
      end
    end

    cap_raise = want && !cap_open && !in_flight;

    if (cap_raise || finish) begin
      state_next = STATE_DONE;
    end

    if (stop_now) begin
      request_valid = 1'b0;
      ctu_open      = 1'b0;
      ctu_end       = 1'b0;
      push_marker   = 1'b0;
      report_ctu    = 1'b0;
      cap_raise     = 1'b0;
      state_next    = STATE_DONE;
    end

    if (slice_start) begin
      state_next = STATE_INIT;
    end
  end

  assign start_taken = start_cu && request_fire;

  always @(*) begin
    request_tag = {TAG_W{1'b0}};
    request_tag[TAG_ELEMENT_MSB:TAG_ELEMENT_LSB] = request_element;
    request_tag[TAG_AWAIT] = request_await;
    request_tag[TAG_FIRST] = request_first;
    request_tag[TAG_FINAL_ZERO] = request_final_zero;
    request_tag[TAG_FINAL_ONE] = request_final_one;
    request_tag[TAG_LAST_CHUNK] = request_last_chunk;
    request_tag[TAG_UNIT] = request_unit;
    request_tag[TAG_FIRST_PREFIX] = request_first_prefix;
  end

  // ===========================================================================
  // Issue-side registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (result_fault) begin
      state_reg <= slice_start ? STATE_INIT : STATE_DONE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      component_reg <= COMPONENT_X;
    end else begin
      component_reg <= component_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_reg <= {`JK_CU_DESC_W{1'b0}};
    end else if (start_taken) begin
      unit_reg <= s_cu_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_count_reg  <= 2'd0;
      prefix_count_reg <= 5'd0;
    end else begin
      merge_count_reg  <= merge_count_next;
      prefix_count_reg <= prefix_count_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_left_reg    <= 5'd0;
      run_element_reg <= {ELEMENT_W{1'b0}};
      run_return_reg  <= STATE_IDLE;
    end else if (run_begin) begin
      run_left_reg    <= request_fire ? run_after : run_source;
      run_element_reg <= run_element;
      run_return_reg  <= run_return;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      await_pending_reg <= 1'b0;
    end else if (request_fire && request_await) begin
      await_pending_reg <= 1'b1;
    end else if (await_now) begin
      await_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      await_value_reg <= 1'b0;
    end else if (await_now) begin
      await_value_reg <= result_bin;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || slice_start || greater_clear) begin
      greater_known_reg <= 4'd0;
    end else begin
      greater_known_reg <= greater_known_reg | (greater_now & {4{!result_error}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      greater_value_reg <= 4'd0;
    end else begin
      greater_value_reg <= greater_value;
    end
  end

  // ===========================================================================
  // Slice registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      length_zero_reg <= 1'b0;
    end else if (slice_start) begin
      length_zero_reg <= bits_length_zero;
    end
  end

  assign done = state_reg == STATE_DONE;

endmodule

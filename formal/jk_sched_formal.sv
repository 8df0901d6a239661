// =============================================================================
// jk_sched_formal.sv
// Proof harness of jk_sched at a small size
// =============================================================================

`include "jk_defs.vh"

module jk_sched_formal #(
    parameter NUM_ENGINES  = 4,
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                                  run,
    input wire [              NUM_CHANNELS-1:0] channel_enable,
    input wire [                          31:0] watchdog_limit,
    input wire [ NUM_CHANNELS*`JK_WEIGHT_W-1:0] weight,
    input wire [NUM_CHANNELS*`JK_BIN_CAP_W-1:0] bin_cap,
    input wire [           NUM_CHANNELS*40-1:0] desc_base,
    input wire [            NUM_CHANNELS*4-1:0] desc_size_log2,
    input wire [           NUM_CHANNELS*16-1:0] desc_producer,
    input wire [           NUM_CHANNELS*32-1:0] out_consumer,
    input wire [              NUM_CHANNELS-1:0] desc_consumer_write,
    input wire [              NUM_CHANNELS-1:0] out_producer_write,
    input wire [                          31:0] config_write_value,
    input wire [       `JK_MAX_CHANNELS*28-1:0] window_base,
    input wire [       `JK_MAX_CHANNELS*28-1:0] window_limit,
    input wire [        `JK_MAX_CHANNELS*5-1:0] ring_size_log2,
    input wire [              NUM_CHANNELS-1:0] channel_preempt,
    input wire [                          31:0] preempt_threshold,

    input wire                       m_read_ready,
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [ `JK_AXI_DATA_W-1:0] return_data,
    input wire                       return_poison,
    input wire [    NUM_ENGINES-1:0] engine_reads_idle,

    input wire [                NUM_ENGINES-1:0] header_error,
    input wire [                NUM_ENGINES-1:0] error_valid,
    input wire [   NUM_ENGINES*`JK_STATUS_W-1:0] error_status,
    input wire [      NUM_ENGINES*`JK_ROW_W-1:0] error_row,
    input wire [   NUM_ENGINES*`JK_COLUMN_W-1:0] error_column,
    input wire [NUM_ENGINES*`JK_PARTITION_W-1:0] error_rank,
    input wire [                NUM_ENGINES-1:0] slice_done,
    input wire [             NUM_ENGINES*32-1:0] committed_bytes,
    input wire [             NUM_ENGINES*16-1:0] committed_ctus,
    input wire [              NUM_ENGINES*6-1:0] bins_decoded,

    input wire [NUM_ENGINES-1:0] lane_done,
    input wire [NUM_ENGINES-1:0] lane_failed,
    input wire                   completion_ready,
    input wire                   completion_done,
    input wire                   completion_failed
);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The reach builds of takeover and release fix every input that their
  // covers do not need to values that the host, the memory and the engines
  // may give, so that synthesis folds the logic they feed. A state covered
  // there is therefore reachable in the full harness. Each channel has four
  // descriptors queued, all passing their checks, and only their gang sizes
  // are left to the solver.
`ifdef JK_FORMAL_DIRECTED
  localparam [31:0] DIRECTED_ROWS = 32'd4;
  localparam [255:0] DIRECTED_DESCRIPTOR = {
    32'd0, 32'd0, 32'd0, 32'd64, DIRECTED_ROWS << `JK_DESC_ROWS_LSB, 32'd4096, 32'd0, 32'd0
  };
  localparam [255:0] DIRECTED_SLICES_MASK = 256'd3 << (32 * `JK_DESC_WORD_FORMAT);

`ifdef JK_FORMAL_RELEASE
  wire env_run = run;
  wire [NUM_CHANNELS-1:0] env_channel_enable = channel_enable;
`else
  wire env_run = 1'b1;
  wire [NUM_CHANNELS-1:0] env_channel_enable = {NUM_CHANNELS{1'b1}};
`endif
`ifdef JK_FORMAL_RELEASE
  // OUT_CONSUMER takes one of two values, so that the holder's output ring
  // can lose its room
  reg [NUM_CHANNELS*32-1:0] env_out_consumer;
  integer d;
  always @(*) begin
    for (d = 0; d < NUM_CHANNELS; d = d + 1) begin
      env_out_consumer[d*32+:32] = {out_consumer[d*32+31], 31'd0};
    end
  end
`else
  wire [NUM_CHANNELS*32-1:0] env_out_consumer = {NUM_CHANNELS{32'd0}};
`endif
  wire [31:0] env_watchdog_limit = 32'd0;
  wire [NUM_CHANNELS*`JK_WEIGHT_W-1:0] env_weight = {NUM_CHANNELS{8'd1}};
  wire [NUM_CHANNELS*`JK_BIN_CAP_W-1:0] env_bin_cap = {NUM_CHANNELS{20'd1}};
  wire [NUM_CHANNELS*40-1:0] env_desc_base = {NUM_CHANNELS{40'd0}};
  wire [NUM_CHANNELS*4-1:0] env_desc_size_log2 = {NUM_CHANNELS{4'd4}};
  wire [NUM_CHANNELS*16-1:0] env_desc_producer = {NUM_CHANNELS{16'd4}};
  wire [NUM_CHANNELS-1:0] env_desc_consumer_write = {NUM_CHANNELS{1'b0}};
  wire [NUM_CHANNELS-1:0] env_out_producer_write = {NUM_CHANNELS{1'b0}};
  wire [31:0] env_config_write_value = 32'd0;
  wire [`JK_MAX_CHANNELS*28-1:0] env_window_base = {`JK_MAX_CHANNELS{28'd0}};
  wire [`JK_MAX_CHANNELS*28-1:0] env_window_limit = {`JK_MAX_CHANNELS{28'hFFFFFFF}};
  wire [`JK_MAX_CHANNELS*5-1:0] env_ring_size_log2 = {`JK_MAX_CHANNELS{5'd16}};
  wire env_m_read_ready = 1'b1;
  wire [`JK_READ_KIND_W-1:0] env_return_kind = `JK_READ_DESCRIPTOR;
  wire [`JK_AXI_DATA_W-1:0] env_return_data = DIRECTED_DESCRIPTOR |
      (return_data & DIRECTED_SLICES_MASK);
  wire env_return_poison = 1'b0;
  wire [NUM_ENGINES-1:0] env_header_error = {NUM_ENGINES{1'b0}};
  wire [NUM_ENGINES-1:0] env_error_valid = {NUM_ENGINES{1'b0}};
  wire [NUM_ENGINES*`JK_STATUS_W-1:0] env_error_status = {NUM_ENGINES*`JK_STATUS_W{1'b0}};
  wire [NUM_ENGINES*`JK_ROW_W-1:0] env_error_row = {NUM_ENGINES*`JK_ROW_W{1'b0}};
  wire [NUM_ENGINES*`JK_COLUMN_W-1:0] env_error_column = {NUM_ENGINES*`JK_COLUMN_W{1'b0}};
  wire [NUM_ENGINES*`JK_PARTITION_W-1:0] env_error_rank = {NUM_ENGINES*`JK_PARTITION_W{1'b0}};
  wire [NUM_ENGINES*32-1:0] env_committed_bytes = {NUM_ENGINES{32'd0}};
  wire [NUM_ENGINES*16-1:0] env_committed_ctus = {NUM_ENGINES{16'd0}};
  wire [NUM_ENGINES*6-1:0] env_bins_decoded = {NUM_ENGINES{6'd0}};
  wire [NUM_ENGINES-1:0] env_lane_failed = {NUM_ENGINES{1'b0}};
  wire env_completion_failed = 1'b0;
`ifdef JK_FORMAL_TAKEOVER_WAIT
  // Engines end their slices at once and every completion write is taken,
  // so that a gang is freed soon after a takeover
  wire [NUM_ENGINES-1:0] env_slice_done = {NUM_ENGINES{1'b1}};
  wire [NUM_ENGINES-1:0] env_engine_reads_idle = {NUM_ENGINES{1'b1}};
  wire [NUM_ENGINES-1:0] env_lane_done = {NUM_ENGINES{1'b1}};
  wire env_completion_ready = 1'b1;
`else
  wire [NUM_ENGINES-1:0] env_slice_done = slice_done;
  wire [NUM_ENGINES-1:0] env_engine_reads_idle = engine_reads_idle;
  wire [NUM_ENGINES-1:0] env_lane_done = lane_done;
  wire env_completion_ready = completion_ready;
`endif
`else
  wire env_run = run;
  wire [NUM_CHANNELS-1:0] env_channel_enable = channel_enable;
  wire [NUM_CHANNELS*32-1:0] env_out_consumer = out_consumer;
  wire [31:0] env_watchdog_limit = watchdog_limit;
  wire [NUM_CHANNELS*`JK_WEIGHT_W-1:0] env_weight = weight;
  wire [NUM_CHANNELS*`JK_BIN_CAP_W-1:0] env_bin_cap = bin_cap;
  wire [NUM_CHANNELS*40-1:0] env_desc_base = desc_base;
  wire [NUM_CHANNELS*4-1:0] env_desc_size_log2 = desc_size_log2;
  wire [NUM_CHANNELS*16-1:0] env_desc_producer = desc_producer;
  wire [NUM_CHANNELS-1:0] env_desc_consumer_write = desc_consumer_write;
  wire [NUM_CHANNELS-1:0] env_out_producer_write = out_producer_write;
  wire [31:0] env_config_write_value = config_write_value;
  wire [`JK_MAX_CHANNELS*28-1:0] env_window_base = window_base;
  wire [`JK_MAX_CHANNELS*28-1:0] env_window_limit = window_limit;
  wire [`JK_MAX_CHANNELS*5-1:0] env_ring_size_log2 = ring_size_log2;
  wire env_m_read_ready = m_read_ready;
  wire [`JK_READ_KIND_W-1:0] env_return_kind = return_kind;
  wire [`JK_AXI_DATA_W-1:0] env_return_data = return_data;
  wire env_return_poison = return_poison;
  wire [NUM_ENGINES-1:0] env_header_error = header_error;
  wire [NUM_ENGINES-1:0] env_error_valid = error_valid;
  wire [NUM_ENGINES*`JK_STATUS_W-1:0] env_error_status = error_status;
  wire [NUM_ENGINES*`JK_ROW_W-1:0] env_error_row = error_row;
  wire [NUM_ENGINES*`JK_COLUMN_W-1:0] env_error_column = error_column;
  wire [NUM_ENGINES*`JK_PARTITION_W-1:0] env_error_rank = error_rank;
  wire [NUM_ENGINES*32-1:0] env_committed_bytes = committed_bytes;
  wire [NUM_ENGINES*16-1:0] env_committed_ctus = committed_ctus;
  wire [NUM_ENGINES*6-1:0] env_bins_decoded = bins_decoded;
  wire [NUM_ENGINES-1:0] env_lane_failed = lane_failed;
  wire env_completion_failed = completion_failed;
  wire [NUM_ENGINES-1:0] env_slice_done = slice_done;
  wire [NUM_ENGINES-1:0] env_engine_reads_idle = engine_reads_idle;
  wire [NUM_ENGINES-1:0] env_lane_done = lane_done;
  wire env_completion_ready = completion_ready;
`endif

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  wire [NUM_CHANNELS*32-1:0] out_producer;
  wire [   NUM_CHANNELS-1:0] channel_busy;

  jk_sched #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .run                  (env_run),
      .channel_enable       (env_channel_enable),
      .watchdog_limit       (env_watchdog_limit),
      .weight               (env_weight),
      .bin_cap              (env_bin_cap),
      .desc_base            (env_desc_base),
      .desc_size_log2       (env_desc_size_log2),
      .desc_producer        (env_desc_producer),
      .out_consumer         (env_out_consumer),
      .desc_consumer_write  (env_desc_consumer_write),
      .out_producer_write   (env_out_producer_write),
      .config_write_value   (env_config_write_value),
      .window_base          (env_window_base),
      .window_limit         (env_window_limit),
      .ring_size_log2       (env_ring_size_log2),
      .channel_preempt      (channel_preempt),
      .save_base            ({`JK_MAX_CHANNELS{28'd0}}),
      .preempt_threshold    (preempt_threshold),
      .desc_consumer        (),
      .out_producer         (out_producer),
      .channel_busy         (channel_busy),
      .channel_stopped      (),
      .engine_busy          (),
      .retire_valid         (),
      .retire_channel       (),
      .retire_failed        (),
      .visible_valid        (),
      .visible_channel      (),
      .visible_tag          (),
      .visible_status       (),
      .stop_valid           (),
      .stop_channel         (),
      .stop_tag             (),
      .stop_status          (),
      .count_bins           (),
      .count_engines        (),
      .suspend_count_increment(),
      .head_valid           (),
      .head_channel         (),
      .head_slices_log2     (),
      .reserve_valid        (),
      .reserve_channel      (),
      .reserve_engines      (),
      .desc_take_valid      (),
      .desc_take_channel    (),
      .m_read_valid         (),
      .m_read_ready         (env_m_read_ready),
      .m_read_address       (),
      .m_read_beats         (),
      .m_read_channel       (),
      .return_valid         (return_valid),
      .return_kind          (env_return_kind),
      .return_data          (env_return_data),
      .return_poison        (env_return_poison),
      .engine_reads_idle    (env_engine_reads_idle),
      .start_valid          (),
      .start_channel        (),
      .start_frame_address  (),
      .start_frame_length   (),
      .start_slices_log2    (),
      .start_slice_index    (),
      .start_rows           (),
      .start_bin_cap        (),
      .start_region_bytes   (),
      .start_first          (),
      .start_resume         (),
      .start_save_address   (),
      .start_gang_mask      (),
      .start_gang_base      (),
      .start_watchdog_limit (),
      .frame_abort          (),
      .frame_stop_valid     (),
      .frame_stop_row       (),
      .frame_stop_column    (),
      .frame_stop_rank      (),
      .header_error         (env_header_error),
      .error_valid          (env_error_valid),
      .error_status         (env_error_status),
      .error_row            (env_error_row),
      .error_column         (env_error_column),
      .error_rank           (env_error_rank),
      .slice_done           (env_slice_done),
      .committed_bytes      (env_committed_bytes),
      .committed_ctus       (env_committed_ctus),
      .bins_decoded         (env_bins_decoded),
      .suspend_request      (),
      .suspend_group_valid  (),
      .suspend_group        (),
      .suspend_ready        ({NUM_ENGINES{1'b0}}),
      .remaining_bits       ({(NUM_ENGINES * 35) {1'b0}}),
      .suspend_answer_valid ({NUM_ENGINES{1'b0}}),
      .suspend_answer_take  ({NUM_ENGINES{1'b0}}),
      .suspend_answer_group ({(NUM_ENGINES * 8) {1'b0}}),
      .suspend_done         ({NUM_ENGINES{1'b0}}),
      .engine_owned         (),
      .engine_gang_base     (),
      .engine_gang_size_log2(),
      .region_valid         (),
      .region_channel       (),
      .region_offset        (),
      .region_bytes         (),
      .lane_done            (env_lane_done),
      .lane_failed          (env_lane_failed),
      .completion_valid     (),
      .completion_ready     (env_completion_ready),
      .completion_channel   (),
      .completion_offset    (),
      .completion_data      (),
      .completion_done      (completion_done),
      .completion_failed    (env_completion_failed)
  );

  // ---------------------------------------------------------------------------
  // Assumptions: what the registers and the host promise
  // ---------------------------------------------------------------------------
  reg initial_reg = 1'b1;
  always @(posedge clk) initial_reg <= 1'b0;

  reg [NUM_CHANNELS*32-1:0] out_consumer_last;
  reg [NUM_CHANNELS*32-1:0] out_producer_last;
  reg [NUM_CHANNELS*5-1:0] ring_size_last;
  reg [NUM_CHANNELS-1:0] enable_last;
  always @(posedge clk) begin
    out_consumer_last <= env_out_consumer;
    out_producer_last <= out_producer;
    ring_size_last    <= env_ring_size_log2[NUM_CHANNELS*5-1:0];
    enable_last       <= env_channel_enable;
  end

  // The first cycle is in reset
  always @(*) begin
    if (initial_reg) assume (!rst_n);
  end

  integer c;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      // Configuration writes reach only a disabled, idle channel
      assume (!(env_out_producer_write[c] || env_desc_consumer_write[c]) ||
              (!env_channel_enable[c] && !channel_busy[c]));
      if (!initial_reg && env_channel_enable[c] && enable_last[c]) begin
        // The ring size is locked while the channel is enabled
        assume (env_ring_size_log2[c*5+:5] == ring_size_last[c*5+:5]);
`ifndef JK_FORMAL_CONSUMER_FREE
        // The host moves its consumer index forward, never past the producer
        assume (env_out_consumer[c*32+:32] - out_consumer_last[c*32+:32] <=
                out_producer_last[c*32+:32] - out_consumer_last[c*32+:32]);
`endif
      end
    end
  end

  // The memory interface returns a descriptor only for a read it accepted
  reg [3:0] descriptor_reads_reg;
  wire descriptor_request = dut.m_read_valid && env_m_read_ready;
  wire descriptor_return = return_valid && env_return_kind == `JK_READ_DESCRIPTOR;
  always @(posedge clk) begin
    if (!rst_n) begin
      descriptor_reads_reg <= 4'd0;
    end else begin
      descriptor_reads_reg <= descriptor_reads_reg + {3'd0, descriptor_request} -
          {3'd0, descriptor_return};
    end
  end
  always @(*) begin
    if (descriptor_return) assume (descriptor_reads_reg != 4'd0);
  end

`ifdef JK_FORMAL_TAKEOVER
`ifndef JK_FORMAL_TAKEOVER_WAIT
  // Heads of two widths ready together
  always @(posedge clk) begin
    if (!initial_reg && rst_n) begin
      cover_two_widths :
      cover (dut.fetch.head_ready[0] && dut.fetch.head_ready[1] && !dut.fetch.head_error_reg[0] &&
             !dut.fetch.head_error_reg[1] &&
             dut.fetch.head_slices_reg[0] != dut.fetch.head_slices_reg[1]);
    end
  end
`endif
`endif

  // ---------------------------------------------------------------------------
  // Lemmas: the owner table, the admission and the gang controllers agree
  // ---------------------------------------------------------------------------
  // These hold in every reachable state and let the induction step discard
  // unreachable ones. They are checked like the properties.
  localparam [2:0] STATE_REGIONS = 3'd3;
  localparam [2:0] STATE_START = 3'd4;
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_RETIRE = 3'd5;
  localparam GANG_LOG2_MAX = (NUM_ENGINES >= 8) ? 3 : (NUM_ENGINES >= 4) ? 2 :
      (NUM_ENGINES >= 2) ? 1 : 0;

  function automatic [7:0] lemma_block;
    input [2:0] base;
    input [1:0] size_log2;
    begin
      lemma_block = ((9'd1 << (4'd1 << size_log2)) - 9'd1) << base;
    end
  endfunction

  function automatic [3:0] lemma_count;
    input [7:0] mask;
    integer i;
    begin
      lemma_count = 4'd0;
      for (i = 0; i < 8; i = i + 1) lemma_count = lemma_count + {3'd0, mask[i]};
    end
  endfunction

  reg lemma_started = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) lemma_started <= 1'b1;
  end

  wire [2:0] admit_state = dut.admit.commit.state_reg;
  wire admit_placing = admit_state == STATE_REGIONS || admit_state == STATE_START;
  wire [2:0] admit_base = dut.admit.commit.frame_base_reg;
  wire [1:0] admit_size = dut.admit.commit.frame_slices_reg;

  genvar b;
  generate
    for (b = 0; b < NUM_ENGINES; b = b + 1) begin : gen_lemma_base
      wire [2:0] phase = dut.frame.phase_reg[b];
      wire [1:0] size = dut.frame.gang_size_reg[b];
      wire owned = dut.admit.commit.owned_reg[b];
      wire [2:0] owner_base = dut.admit.commit.owner_base_reg[b];
      wire [1:0] owner_size = dut.admit.commit.owner_size_reg[b];
      always @(posedge clk) begin
        if (lemma_started && rst_n) begin
          lemma_phase_legal : assert (phase <= PHASE_RETIRE);
          lemma_phase_owned :
          assert (phase == PHASE_IDLE || (owned && owner_base == b && owner_size == size));
          lemma_owned_live :
          assert (!owned || dut.frame.phase_reg[owner_base] != PHASE_IDLE ||
                                     (admit_placing && admit_base == owner_base));
        end
      end
    end
  endgenerate

  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_lemma_head
      always @(posedge clk) begin
        if (lemma_started && rst_n) begin
          lemma_head_size :
          assert (!dut.fetch.head_valid_reg[h] || dut.fetch.head_error_reg[h] ||
                                    dut.fetch.head_slices_reg[h] <= GANG_LOG2_MAX);
          lemma_next_size :
          assert (!dut.fetch.next_valid_reg[h] || dut.fetch.next_error_reg[h] ||
                                    dut.fetch.next_slices_reg[h] <= GANG_LOG2_MAX);
        end
      end
    end
  endgenerate

  // Descriptor checks pass only legal gang sizes down the fetch pipeline
  genvar k;
  generate
    for (k = 1; k <= 7; k = k + 1) begin : gen_lemma_stage
      always @(posedge clk) begin
        if (lemma_started && rst_n) begin
          lemma_stage_size :
          assert (!dut.fetch.check.side_ok_reg[k] ||
                  dut.fetch.check.side_slices_reg[k] <= GANG_LOG2_MAX);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (lemma_started && rst_n) begin
      lemma_decode_size :
      assert (!dut.fetch.check.decode_fields_ok_reg ||
              dut.fetch.check.decode_slices_reg <= GANG_LOG2_MAX);
    end
  end


  always @(posedge clk) begin
    if (lemma_started && rst_n) begin
      lemma_state_legal : assert (admit_state <= STATE_START);
      lemma_placing :
      assert (!admit_placing || ((lemma_block(
          admit_base, admit_size
      ) >> NUM_ENGINES) == 8'd0 && (admit_base & ((3'd1 << admit_size) - 3'd1)) == 3'd0 &&
          (admit_state != STATE_REGIONS || dut.admit.commit.slice_reg <=
           (3'd1 << admit_size) - 3'd1) && dut.admit.commit.frame_mask_reg == lemma_block(
          admit_base, admit_size
      ) && dut.admit.commit.owned_reg[admit_base] && dut.admit.commit.owner_base_reg[admit_base] ==
          admit_base && dut.admit.commit.owner_size_reg[admit_base] == admit_size &&
          dut.frame.phase_reg[admit_base] == PHASE_IDLE &&
          dut.frame.pending_size_reg == admit_size));
      lemma_claim :
      assert (!dut.admit.claim_reg ||
                            (dut.admit.claim_size_reg <= GANG_LOG2_MAX &&
                             dut.admit.claim_channel_reg < NUM_CHANNELS &&
                             (!dut.admit.reserve_valid_reg ||
                              (dut.admit.reserve_channel_reg < NUM_CHANNELS &&
                               dut.admit.claim_channel_reg != dut.admit.reserve_channel_reg &&
                               (4'd1 << dut.admit.claim_size_reg) >
                               lemma_count(dut.admit.reserve_mask_reg)))));
      // A credit verdict is only ever written with its checked flag, and the
      // check visits every channel in turn
      lemma_credit :
      assert ((dut.admit.commit.credit_ok_reg & ~dut.admit.commit.credit_checked_reg) == {NUM_CHANNELS{1'b0}} &&
              dut.admit.commit.credit_channel_reg < NUM_CHANNELS);
      // A standing reservation is a block of the last claimed size
      lemma_reserve_size :
      assert (dut.admit.claim_reg || !dut.admit.reserve_valid_reg ||
                                   lemma_count(dut.admit.reserve_mask_reg) ==
                                   (4'd1 << dut.admit.claim_size_reg));
      // The engines are never ready for a suspension here, so whatever
      // PREEMPT and the threshold, no request, suspension or resume is under
      // way
      lemma_no_suspension :
      assert (dut.preempt.request_stage_reg[1] == {NUM_ENGINES{1'b0}} &&
              dut.preempt.request_stage_reg[2] == {NUM_ENGINES{1'b0}} &&
              dut.preempt.request_stage_reg[3] == {NUM_ENGINES{1'b0}} &&
              dut.preempt.request_reg == {NUM_ENGINES{1'b0}} &&
              dut.preempt.taken_reg == {NUM_ENGINES{1'b0}} &&
              dut.preempt.suspending_reg == {NUM_CHANNELS{1'b0}} &&
              dut.preempt.suspended_reg == {NUM_CHANNELS{1'b0}} &&
              dut.preempt.increment_reg == {NUM_CHANNELS{1'b0}} &&
              dut.frame.suspended_reg == {NUM_ENGINES{1'b0}} &&
              !dut.admit.commit.frame_resume_reg);
    end
  end

endmodule

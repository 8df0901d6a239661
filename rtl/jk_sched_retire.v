// =============================================================================
// jk_sched_retire.v
// Frame slots, completion entries and in-order visibility
// =============================================================================

`include "jk_defs.vh"

module jk_sched_retire #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter SLOTS        = 16,
    parameter SLOT_W       = 4,
    parameter POOL_COUNT_W = 7
) (
    input wire clk,
    input wire rst_n,

    // Slot allocation
    input wire                     slot_allocate,
    input wire [       SLOT_W-1:0] slot_allocate_index,
    input wire [`JK_CHANNEL_W-1:0] slot_allocate_channel,
    input wire                     slot_allocate_desc,
    input wire [ `JK_ENGINE_W-1:0] slot_allocate_base,
    input wire [              1:0] slot_allocate_slices_log2,
    input wire [             31:0] slot_allocate_start,
    input wire [             31:0] slot_allocate_end,
    input wire [             31:0] slot_allocate_size,
    input wire [             31:0] slot_allocate_tag,
    input wire [             15:0] slot_allocate_desc_index,

    // Suspended frames, and the new gang of a resumed one
    input  wire [       SLOTS-1:0] slot_suspended,
    input  wire                    resume_fire,
    input  wire [      SLOT_W-1:0] resume_slot,
    output wire [NUM_CHANNELS-1:0] suspended_discard,

    // Finished gangs and their slots
    input  wire [       NUM_ENGINES-1:0] gang_ready,
    input  wire [NUM_ENGINES*SLOT_W-1:0] gang_ready_slot,
    input  wire [    NUM_ENGINES*32-1:0] gang_ready_status,
    input  wire [       NUM_ENGINES-1:0] gang_ready_zero,
    output wire [             SLOTS-1:0] slot_done,
    input  wire [    NUM_ENGINES*32-1:0] committed_bytes,
    input  wire [    NUM_ENGINES*16-1:0] committed_ctus,

    // Completion writer
    output wire                     completion_valid,
    input  wire                     completion_ready,
    output wire [`JK_CHANNEL_W-1:0] completion_channel,
    output wire [             31:0] completion_offset,
    output wire [            511:0] completion_data,
    input  wire                     completion_done,
    input  wire                     completion_failed,

    // To admission
    output wire [       SLOTS-1:0] slot_free,
    output wire [NUM_CHANNELS-1:0] channel_full,
    output wire [NUM_CHANNELS-1:0] allocation_reset,

    // Registers
    input  wire [   NUM_CHANNELS-1:0] out_producer_write,
    input  wire [               31:0] config_write_value,
    output wire [NUM_CHANNELS*32-1:0] out_producer,
    output wire [   NUM_CHANNELS-1:0] channel_frames_busy,
    output wire [   NUM_CHANNELS-1:0] channel_stopped,
    output wire [   NUM_CHANNELS-1:0] channel_slot_held,
    output wire [   POOL_COUNT_W-1:0] pool_used,

    output wire                     retire_valid,
    output wire [`JK_CHANNEL_W-1:0] retire_channel,
    output wire                     retire_failed,
    output wire                     visible_valid,
    output wire [`JK_CHANNEL_W-1:0] visible_channel,
    output wire [             31:0] visible_tag,
    output wire [             31:0] visible_status,
    output wire                     stop_valid,
    output wire [`JK_CHANNEL_W-1:0] stop_channel,
    output wire [             31:0] stop_tag,
    output wire [             31:0] stop_status
);

  // Frames in flight per channel. One engine still allows two, so that a
  // channel's next frame can wait for the engine while its last one retires.
  localparam FLIGHT_LIMIT = (NUM_ENGINES > 1) ? NUM_ENGINES : 2;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam SEQ_W = 4;
  localparam [1:0] ATTEMPTS_LAST = 2'd2;

  // Slot states
  localparam [2:0] SLOT_RUN = 3'd0;
  localparam [2:0] SLOT_READY = 3'd1;
  localparam [2:0] SLOT_ISSUED = 3'd2;
  localparam [2:0] SLOT_RETIRED = 3'd3;
  localparam [2:0] SLOT_FAILED = 3'd4;

  // Completion issue states
  localparam [1:0] ISSUE_IDLE = 2'd0;
  localparam [1:0] ISSUE_BUILD = 2'd1;
  localparam [1:0] ISSUE_OFFER = 2'd2;

  integer e;
  integer i;
  integer c;
  integer s;
  genvar h;

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  reg [        SLOTS-1:0] slot_valid_reg;
  reg [`JK_CHANNEL_W-1:0] slot_channel_reg  [       0:SLOTS-1];
  reg [              2:0] slot_state_reg    [       0:SLOTS-1];
  reg [ `JK_ENGINE_W-1:0] slot_base_reg     [       0:SLOTS-1];
  reg [              1:0] slot_slices_reg   [       0:SLOTS-1];
  reg [             31:0] slot_start_reg    [       0:SLOTS-1];
  reg [             31:0] slot_size_reg     [       0:SLOTS-1];
  reg [             31:0] slot_end_reg      [       0:SLOTS-1];
  reg [             31:0] slot_tag_reg      [       0:SLOTS-1];
  reg [             15:0] slot_index_reg    [       0:SLOTS-1];
  reg [        SEQ_W-1:0] slot_seq_reg      [       0:SLOTS-1];
  reg [             31:0] slot_status_reg   [       0:SLOTS-1];
  reg [        SLOTS-1:0] slot_zero_reg;
  reg [              1:0] slot_attempts_reg [       0:SLOTS-1];

  // Channel state
  reg [             31:0] producer_reg      [0:NUM_CHANNELS-1];
  reg [        SEQ_W-1:0] admit_seq_reg     [0:NUM_CHANNELS-1];
  reg [        SEQ_W-1:0] visible_seq_reg   [0:NUM_CHANNELS-1];
  reg [   `JK_ENGINE_W:0] inflight_reg      [0:NUM_CHANNELS-1];
  reg [ NUM_CHANNELS-1:0] stopped_reg;
  reg [        SEQ_W-1:0] stop_seq_reg      [0:NUM_CHANNELS-1];

  // ---------------------------------------------------------------------------
  // Completion issue
  // ---------------------------------------------------------------------------
  reg [              1:0] issue_state_reg;
  reg [       SLOT_W-1:0] issue_slot_reg;
  reg [            511:0] issue_data_reg;
  reg [`JK_CHANNEL_W-1:0] issue_channel_reg;
  reg [             31:0] issue_offset_reg;

  // Round robin from the slot last handed over, so that a ready slot waits
  // for at most SLOTS - 1 other entries however fast the lower slots refill
  reg [        SLOTS-1:0] slot_ready;
  reg [       SLOT_W-1:0] ready_slot;
  reg                     ready_found;
  reg [       SLOT_W-1:0] ready_first_slot;
  reg [       SLOT_W-1:0] ready_after_slot;
  reg                     ready_after_found;
  always @(*) begin
    ready_found       = 1'b0;
    ready_first_slot  = {SLOT_W{1'b0}};
    ready_after_found = 1'b0;
    ready_after_slot  = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      slot_ready[i] = slot_valid_reg[i] && slot_state_reg[i] == SLOT_READY;
      if (slot_ready[i]) begin
        ready_found      = 1'b1;
        ready_first_slot = i[SLOT_W-1:0];
        if (i[SLOT_W-1:0] > issue_slot_reg) begin
          ready_after_found = 1'b1;
          ready_after_slot  = i[SLOT_W-1:0];
        end
      end
    end
    ready_slot = ready_after_found ? ready_after_slot : ready_first_slot;
  end

  // Entry of the slot being built
  reg [511:0] build_data;
  reg [`JK_ENGINE_W-1:0] build_engine;
  reg build_counts;
  always @(*) begin
    build_data = 512'd0;
    build_data[`JK_COMPLETION_WORD_TAG*32+:32] = slot_tag_reg[issue_slot_reg];
    build_data[`JK_COMPLETION_WORD_STATUS*32+:32] = slot_status_reg[issue_slot_reg];
    build_data[`JK_COMPLETION_WORD_INDEX*32+:32] = {16'd0, slot_index_reg[issue_slot_reg]};
    build_data[(`JK_COMPLETION_WORD_INDEX+1)*32+:32] = slot_size_reg[issue_slot_reg];
    for (s = 0; s < 8; s = s + 1) begin
      build_engine = slot_base_reg[issue_slot_reg] + s[2:0];
      build_counts = !slot_zero_reg[issue_slot_reg] &&
          (s < (1 << slot_slices_reg[issue_slot_reg])) && ({1'b0, build_engine} < NUM_ENGINES[`JK_ENGINE_W:0]);
      for (e = 0; e < NUM_ENGINES; e = e + 1) begin
        if (build_counts && build_engine == e[`JK_ENGINE_W-1:0]) begin
          build_data[(`JK_COMPLETION_WORD_BYTES+s)*32+:32] = committed_bytes[e*32+:32];
          build_data[`JK_COMPLETION_WORD_CTUS*32+s*16+:16] = committed_ctus[e*16+:16];
        end
      end
    end
  end

  wire issue_accept = (issue_state_reg == ISSUE_OFFER) && completion_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_state_reg   <= ISSUE_IDLE;
      issue_slot_reg    <= {SLOT_W{1'b0}};
      issue_data_reg    <= 512'd0;
      issue_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      issue_offset_reg  <= 32'd0;
    end else begin
      case (issue_state_reg)
        ISSUE_IDLE: begin
          if (ready_found) begin
            issue_slot_reg  <= ready_slot;
            issue_state_reg <= ISSUE_BUILD;
          end
        end
        ISSUE_BUILD: begin
          issue_data_reg    <= build_data;
          issue_channel_reg <= slot_channel_reg[issue_slot_reg];
          issue_offset_reg  <= slot_start_reg[issue_slot_reg];
          issue_state_reg   <= ISSUE_OFFER;
        end
        default: begin
          if (completion_ready) begin
            issue_state_reg <= ISSUE_IDLE;
          end
        end
      endcase
    end
  end

  assign completion_valid   = issue_state_reg == ISSUE_OFFER;
  assign completion_channel = issue_channel_reg;
  assign completion_offset  = issue_offset_reg;
  assign completion_data    = issue_data_reg;

  // Completions are answered in issue order
  wire              answer_valid;
  wire [SLOT_W-1:0] answer_slot;
  wire              answer_s_ready;

  jk_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) answer_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_accept),
      .s_ready(answer_s_ready),
      .s_data (issue_slot_reg),
      .m_valid(answer_valid),
      .m_ready(completion_done),
      .m_data (answer_slot),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire answer_retry = completion_done && completion_failed &&
      (slot_attempts_reg[answer_slot] != ATTEMPTS_LAST);
  wire answer_give_up = completion_done && completion_failed && !answer_retry;
  wire answer_written = completion_done && !completion_failed;

  wire [31:0] give_up_status = {
    6'd0,
    slot_status_reg[answer_slot][`JK_ENTRY_SLICES_MSB:`JK_ENTRY_SLICES_LSB],
    17'd0,
    `JK_LOCATION_FRAME,
    `JK_STATUS_WRITE
  };

  // ---------------------------------------------------------------------------
  // Visibility and drop of a stopped channel
  // ---------------------------------------------------------------------------
  reg [SEQ_W-1:0] slot_channel_seq[0:SLOTS-1];
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_channel_seq[i] = {SEQ_W{1'b0}};
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (slot_channel_reg[i] == c[`JK_CHANNEL_W-1:0]) begin
          slot_channel_seq[i] = visible_seq_reg[c];
        end
      end
    end
  end

  reg [SLOTS-1:0] slot_visible;
  reg [SLOT_W-1:0] visible_slot;
  reg visible_found;
  always @(*) begin
    visible_found = 1'b0;
    visible_slot  = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      slot_visible[i] = slot_valid_reg[i] && slot_state_reg[i] == SLOT_RETIRED &&
          slot_seq_reg[i] == slot_channel_seq[i];
      if (slot_visible[i]) begin
        visible_found = 1'b1;
        visible_slot  = i[SLOT_W-1:0];
      end
    end
  end
  // The pick is applied in the next cycle, and no pick is made in that cycle,
  // so the search never sees a half-updated channel
  reg                     apply_valid_reg;
  reg [       SLOT_W-1:0] apply_slot_reg;
  reg [`JK_CHANNEL_W-1:0] apply_channel;
  reg [             31:0] apply_end_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      apply_valid_reg <= 1'b0;
      apply_slot_reg  <= {SLOT_W{1'b0}};
      apply_channel   <= {`JK_CHANNEL_W{1'b0}};
      apply_end_reg   <= 32'd0;
    end else begin
      apply_valid_reg <= visible_found && !apply_valid_reg;
      apply_slot_reg  <= visible_slot;
      apply_channel   <= slot_channel_reg[visible_slot];
      apply_end_reg   <= slot_end_reg[visible_slot];
    end
  end

  reg [NUM_CHANNELS-1:0] channel_active;
  reg [NUM_CHANNELS-1:0] channel_head_failed;
  reg [NUM_CHANNELS-1:0] channel_drop;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      channel_active[c] = 1'b0;
      channel_head_failed[c] = 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (slot_valid_reg[i] && slot_channel_reg[i] == c[`JK_CHANNEL_W-1:0]) begin
          // A suspended frame waits for a resume that a stop can withhold
          if ((slot_state_reg[i] == SLOT_RUN && !slot_suspended[i]) ||
              slot_state_reg[i] == SLOT_READY || slot_state_reg[i] == SLOT_ISSUED) begin
            channel_active[c] = 1'b1;
          end
          if (slot_state_reg[i] == SLOT_FAILED && slot_seq_reg[i] == visible_seq_reg[c]) begin
            channel_head_failed[c] = 1'b1;
          end
        end
      end
      channel_drop[c] = stopped_reg[c] && !channel_active[c] && channel_head_failed[c];
    end
  end

  // A suspended frame younger than the frame that stopped its channel never
  // resumes, and is dropped with the channel's other frames
  reg [NUM_CHANNELS-1:0] discard_bits;
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      discard_bits[c] = 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (slot_valid_reg[i] && slot_suspended[i] && stopped_reg[c] &&
            slot_channel_reg[i] == c[`JK_CHANNEL_W-1:0] &&
            (slot_seq_reg[i] - visible_seq_reg[c]) > (stop_seq_reg[c] - visible_seq_reg[c])) begin
          discard_bits[c] = 1'b1;
        end
      end
    end
  end

  reg [SLOTS-1:0] slot_drop;
  reg [SEQ_W-1:0] allocate_seq;
  always @(*) begin
    allocate_seq = {SEQ_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (slot_allocate_channel == c[`JK_CHANNEL_W-1:0]) begin
        allocate_seq = admit_seq_reg[c];
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_drop[i] = 1'b0;
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (slot_channel_reg[i] == c[`JK_CHANNEL_W-1:0] && channel_drop[c]) begin
          slot_drop[i] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot table updates
  // ---------------------------------------------------------------------------
  reg [31:0] desc_status;
  always @(*) begin
    desc_status = 32'd0;
    desc_status[`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] = `JK_STATUS_DESC;
    desc_status[`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] = `JK_LOCATION_FRAME;
    desc_status[`JK_ENTRY_SLICES_MSB:`JK_ENTRY_SLICES_LSB] = slot_allocate_slices_log2;
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (!rst_n) begin
        slot_valid_reg[i]    <= 1'b0;
        slot_channel_reg[i]  <= {`JK_CHANNEL_W{1'b0}};
        slot_state_reg[i]    <= SLOT_RUN;
        slot_base_reg[i]     <= {`JK_ENGINE_W{1'b0}};
        slot_slices_reg[i]   <= 2'd0;
        slot_start_reg[i]    <= 32'd0;
        slot_size_reg[i]     <= 32'd0;
        slot_end_reg[i]      <= 32'd0;
        slot_tag_reg[i]      <= 32'd0;
        slot_index_reg[i]    <= 16'd0;
        slot_seq_reg[i]      <= {SEQ_W{1'b0}};
        slot_status_reg[i]   <= 32'd0;
        slot_zero_reg[i]     <= 1'b0;
        slot_attempts_reg[i] <= 2'd0;
      end else begin
        if (slot_allocate && slot_allocate_index == i[SLOT_W-1:0]) begin
          slot_valid_reg[i]    <= 1'b1;
          slot_channel_reg[i]  <= slot_allocate_channel;
          slot_state_reg[i]    <= slot_allocate_desc ? SLOT_READY : SLOT_RUN;
          slot_base_reg[i]     <= slot_allocate_base;
          slot_slices_reg[i]   <= slot_allocate_slices_log2;
          slot_start_reg[i]    <= slot_allocate_start;
          slot_size_reg[i]     <= slot_allocate_size;
          slot_end_reg[i]      <= slot_allocate_end;
          slot_tag_reg[i]      <= slot_allocate_tag;
          slot_index_reg[i]    <= slot_allocate_desc_index;
          slot_seq_reg[i]      <= allocate_seq;
          slot_status_reg[i]   <= desc_status;
          slot_zero_reg[i]     <= slot_allocate_desc;
          slot_attempts_reg[i] <= 2'd0;
        end

        for (e = 0; e < NUM_ENGINES; e = e + 1) begin
          if (gang_ready[e] && gang_ready_slot[e*SLOT_W+:SLOT_W] == i[SLOT_W-1:0]) begin
            slot_state_reg[i]  <= SLOT_READY;
            slot_status_reg[i] <= gang_ready_status[e*32+:32];
            slot_zero_reg[i]   <= gang_ready_zero[e];
          end
        end

        if (resume_fire && resume_slot == i[SLOT_W-1:0]) begin
          slot_base_reg[i] <= slot_allocate_base;
        end

        if (issue_accept && issue_slot_reg == i[SLOT_W-1:0]) begin
          slot_state_reg[i] <= SLOT_ISSUED;
        end

        if (answer_valid && completion_done && answer_slot == i[SLOT_W-1:0]) begin
          if (answer_written) begin
            slot_state_reg[i] <= SLOT_RETIRED;
          end else if (answer_retry) begin
            slot_state_reg[i]    <= SLOT_READY;
            slot_attempts_reg[i] <= slot_attempts_reg[i] + 2'd1;
          end else begin
            slot_state_reg[i] <= SLOT_FAILED;
          end
        end

        if (apply_valid_reg && apply_slot_reg == i[SLOT_W-1:0]) begin
          slot_valid_reg[i] <= 1'b0;
        end

        if (slot_valid_reg[i] && slot_drop[i]) begin
          slot_valid_reg[i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel updates
  // ---------------------------------------------------------------------------
  // Every channel holds one slot of its own, and the slots past each
  // channel's first come from a shared pool. The count lags the frame
  // counts by a cycle, and admission waits a cycle after each commit.
  reg [  `JK_ENGINE_W:0] inflight_next [0:NUM_CHANNELS-1];
  reg [POOL_COUNT_W-1:0] pool_next;
  reg [POOL_COUNT_W-1:0] pool_used_reg;
  always @(*) begin
    pool_next = {POOL_COUNT_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      inflight_next[c] = inflight_reg[c];
      if (channel_drop[c]) begin
        inflight_next[c] = {(`JK_ENGINE_W + 1) {1'b0}};
      end else begin
        case ({
          slot_allocate && slot_allocate_channel == c[`JK_CHANNEL_W-1:0],
          apply_valid_reg && apply_channel == c[`JK_CHANNEL_W-1:0]
        })
          2'b10:   inflight_next[c] = inflight_reg[c] + 1'b1;
          2'b01:   inflight_next[c] = inflight_reg[c] - 1'b1;
          default: ;
        endcase
      end
      if (inflight_reg[c] > 1) begin
        pool_next = pool_next + {{(POOL_COUNT_W - `JK_ENGINE_W - 1) {1'b0}}, inflight_reg[c]} -
            {{(POOL_COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_used_reg <= {POOL_COUNT_W{1'b0}};
    end else begin
      pool_used_reg <= pool_next;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        producer_reg[c]    <= 32'd0;
        admit_seq_reg[c]   <= {SEQ_W{1'b0}};
        visible_seq_reg[c] <= {SEQ_W{1'b0}};
        inflight_reg[c]    <= {(`JK_ENGINE_W + 1) {1'b0}};
        stopped_reg[c]     <= 1'b0;
        stop_seq_reg[c]    <= {SEQ_W{1'b0}};
      end else begin
        if (out_producer_write[c]) begin
          producer_reg[c] <= config_write_value;
        end else if (apply_valid_reg && apply_channel == c[`JK_CHANNEL_W-1:0]) begin
          // Frames become visible in reservation order, so the producer index
          // moves to the end of the frame's reservation
          producer_reg[c] <= apply_end_reg;
        end

        if (apply_valid_reg && apply_channel == c[`JK_CHANNEL_W-1:0]) begin
          visible_seq_reg[c] <= visible_seq_reg[c] + 1'b1;
        end

        inflight_reg[c] <= inflight_next[c];
        if (channel_drop[c]) begin
          admit_seq_reg[c] <= visible_seq_reg[c];
          stopped_reg[c]   <= 1'b0;
        end else begin
          if (slot_allocate && slot_allocate_channel == c[`JK_CHANNEL_W-1:0]) begin
            admit_seq_reg[c] <= admit_seq_reg[c] + 1'b1;
          end
          if (answer_valid && answer_give_up && slot_channel_reg[answer_slot] == c[`JK_CHANNEL_W-1:0]) begin
            stopped_reg[c]  <= 1'b1;
            stop_seq_reg[c] <= slot_seq_reg[answer_slot];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events and outputs
  // ---------------------------------------------------------------------------
  reg retire_valid_reg;
  reg [`JK_CHANNEL_W-1:0] retire_channel_reg;
  reg retire_failed_reg;
  reg visible_valid_reg;
  reg [`JK_CHANNEL_W-1:0] visible_channel_reg;
  reg [31:0] visible_tag_reg;
  reg [31:0] visible_status_reg;
  reg stop_valid_reg;
  reg [`JK_CHANNEL_W-1:0] stop_channel_reg;
  reg [31:0] stop_tag_reg;
  reg [31:0] stop_status_reg;

  wire [`JK_STATUS_W-1:0] answer_code = slot_status_reg[answer_slot][`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg    <= 1'b0;
      retire_channel_reg  <= {`JK_CHANNEL_W{1'b0}};
      retire_failed_reg   <= 1'b0;
      visible_valid_reg   <= 1'b0;
      visible_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      visible_tag_reg     <= 32'd0;
      visible_status_reg  <= 32'd0;
      stop_valid_reg      <= 1'b0;
      stop_channel_reg    <= {`JK_CHANNEL_W{1'b0}};
      stop_tag_reg        <= 32'd0;
      stop_status_reg     <= 32'd0;
    end else begin
      // Event fields change only with their event, so they never carry the
      // unknown contents of an empty answer FIFO
      retire_valid_reg <= answer_valid && (answer_written || answer_give_up);
      visible_valid_reg <= apply_valid_reg;
      stop_valid_reg <= answer_valid && answer_give_up;
      if (answer_valid && (answer_written || answer_give_up)) begin
        retire_channel_reg <= slot_channel_reg[answer_slot];
        retire_failed_reg  <= answer_give_up || (answer_code != `JK_STATUS_OK);
      end
      if (apply_valid_reg) begin
        visible_channel_reg <= apply_channel;
        visible_tag_reg     <= slot_tag_reg[apply_slot_reg];
        visible_status_reg  <= slot_status_reg[apply_slot_reg];
      end
      if (answer_valid && answer_give_up) begin
        stop_channel_reg <= slot_channel_reg[answer_slot];
        stop_tag_reg     <= slot_tag_reg[answer_slot];
        stop_status_reg  <= give_up_status;
      end
    end
  end

  assign retire_valid      = retire_valid_reg;
  assign retire_channel    = retire_channel_reg;
  assign retire_failed     = retire_failed_reg;
  assign visible_valid     = visible_valid_reg;
  assign visible_channel   = visible_channel_reg;
  assign visible_tag       = visible_tag_reg;
  assign visible_status    = visible_status_reg;
  assign stop_valid        = stop_valid_reg;
  assign stop_channel      = stop_channel_reg;
  assign stop_tag          = stop_tag_reg;
  assign stop_status       = stop_status_reg;

  assign slot_free         = ~slot_valid_reg;
  assign allocation_reset  = channel_drop;
  assign suspended_discard = discard_bits;
  assign pool_used         = pool_used_reg;

  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_channel
      assign out_producer[h*32+:32] = producer_reg[h];
      assign channel_full[h] = inflight_reg[h] >= FLIGHT_LIMIT[`JK_ENGINE_W:0];
      assign channel_frames_busy[h] = (inflight_reg[h] != 0) || stopped_reg[h];
      assign channel_stopped[h] = stopped_reg[h];
      assign channel_slot_held[h] = inflight_reg[h] != 0;
    end
  endgenerate

  // A slot whose gang may be freed: its entry is written or given up
  generate
    for (h = 0; h < SLOTS; h = h + 1) begin : gen_slot_done
      assign slot_done[h] = !slot_valid_reg[h] || slot_state_reg[h] == SLOT_RETIRED ||
          slot_state_reg[h] == SLOT_FAILED;
    end
  endgenerate

  wire unused_signals = &{1'b0, answer_s_ready};

endmodule

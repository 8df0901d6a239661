// =============================================================================
// jk_sched_commit.v
// Output-ring credit, frame commit and engine start
// =============================================================================

`include "jk_defs.vh"

module jk_sched_commit #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter SLOTS        = 16,
    parameter SLOT_W       = 4
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire                                  run,
    input wire [              NUM_CHANNELS-1:0] channel_enable,
    input wire [           NUM_CHANNELS*32-1:0] out_consumer,
    input wire [        `JK_MAX_CHANNELS*5-1:0] ring_size_log2,
    input wire [NUM_CHANNELS*`JK_BIN_CAP_W-1:0] bin_cap,
    input wire [                          31:0] watchdog_limit,
    input wire [              NUM_CHANNELS-1:0] out_producer_write,
    input wire [                          31:0] config_write_value,

    // Head slots
    input wire [NUM_CHANNELS-1:0] head_ready,
    input wire [NUM_CHANNELS-1:0] head_error,
    input wire [NUM_CHANNELS-1:0] channel_stopped,
    input wire [NUM_CHANNELS*2-1:0] head_slices_log2,
    input wire [NUM_CHANNELS*32-1:0] head_total,

    output wire                     head_read_enable,
    output wire [`JK_CHANNEL_W-1:0] head_read_channel,
    input  wire [   `JK_ADDR_W-1:0] head_read_address,
    input  wire [             31:0] head_read_length,
    input  wire [    `JK_ROW_W-1:0] head_read_rows,
    input  wire [             31:0] head_read_tag,
    input  wire [             15:0] head_read_index,
    input  wire [             31:0] head_read_region_big,
    input  wire [             31:0] head_read_region_small,

    output wire                     head_take,
    output wire                     slot_take,
    output wire [`JK_CHANNEL_W-1:0] head_take_channel,
    output wire                     desc_take_valid,
    output wire [`JK_CHANNEL_W-1:0] desc_take_channel,

    // Suspended frames as heads, and their resume
    input  wire [       NUM_CHANNELS-1:0] channel_resumable,
    input  wire [     NUM_CHANNELS*2-1:0] resume_slices_log2,
    input  wire [         `JK_ADDR_W-1:0] resume_address,
    input  wire [                   31:0] resume_length,
    input  wire [          `JK_ROW_W-1:0] resume_rows,
    input  wire [                   31:0] resume_region_start,
    input  wire [                   31:0] resume_region_big,
    input  wire [                   31:0] resume_region_small,
    input  wire [                    2:0] resume_region_split,
    input  wire [             SLOT_W-1:0] resume_slot,
    input  wire [`JK_MAX_CHANNELS*28-1:0] save_base,
    output wire                           resume_fire,
    output wire [      `JK_CHANNEL_W-1:0] resume_channel,

    // Frame of each started gang
    output wire [`JK_CHANNEL_W-1:0] gang_start_channel,
    output wire [   `JK_ADDR_W-1:0] gang_start_address,
    output wire [             31:0] gang_start_length,
    output wire [    `JK_ROW_W-1:0] gang_start_rows,
    output wire [              1:0] gang_start_slices_log2,
    output wire [             31:0] gang_start_region_start,
    output wire [             31:0] gang_start_region_big,
    output wire [             31:0] gang_start_region_small,
    output wire [              2:0] gang_start_region_split,
    output wire [       SLOT_W-1:0] gang_start_slot,

    // Output-ring credit
    output wire [NUM_CHANNELS-1:0] credit_ok,
    output wire [NUM_CHANNELS-1:0] credit_checked,

    // Pick and reservation
    output wire                       pick_ready,
    input  wire                       pick_admit,
    input  wire [  `JK_CHANNEL_W-1:0] pick_channel,
    output wire                       commit_decide,
    input  wire                       reserve_valid,
    input  wire [  `JK_CHANNEL_W-1:0] reserve_channel,
    input  wire [`JK_MAX_ENGINES-1:0] reserve_mask,

    // Frame slots and release
    input wire [          SLOTS-1:0] slot_free,
    input wire [    NUM_ENGINES-1:0] engine_release,
    input wire [   NUM_CHANNELS-1:0] allocation_reset,
    input wire [NUM_CHANNELS*32-1:0] out_producer,

    output wire                     slot_allocate,
    output wire [       SLOT_W-1:0] slot_allocate_index,
    output wire [`JK_CHANNEL_W-1:0] slot_allocate_channel,
    output wire                     slot_allocate_desc,
    output wire [ `JK_ENGINE_W-1:0] slot_allocate_base,
    output wire [              1:0] slot_allocate_slices_log2,
    output wire [             31:0] slot_allocate_start,
    output wire [             31:0] slot_allocate_end,
    output wire [             31:0] slot_allocate_size,
    output wire [             31:0] slot_allocate_tag,
    output wire [             15:0] slot_allocate_desc_index,

    output wire                    gang_start,
    output wire [`JK_ENGINE_W-1:0] gang_start_base,

    // Owner table
    output wire [NUM_ENGINES-1:0] engine_owned,
    output wire [NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base,
    output wire [NUM_ENGINES*2-1:0] engine_gang_size_log2,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] engine_channel,

    // Engine start
    output wire [              NUM_ENGINES-1:0] start_valid,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] start_channel,
    output wire [   NUM_ENGINES*`JK_ADDR_W-1:0] start_frame_address,
    output wire [           NUM_ENGINES*32-1:0] start_frame_length,
    output wire [            NUM_ENGINES*2-1:0] start_slices_log2,
    output wire [ NUM_ENGINES*`JK_ENGINE_W-1:0] start_slice_index,
    output wire [    NUM_ENGINES*`JK_ROW_W-1:0] start_rows,
    output wire [NUM_ENGINES*`JK_BIN_CAP_W-1:0] start_bin_cap,
    output wire [           NUM_ENGINES*32-1:0] start_region_bytes,
    output wire [              NUM_ENGINES-1:0] start_first,
    output wire [              NUM_ENGINES-1:0] start_resume,
    output wire [   NUM_ENGINES*`JK_ADDR_W-1:0] start_save_address,
    output wire [  NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask,
    output wire [ NUM_ENGINES*`JK_ENGINE_W-1:0] start_gang_base,
    output wire [           NUM_ENGINES*32-1:0] start_watchdog_limit,

    // Record regions
    output wire [              NUM_ENGINES-1:0] region_valid,
    output wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel,
    output wire [           NUM_ENGINES*32-1:0] region_offset,
    output wire [           NUM_ENGINES*32-1:0] region_bytes
);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_COMMIT = 3'd2;
  localparam [2:0] STATE_REGIONS = 3'd3;
  localparam [2:0] STATE_START = 3'd4;

  // The used space is worked out in the first three stages and later stages
  // only carry it, so the check can be made as long as the fetch's head age
  // but no shorter than three.
  localparam integer CREDIT_STAGES = `JK_CREDIT_STAGES;
  localparam integer CREDIT_USED_STAGE = 3;

  // A shorter check is refused through a module that does not exist, so
  // every tool that elaborates the RTL stops there
  generate
    if (CREDIT_STAGES < CREDIT_USED_STAGE) begin : gen_credit_stages_too_few
      jk_sched_credit_stages_below_three credit_stages_too_few ();
    end
  endgenerate

  // Channel index width
  localparam integer CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  integer                     c;
  integer                     e;
  integer                     k;

  reg     [              2:0] state_reg;

  // ---------------------------------------------------------------------------
  // Output-ring credit check
  // ---------------------------------------------------------------------------
  // A channel's credit can only shrink when its allocation or its head
  // changes, and both drop its head out of ready. So a credit bit is cleared
  // whenever the head is not ready, and set only by a check that saw the same
  // ready head at its start and at its end.
  reg     [             31:0] allocation_reg             [               0:NUM_CHANNELS-1];
  reg     [             31:0] allocation_sum_reg         [               0:NUM_CHANNELS-1];
  reg     [ NUM_CHANNELS-1:0] credit_ok_reg;
  reg     [ NUM_CHANNELS-1:0] credit_checked_reg;

  reg     [`JK_CHANNEL_W-1:0] credit_channel_reg;
  reg     [  CREDIT_STAGES:1] credit_valid_reg;
  reg     [`JK_CHANNEL_W-1:0] credit_stage_channel_reg   [                1:CREDIT_STAGES];
  reg     [             31:0] credit_allocation_reg;
  reg     [             31:0] credit_consumer_reg;
  reg     [             31:0] credit_total_reg           [                1:CREDIT_STAGES];
  reg     [              4:0] credit_ring_reg            [                1:CREDIT_STAGES];
  reg     [             16:0] credit_used_low_reg;
  reg     [             15:0] credit_allocation_high_reg;
  reg     [             15:0] credit_consumer_high_reg;
  reg     [             31:0] credit_used_reg            [CREDIT_USED_STAGE:CREDIT_STAGES];

  // Channel under check
  reg     [             31:0] credit_pick_allocation;
  reg     [             31:0] credit_pick_consumer;
  reg     [             31:0] credit_pick_total;
  reg     [              4:0] credit_pick_ring;
  reg                         credit_pick_ready;
  always @(*) begin
    credit_pick_allocation = 32'd0;
    credit_pick_consumer = 32'd0;
    credit_pick_total = 32'd0;
    credit_pick_ring = 5'd0;
    credit_pick_ready = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (credit_channel_reg == c[`JK_CHANNEL_W-1:0]) begin
        credit_pick_allocation = allocation_reg[c];
        credit_pick_consumer = out_consumer[c*32+:32];
        credit_pick_total = head_total[c*32+:32];
        credit_pick_ring = ring_size_log2[c*5+:5];
        credit_pick_ready = head_ready[c];
      end
    end
  end

  wire [`JK_CHANNEL_W-1:0] credit_done_channel = credit_stage_channel_reg[CREDIT_STAGES];
  wire credit_fits = ({1'b0, credit_used_reg[CREDIT_STAGES]} +
      {1'b0, credit_total_reg[CREDIT_STAGES]}) <= (33'd1 << credit_ring_reg[CREDIT_STAGES]);
  localparam integer CREDIT_LAST_VALUE = NUM_CHANNELS - 1;
  localparam [`JK_CHANNEL_W-1:0] CREDIT_LAST = CREDIT_LAST_VALUE[`JK_CHANNEL_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_channel_reg <= {`JK_CHANNEL_W{1'b0}};
      credit_valid_reg <= {CREDIT_STAGES{1'b0}};
      credit_allocation_reg <= 32'd0;
      credit_consumer_reg <= 32'd0;
      credit_used_low_reg <= 17'd0;
      credit_allocation_high_reg <= 16'd0;
      credit_consumer_high_reg <= 16'd0;
      for (k = 1; k <= CREDIT_STAGES; k = k + 1) begin
        credit_stage_channel_reg[k] <= {`JK_CHANNEL_W{1'b0}};
        credit_total_reg[k] <= 32'd0;
        credit_ring_reg[k] <= 5'd0;
      end
      for (k = CREDIT_USED_STAGE; k <= CREDIT_STAGES; k = k + 1) begin
        credit_used_reg[k] <= 32'd0;
      end
    end else begin
      credit_channel_reg <= (credit_channel_reg == CREDIT_LAST) ? {`JK_CHANNEL_W{1'b0}} :
          credit_channel_reg + 1'b1;

      // Channel values
      credit_valid_reg[1] <= credit_pick_ready;
      credit_stage_channel_reg[1] <= credit_channel_reg;
      credit_allocation_reg <= credit_pick_allocation;
      credit_consumer_reg <= credit_pick_consumer;
      credit_total_reg[1] <= credit_pick_total;
      credit_ring_reg[1] <= credit_pick_ring;

      // Used space in halves
      credit_used_low_reg <= {1'b0, credit_allocation_reg[15:0]} - {1'b0, credit_consumer_reg[15:0]};
      credit_allocation_high_reg <= credit_allocation_reg[31:16];
      credit_consumer_high_reg <= credit_consumer_reg[31:16];
      credit_used_reg[CREDIT_USED_STAGE] <= {
        credit_allocation_high_reg - credit_consumer_high_reg - {15'd0, credit_used_low_reg[16]},
        credit_used_low_reg[15:0]
      };

      // Carried stages
      for (k = CREDIT_USED_STAGE + 1; k <= CREDIT_STAGES; k = k + 1) begin
        credit_used_reg[k] <= credit_used_reg[k-1];
      end
      for (k = 2; k <= CREDIT_STAGES; k = k + 1) begin
        credit_valid_reg[k] <= credit_valid_reg[k-1];
        credit_stage_channel_reg[k] <= credit_stage_channel_reg[k-1];
        credit_total_reg[k] <= credit_total_reg[k-1];
        credit_ring_reg[k] <= credit_ring_reg[k-1];
      end
    end
  end

  // Credit verdict
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n || !head_ready[c]) begin
        credit_ok_reg[c]      <= 1'b0;
        credit_checked_reg[c] <= 1'b0;
      end else if (credit_valid_reg[CREDIT_STAGES] && credit_done_channel == c[`JK_CHANNEL_W-1:0]) begin
        credit_ok_reg[c]      <= credit_fits;
        credit_checked_reg[c] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Owner table
  // ---------------------------------------------------------------------------
  reg [NUM_ENGINES-1:0] owned_reg;
  reg [`JK_ENGINE_W-1:0] owner_base_reg[0:NUM_ENGINES-1];
  reg [1:0] owner_size_reg[0:NUM_ENGINES-1];
  reg [`JK_CHANNEL_W-1:0] owner_channel_reg[0:NUM_ENGINES-1];

  // Free engines
  reg [`JK_MAX_ENGINES-1:0] engine_free;
  always @(*) begin
    for (e = 0; e < `JK_MAX_ENGINES; e = e + 1) begin
      engine_free[e] = (e < NUM_ENGINES) ? !owned_reg[e%NUM_ENGINES] : 1'b0;
    end
  end

  wire [`JK_MAX_ENGINES-1:0] engine_open = engine_free & ~reserve_mask;

  // Lowest free aligned block
  function automatic [`JK_ENGINE_W-1:0] lowest_block;
    input [`JK_MAX_ENGINES-1:0] free;
    input [1:0] size;
    integer b;
    begin
      lowest_block = {`JK_ENGINE_W{1'b0}};
      case (size)
        2'd0: begin
          for (b = 7; b >= 0; b = b - 1) begin
            if (free[b]) lowest_block = b[2:0];
          end
        end
        2'd1: begin
          for (b = 3; b >= 0; b = b - 1) begin
            if (&free[2*b+:2]) lowest_block = {b[1:0], 1'b0};
          end
        end
        2'd2: begin
          if (&free[7:4]) lowest_block = 3'd4;
          if (&free[3:0]) lowest_block = 3'd0;
        end
        default: lowest_block = 3'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Chosen frame
  // ---------------------------------------------------------------------------
  reg [`JK_CHANNEL_W-1:0] chosen_reg;
  reg commit_last_reg;

  // The chosen channel is always below NUM_CHANNELS, so these selects never
  // leave their vectors
  wire [CHANNEL_INDEX_W-1:0] chosen_index = chosen_reg[CHANNEL_INDEX_W-1:0];
  wire chosen_resume = channel_resumable[chosen_index];
  wire [1:0] chosen_slices = chosen_resume ? resume_slices_log2[chosen_reg*2+:2] :
      head_slices_log2[chosen_reg*2+:2];
  wire [31:0] chosen_total = head_total[chosen_reg*32+:32];
  wire [31:0] chosen_end = allocation_sum_reg[chosen_index];
  wire [`JK_BIN_CAP_W-1:0] chosen_bin_cap = bin_cap[chosen_reg*`JK_BIN_CAP_W+:`JK_BIN_CAP_W];
  wire [31:0] chosen_start = allocation_reg[chosen_index];
  wire chosen_desc = head_error[chosen_index] && !chosen_resume;
  wire chosen_enable = channel_enable[chosen_index];
  wire chosen_ready = head_ready[chosen_index];
  wire chosen_stopped = channel_stopped[chosen_index];
  // A suspended frame resumes whatever ENABLE, STOPPED and its slot head
  wire commit_valid = (state_reg == STATE_COMMIT) && run &&
      (chosen_resume || (chosen_enable && !chosen_stopped && chosen_ready));
  wire [`JK_ADDR_W-1:0] chosen_save_address = {save_base[chosen_reg*28+:28], 12'd0};
  wire chosen_holder = reserve_valid && (reserve_channel == chosen_reg);

  // Lowest free slot
  reg [SLOT_W-1:0] free_slot;
  integer s;
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (slot_free[s]) begin
        free_slot = s[SLOT_W-1:0];
      end
    end
  end

  // Gang block
  wire [`JK_ENGINE_W-1:0] free_base = lowest_block(
      chosen_holder ? engine_free : engine_open, chosen_slices
  );

  wire [3:0] chosen_count = 4'd1 << chosen_slices;
  wire [`JK_MAX_ENGINES-1:0] chosen_mask = (8'hFF >> (4'd8 - chosen_count)) << free_base;

  // ---------------------------------------------------------------------------
  // Frame registers
  // ---------------------------------------------------------------------------
  reg [`JK_ADDR_W-1:0] frame_address_reg;
  reg [31:0] frame_length_reg;
  reg [1:0] frame_slices_reg;
  reg [`JK_ROW_W-1:0] frame_rows_reg;
  reg [`JK_BIN_CAP_W-1:0] frame_bin_cap_reg;
  reg [31:0] frame_watchdog_reg;
  reg [`JK_ENGINE_W-1:0] frame_base_reg;
  reg [`JK_MAX_ENGINES-1:0] frame_mask_reg;
  reg [31:0] frame_big_reg;
  reg [31:0] frame_small_reg;
  reg [2:0] frame_split_reg;
  reg [31:0] cursor_reg;
  reg [31:0] allocation_start_reg;
  reg [`JK_ENGINE_W-1:0] slice_reg;
  reg [NUM_ENGINES-1:0] start_valid_reg;
  reg frame_resume_reg;
  reg [`JK_ADDR_W-1:0] frame_save_reg;
  reg [31:0] frame_region_start_reg;
  reg [SLOT_W-1:0] frame_slot_reg;
  reg [31:0] region_offset_reg[0:NUM_ENGINES-1];
  reg [31:0] region_bytes_reg[0:NUM_ENGINES-1];

  wire [31:0] slice_bytes = (slice_reg < frame_split_reg) ? frame_big_reg : frame_small_reg;
  wire [`JK_ENGINE_W-1:0] slice_engine = frame_base_reg + slice_reg;
  wire [`JK_ENGINE_W-1:0] slice_last = (3'd1 << frame_slices_reg) - 3'd1;

  // Read, commit and start
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg              <= STATE_IDLE;
      chosen_reg             <= {`JK_CHANNEL_W{1'b0}};
      frame_address_reg      <= {`JK_ADDR_W{1'b0}};
      frame_length_reg       <= 32'd0;
      frame_slices_reg       <= 2'd0;
      frame_rows_reg         <= {`JK_ROW_W{1'b0}};
      frame_bin_cap_reg      <= {`JK_BIN_CAP_W{1'b0}};
      frame_watchdog_reg     <= 32'd0;
      frame_base_reg         <= {`JK_ENGINE_W{1'b0}};
      frame_mask_reg         <= {`JK_MAX_ENGINES{1'b0}};
      frame_big_reg          <= 32'd0;
      frame_small_reg        <= 32'd0;
      frame_split_reg        <= 3'd0;
      cursor_reg             <= 32'd0;
      allocation_start_reg   <= 32'd0;
      slice_reg              <= {`JK_ENGINE_W{1'b0}};
      start_valid_reg        <= {NUM_ENGINES{1'b0}};
      frame_resume_reg       <= 1'b0;
      frame_save_reg         <= {`JK_ADDR_W{1'b0}};
      frame_region_start_reg <= 32'd0;
      frame_slot_reg         <= {SLOT_W{1'b0}};
    end else begin
      start_valid_reg <= {NUM_ENGINES{1'b0}};
      case (state_reg)
        STATE_IDLE: begin
          if (pick_admit) begin
            chosen_reg <= pick_channel;
            state_reg  <= STATE_READ;
          end
        end
        STATE_READ: begin
          allocation_start_reg <= chosen_start;
          state_reg <= STATE_COMMIT;
        end
        STATE_COMMIT: begin
          if (!commit_valid || chosen_desc) begin
            state_reg <= STATE_IDLE;
          end else if (chosen_resume) begin
            // The frame's own fields and regions, from before its suspension
            frame_address_reg      <= resume_address;
            frame_length_reg       <= resume_length;
            frame_slices_reg       <= chosen_slices;
            frame_rows_reg         <= resume_rows;
            frame_bin_cap_reg      <= chosen_bin_cap;
            frame_watchdog_reg     <= watchdog_limit;
            frame_base_reg         <= free_base;
            frame_mask_reg         <= chosen_mask;
            frame_big_reg          <= resume_region_big;
            frame_small_reg        <= resume_region_small;
            frame_split_reg        <= resume_region_split;
            frame_resume_reg       <= 1'b1;
            frame_save_reg         <= chosen_save_address;
            frame_region_start_reg <= resume_region_start;
            frame_slot_reg         <= resume_slot;
            cursor_reg             <= resume_region_start + 32'd`JK_COMPLETION_BYTES;
            slice_reg              <= {`JK_ENGINE_W{1'b0}};
            state_reg              <= STATE_REGIONS;
          end else begin
            frame_address_reg      <= head_read_address;
            frame_length_reg       <= head_read_length;
            frame_slices_reg       <= chosen_slices;
            frame_rows_reg         <= head_read_rows;
            frame_bin_cap_reg      <= chosen_bin_cap;
            frame_watchdog_reg     <= watchdog_limit;
            frame_base_reg         <= free_base;
            frame_mask_reg         <= chosen_mask;
            frame_big_reg          <= head_read_region_big;
            frame_small_reg        <= head_read_region_small;
            frame_split_reg        <= head_read_rows[2:0] & (chosen_count[2:0] - 3'd1);
            frame_resume_reg       <= 1'b0;
            frame_save_reg         <= chosen_save_address;
            frame_region_start_reg <= allocation_start_reg;
            frame_slot_reg         <= free_slot;
            cursor_reg             <= allocation_start_reg + 32'd`JK_COMPLETION_BYTES;
            slice_reg              <= {`JK_ENGINE_W{1'b0}};
            state_reg              <= STATE_REGIONS;
          end
        end
        STATE_REGIONS: begin
          cursor_reg <= cursor_reg + slice_bytes;
          slice_reg  <= slice_reg + 3'd1;
          if (slice_reg == slice_last) begin
            state_reg <= STATE_START;
          end
        end
        STATE_START: begin
          start_valid_reg <= frame_mask_reg[NUM_ENGINES-1:0];
          state_reg       <= STATE_IDLE;
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Slice regions
  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        region_offset_reg[e] <= 32'd0;
        region_bytes_reg[e]  <= 32'd0;
      end else if (state_reg == STATE_REGIONS && slice_engine == e[`JK_ENGINE_W-1:0]) begin
        region_offset_reg[e] <= cursor_reg;
        region_bytes_reg[e]  <= slice_bytes;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output-ring allocation
  // ---------------------------------------------------------------------------
  // The next value is summed a cycle ahead, because the allocation and the
  // head's total both hold for cycles before any commit
  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        allocation_sum_reg[c] <= 32'd0;
      end else begin
        allocation_sum_reg[c] <= allocation_reg[c] + head_total[c*32+:32];
      end
    end
  end

  wire commit_fire = commit_valid && !chosen_resume;
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_last_reg <= 1'b0;
    end else begin
      commit_last_reg <= commit_fire;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        allocation_reg[c] <= 32'd0;
      end else if (out_producer_write[c]) begin
        allocation_reg[c] <= config_write_value;
      end else if (allocation_reset[c]) begin
        allocation_reg[c] <= out_producer[c*32+:32];
      end else if (commit_fire && chosen_reg == c[`JK_CHANNEL_W-1:0]) begin
        allocation_reg[c] <= allocation_sum_reg[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESC take and ownership
  // ---------------------------------------------------------------------------
  reg desc_take_reg;
  reg [`JK_CHANNEL_W-1:0] desc_take_channel_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_take_reg         <= 1'b0;
      desc_take_channel_reg <= {`JK_CHANNEL_W{1'b0}};
    end else begin
      desc_take_reg         <= commit_fire && chosen_desc;
      desc_take_channel_reg <= chosen_reg;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        owned_reg[e]         <= 1'b0;
        owner_base_reg[e]    <= {`JK_ENGINE_W{1'b0}};
        owner_size_reg[e]    <= 2'd0;
        owner_channel_reg[e] <= {`JK_CHANNEL_W{1'b0}};
      end else if (commit_valid && !chosen_desc && chosen_mask[e]) begin
        owned_reg[e]         <= 1'b1;
        owner_base_reg[e]    <= free_base;
        owner_size_reg[e]    <= chosen_slices;
        owner_channel_reg[e] <= chosen_reg;
      end else if (engine_release[e]) begin
        owned_reg[e] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign credit_ok = credit_ok_reg;
  assign credit_checked = credit_checked_reg;

  // The head memories are read a cycle after the pick, from the register,
  // because the pick and the read together miss the clock
  assign head_read_enable = state_reg == STATE_READ;
  assign head_read_channel = chosen_reg;
  assign pick_ready = (state_reg == STATE_IDLE) && !commit_last_reg;
  assign commit_decide = state_reg == STATE_COMMIT;

  assign head_take = commit_valid;
  assign slot_take = commit_fire;
  assign resume_fire = commit_valid && chosen_resume;
  assign resume_channel = chosen_reg;

  assign gang_start_channel = chosen_reg;
  assign gang_start_address = frame_address_reg;
  assign gang_start_length = frame_length_reg;
  assign gang_start_rows = frame_rows_reg;
  assign gang_start_slices_log2 = frame_slices_reg;
  assign gang_start_region_start = frame_region_start_reg;
  assign gang_start_region_big = frame_big_reg;
  assign gang_start_region_small = frame_small_reg;
  assign gang_start_region_split = frame_split_reg;
  assign gang_start_slot = frame_slot_reg;
  assign head_take_channel = chosen_reg;
  assign desc_take_valid = desc_take_reg;
  assign desc_take_channel = desc_take_channel_reg;

  assign slot_allocate = commit_fire;
  assign slot_allocate_index = free_slot;
  assign slot_allocate_channel = chosen_reg;
  assign slot_allocate_desc = chosen_desc;
  assign slot_allocate_base = free_base;
  assign slot_allocate_slices_log2 = chosen_slices;
  assign slot_allocate_start = allocation_start_reg;
  assign slot_allocate_end = chosen_end;
  assign slot_allocate_size = chosen_total;
  assign slot_allocate_tag = head_read_tag;
  assign slot_allocate_desc_index = head_read_index;

  assign gang_start = state_reg == STATE_START;
  assign gang_start_base = frame_base_reg;

  genvar h;
  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_engine
      localparam [`JK_ENGINE_W-1:0] ENGINE_INDEX = h;

      assign engine_owned[h] = owned_reg[h];
      assign engine_gang_base[h*`JK_ENGINE_W+:`JK_ENGINE_W] = owner_base_reg[h];
      assign engine_gang_size_log2[h*2+:2] = owner_size_reg[h];
      assign engine_channel[h*`JK_CHANNEL_W+:`JK_CHANNEL_W] = owner_channel_reg[h];

      assign start_valid[h] = start_valid_reg[h];
      assign start_channel[h*`JK_CHANNEL_W+:`JK_CHANNEL_W] = chosen_reg;
      assign start_frame_address[h*`JK_ADDR_W+:`JK_ADDR_W] = frame_address_reg;
      assign start_frame_length[h*32+:32] = frame_length_reg;
      assign start_slices_log2[h*2+:2] = frame_slices_reg;
      assign start_slice_index[h*`JK_ENGINE_W+:`JK_ENGINE_W] = ENGINE_INDEX - frame_base_reg;
      assign start_rows[h*`JK_ROW_W+:`JK_ROW_W] = frame_rows_reg;
      assign start_bin_cap[h*`JK_BIN_CAP_W+:`JK_BIN_CAP_W] = frame_bin_cap_reg;
      assign start_region_bytes[h*32+:32] = region_bytes_reg[h];
      assign start_first[h] = ENGINE_INDEX == frame_base_reg;
      assign start_resume[h] = start_valid_reg[h] && frame_resume_reg;
      assign start_save_address[h*`JK_ADDR_W+:`JK_ADDR_W] = frame_save_reg;
      assign start_gang_mask[h*NUM_ENGINES+:NUM_ENGINES] = frame_mask_reg[NUM_ENGINES-1:0];
      assign start_gang_base[h*`JK_ENGINE_W+:`JK_ENGINE_W] = frame_base_reg;
      assign start_watchdog_limit[h*32+:32] = frame_watchdog_reg;

      assign region_valid[h] = start_valid_reg[h];
      assign region_channel[h*`JK_CHANNEL_W+:`JK_CHANNEL_W] = chosen_reg;
      assign region_offset[h*32+:32] = region_offset_reg[h];
      assign region_bytes[h*32+:32] = region_bytes_reg[h];
    end
  endgenerate

  wire unused_mask = &{1'b0, frame_mask_reg};

endmodule

// =============================================================================
// jk_sched_frame.v
// Gang control: earliest error, broadcast and drain
// =============================================================================

`include "jk_defs.vh"

module jk_sched_frame #(
    parameter NUM_ENGINES = 8,
    parameter SLOTS       = 16,
    parameter SLOT_W      = 4
) (
    input wire clk,
    input wire rst_n,

    // Gang's slot and start
    input wire                    slot_allocate,
    input wire [      SLOT_W-1:0] slot_allocate_index,
    input wire                    slot_allocate_desc,
    input wire [             1:0] slot_allocate_slices_log2,
    input wire                    gang_start,
    input wire [`JK_ENGINE_W-1:0] gang_start_base,
    input wire                    resume_fire,
    input wire [      SLOT_W-1:0] resume_slot,
    input wire [             1:0] resume_slices_log2,

    input wire [             NUM_ENGINES-1:0] engine_owned,
    input wire [NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base,

    // Engine status
    input wire [                NUM_ENGINES-1:0] header_error,
    input wire [                NUM_ENGINES-1:0] error_valid,
    input wire [   NUM_ENGINES*`JK_STATUS_W-1:0] error_status,
    input wire [      NUM_ENGINES*`JK_ROW_W-1:0] error_row,
    input wire [   NUM_ENGINES*`JK_COLUMN_W-1:0] error_column,
    input wire [NUM_ENGINES*`JK_PARTITION_W-1:0] error_rank,
    input wire [                NUM_ENGINES-1:0] slice_done,
    input wire [                NUM_ENGINES-1:0] engine_reads_idle,
    input wire [                NUM_ENGINES-1:0] lane_done,
    input wire [                NUM_ENGINES-1:0] lane_failed,

    // Suspension of each gang
    input  wire [NUM_ENGINES-1:0] suspend_taken,
    input  wire [NUM_ENGINES-1:0] suspend_done,
    output wire [NUM_ENGINES-1:0] gang_running,
    output wire [NUM_ENGINES-1:0] gang_error,
    output wire [NUM_ENGINES-1:0] gang_suspended,
    output wire [NUM_ENGINES-1:0] gang_ended,

    // Frame broadcast and abort
    output wire [                NUM_ENGINES-1:0] frame_stop_valid,
    output wire [      NUM_ENGINES*`JK_ROW_W-1:0] frame_stop_row,
    output wire [   NUM_ENGINES*`JK_COLUMN_W-1:0] frame_stop_column,
    output wire [NUM_ENGINES*`JK_PARTITION_W-1:0] frame_stop_rank,
    output wire [                NUM_ENGINES-1:0] frame_abort,

    // Finished gangs to the slot table, and their release
    output wire [       NUM_ENGINES-1:0] gang_ready,
    output wire [NUM_ENGINES*SLOT_W-1:0] gang_ready_slot,
    output wire [    NUM_ENGINES*32-1:0] gang_ready_status,
    output wire [       NUM_ENGINES-1:0] gang_ready_zero,
    input  wire [             SLOTS-1:0] slot_done,
    output wire [       NUM_ENGINES-1:0] engine_release
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam KEY_W = 1 + `JK_ROW_W + `JK_COLUMN_W + `JK_PARTITION_W;
  localparam ENTRY_W = 1 + KEY_W + `JK_STATUS_W;

  // Gang phases
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_SETTLE = 3'd1;
  localparam [2:0] PHASE_RUN = 3'd2;
  localparam [2:0] PHASE_FINAL = 3'd3;
  localparam [2:0] PHASE_DRAIN = 3'd4;
  localparam [2:0] PHASE_RETIRE = 3'd5;
  localparam [2:0] PHASE_SAVE_FINAL = 3'd6;
  localparam [2:0] PHASE_SAVE_DRAIN = 3'd7;

  // Engine status from the previous frame can take this long to clear
  localparam [2:0] SETTLE_CYCLES = 3'd7;
  // The error reduction takes this long to reflect the last error
  localparam [2:0] FINAL_CYCLES = 3'd6;

  integer                       e;
  integer                       i;
  integer                       s;

  // ---------------------------------------------------------------------------
  // Engine status inputs, registered
  // ---------------------------------------------------------------------------
  reg     [`JK_MAX_ENGINES-1:0] input_error_reg;
  reg     [`JK_MAX_ENGINES-1:0] input_watchdog_reg;
  reg     [`JK_MAX_ENGINES-1:0] input_done_reg;
  reg     [`JK_MAX_ENGINES-1:0] input_idle_reg;
  reg     [`JK_MAX_ENGINES-1:0] input_failed_reg;
  reg     [`JK_MAX_ENGINES-1:0] input_restore_reg;
  reg     [`JK_MAX_ENGINES-1:0] input_saved_reg;
  reg     [          KEY_W-1:0] input_key_reg      [0:`JK_MAX_ENGINES-1];
  reg     [   `JK_STATUS_W-1:0] input_status_reg   [0:`JK_MAX_ENGINES-1];

  always @(posedge clk) begin
    for (e = 0; e < `JK_MAX_ENGINES; e = e + 1) begin
      if (!rst_n || e >= NUM_ENGINES) begin
        input_error_reg[e]    <= 1'b0;
        input_watchdog_reg[e] <= 1'b0;
        input_done_reg[e]     <= 1'b0;
        input_idle_reg[e]     <= 1'b0;
        input_failed_reg[e]   <= 1'b0;
        input_restore_reg[e]  <= 1'b0;
        input_saved_reg[e]    <= 1'b0;
        input_key_reg[e]      <= {KEY_W{1'b0}};
        input_status_reg[e]   <= `JK_STATUS_OK;
      end else begin
        input_done_reg[e] <= slice_done[e];
        input_idle_reg[e] <= engine_reads_idle[e] && lane_done[e];
        input_failed_reg[e] <= lane_failed[e];
        input_watchdog_reg[e] <= error_valid[e] &&
            (error_status[(e%NUM_ENGINES)*`JK_STATUS_W+:`JK_STATUS_W] == `JK_STATUS_WATCHDOG);
        input_restore_reg[e] <= error_valid[e] &&
            (error_status[(e%NUM_ENGINES)*`JK_STATUS_W+:`JK_STATUS_W] == `JK_STATUS_RESTORE);
        // Save ends stay seen until the engine is freed
        if (engine_release[e%NUM_ENGINES]) begin
          input_saved_reg[e] <= 1'b0;
        end else if (suspend_done[e%NUM_ENGINES]) begin
          input_saved_reg[e] <= 1'b1;
        end
        // A HEADER error sorts ahead of every CTU error
        if (header_error[e]) begin
          input_error_reg[e]  <= 1'b1;
          input_key_reg[e]    <= {KEY_W{1'b0}};
          input_status_reg[e] <= `JK_STATUS_HEADER;
        end else begin
          input_error_reg[e] <= error_valid[e] &&
              (error_status[(e%NUM_ENGINES)*`JK_STATUS_W+:`JK_STATUS_W] != `JK_STATUS_WATCHDOG) &&
              (error_status[(e%NUM_ENGINES)*`JK_STATUS_W+:`JK_STATUS_W] != `JK_STATUS_RESTORE);
          input_key_reg[e] <= {
            1'b1,
            error_row[(e%NUM_ENGINES)*`JK_ROW_W+:`JK_ROW_W],
            error_column[(e%NUM_ENGINES)*`JK_COLUMN_W+:`JK_COLUMN_W],
            error_rank[(e%NUM_ENGINES)*`JK_PARTITION_W+:`JK_PARTITION_W]
          };
          input_status_reg[e] <= error_status[(e%NUM_ENGINES)*`JK_STATUS_W+:`JK_STATUS_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Earliest error of each aligned block
  // ---------------------------------------------------------------------------
  function automatic [ENTRY_W-1:0] earlier;
    input [ENTRY_W-1:0] first;
    input [ENTRY_W-1:0] second;
    begin
      if (!first[ENTRY_W-1]) begin
        earlier = second;
      end else if (!second[ENTRY_W-1]) begin
        earlier = first;
      end else if (second[ENTRY_W-2-:KEY_W] < first[ENTRY_W-2-:KEY_W]) begin
        earlier = second;
      end else begin
        earlier = first;
      end
    end
  endfunction

  reg [ENTRY_W-1:0] level1_reg [0:3];
  reg [ENTRY_W-1:0] level2_reg [0:1];
  reg [ENTRY_W-1:0] level3_reg;

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      if (!rst_n) begin
        level1_reg[i] <= {ENTRY_W{1'b0}};
      end else begin
        level1_reg[i] <= earlier(
            {
              input_error_reg[2*i], input_key_reg[2*i], input_status_reg[2*i]
            },
            {
              input_error_reg[2*i+1], input_key_reg[2*i+1], input_status_reg[2*i+1]
            }
        );
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level2_reg[0] <= {ENTRY_W{1'b0}};
      level2_reg[1] <= {ENTRY_W{1'b0}};
    end else begin
      level2_reg[0] <= earlier(level1_reg[0], level1_reg[1]);
      level2_reg[1] <= earlier(level1_reg[2], level1_reg[3]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level3_reg <= {ENTRY_W{1'b0}};
    end else begin
      level3_reg <= earlier(level2_reg[0], level2_reg[1]);
    end
  end

  // Block result for a gang at base with size log2, from the engine inputs
  // for one engine and from the tree above that
  function automatic [ENTRY_W-1:0] block_entry;
    input [`JK_ENGINE_W-1:0] base;
    input [1:0] size_log2;
    input [ENTRY_W*8-1:0] engines;
    input [ENTRY_W*4-1:0] pairs;
    input [ENTRY_W*2-1:0] quads;
    input [ENTRY_W-1:0] all;
    begin
      case (size_log2)
        2'd0: block_entry = engines[base*ENTRY_W+:ENTRY_W];
        2'd1: block_entry = pairs[base[2:1]*ENTRY_W+:ENTRY_W];
        2'd2: block_entry = quads[base[2]*ENTRY_W+:ENTRY_W];
        default: block_entry = all;
      endcase
    end
  endfunction

  reg [ENTRY_W*8-1:0] engine_entries;
  always @(*) begin
    for (e = 0; e < 8; e = e + 1) begin
      engine_entries[e*ENTRY_W+:ENTRY_W] = {
        input_error_reg[e], input_key_reg[e], input_status_reg[e]
      };
    end
  end
  wire [ENTRY_W*4-1:0] pair_entries = {level1_reg[3], level1_reg[2], level1_reg[1], level1_reg[0]};
  wire [ENTRY_W*2-1:0] quad_entries = {level2_reg[1], level2_reg[0]};

  // ---------------------------------------------------------------------------
  // Gang controllers, one for each possible base engine
  // ---------------------------------------------------------------------------
  reg [2:0] phase_reg[0:NUM_ENGINES-1];
  reg [2:0] phase_count_reg[0:NUM_ENGINES-1];
  reg [SLOT_W-1:0] gang_slot_reg[0:NUM_ENGINES-1];
  reg [1:0] gang_size_reg[0:NUM_ENGINES-1];
  reg [ENTRY_W-1:0] gang_stop_reg[0:NUM_ENGINES-1];
  reg [NUM_ENGINES-1:0] gang_watchdog_reg;
  reg [NUM_ENGINES-1:0] gang_restore_reg;
  reg [`JK_ENGINE_W-1:0] gang_watchdog_slice_reg[0:NUM_ENGINES-1];
  reg [NUM_ENGINES-1:0] gang_abort_sent_reg;
  reg [NUM_ENGINES-1:0] abort_reg;
  reg [NUM_ENGINES-1:0] release_reg;

  // Gang-ready events to the slot table
  reg [NUM_ENGINES-1:0] gang_ready_reg;
  reg [31:0] gang_ready_status_reg[0:NUM_ENGINES-1];
  reg [NUM_ENGINES-1:0] gang_ready_zero_reg;

  // Slot allocation holds the gang's slot until its start
  reg [SLOT_W-1:0] pending_slot_reg;
  reg [1:0] pending_size_reg;

  // Per-gang views of the engine inputs
  reg [`JK_MAX_ENGINES-1:0] gang_mask[0:NUM_ENGINES-1];
  reg [NUM_ENGINES-1:0] gang_watchdog_any;
  reg [NUM_ENGINES-1:0] gang_failed_any;
  reg [NUM_ENGINES-1:0] gang_restore_any;
  reg [NUM_ENGINES-1:0] gang_all_saved;
  reg [NUM_ENGINES-1:0] gang_flagged;
  reg [NUM_ENGINES-1:0] suspended_reg;
  reg [NUM_ENGINES-1:0] ended_reg;
  reg [NUM_ENGINES-1:0] gang_all_done;
  reg [NUM_ENGINES-1:0] gang_all_idle;
  reg [`JK_ENGINE_W-1:0] first_watchdog[0:NUM_ENGINES-1];
  reg [`JK_ENGINE_W-1:0] first_failed[0:NUM_ENGINES-1];
  reg [ENTRY_W-1:0] block_result[0:NUM_ENGINES-1];
  reg [31:0] final_status[0:NUM_ENGINES-1];
  reg [NUM_ENGINES-1:0] final_zero;
  reg [ENTRY_W-1:0] stop_entry;
  reg [`JK_MAX_ENGINES-1:0] watchdog_lanes;
  reg [`JK_MAX_ENGINES-1:0] failed_lanes;
  reg [`JK_MAX_ENGINES-1:0] restore_lanes;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_slot_reg <= {SLOT_W{1'b0}};
      pending_size_reg <= 2'd0;
    end else if (slot_allocate && !slot_allocate_desc) begin
      pending_slot_reg <= slot_allocate_index;
      pending_size_reg <= slot_allocate_slices_log2;
    end else if (resume_fire) begin
      pending_slot_reg <= resume_slot;
      pending_size_reg <= resume_slices_log2;
    end
  end

  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      gang_mask[e] = (8'hFF >> (4'd8 - (4'd1 << gang_size_reg[e]))) << e;
      watchdog_lanes = input_watchdog_reg & gang_mask[e];
      failed_lanes = input_failed_reg & gang_mask[e];
      restore_lanes = input_restore_reg & gang_mask[e];
      gang_watchdog_any[e] = |watchdog_lanes;
      gang_failed_any[e] = |failed_lanes;
      gang_restore_any[e] = |restore_lanes;
      gang_all_saved[e] = (input_saved_reg & gang_mask[e]) == gang_mask[e];
      gang_all_done[e] = (input_done_reg & gang_mask[e]) == gang_mask[e];
      gang_all_idle[e] = (input_idle_reg & gang_mask[e]) == gang_mask[e];
      first_watchdog[e] = {`JK_ENGINE_W{1'b0}};
      first_failed[e] = {`JK_ENGINE_W{1'b0}};
      for (s = `JK_MAX_ENGINES - 1; s >= 0; s = s - 1) begin
        if (watchdog_lanes[s]) first_watchdog[e] = s[2:0] - e[2:0];
        if (failed_lanes[s]) first_failed[e] = s[2:0] - e[2:0];
      end
      block_result[e] = block_entry(e[2:0], gang_size_reg[e], engine_entries, pair_entries,
                                    quad_entries, level3_reg);
      gang_flagged[e] = gang_stop_reg[e][ENTRY_W-1] || block_result[e][ENTRY_W-1] ||
          gang_watchdog_reg[e] || gang_watchdog_any[e] || gang_restore_reg[e] ||
          gang_restore_any[e] || gang_failed_any[e];

      // Status word of the finished frame
      stop_entry = gang_stop_reg[e];
      final_zero[e] = 1'b1;
      final_status[e] = 32'd0;
      final_status[e][`JK_ENTRY_SLICES_MSB:`JK_ENTRY_SLICES_LSB] = gang_size_reg[e];
      if (gang_failed_any[e]) begin
        final_status[e][`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] = `JK_STATUS_WRITE;
        final_status[e][`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] = `JK_LOCATION_SLICE;
        final_status[e][`JK_ENTRY_SLICE_MSB:`JK_ENTRY_SLICE_LSB] = first_failed[e];
      end else if (gang_restore_reg[e]) begin
        final_status[e][`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] = `JK_STATUS_RESTORE;
        final_status[e][`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] = `JK_LOCATION_FRAME;
      end else if (gang_watchdog_reg[e]) begin
        final_status[e][`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] = `JK_STATUS_WATCHDOG;
        final_status[e][`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] = `JK_LOCATION_SLICE;
        final_status[e][`JK_ENTRY_SLICE_MSB:`JK_ENTRY_SLICE_LSB] = gang_watchdog_slice_reg[e];
      end else if (stop_entry[ENTRY_W-1] && !stop_entry[ENTRY_W-2]) begin
        final_status[e][`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] = `JK_STATUS_HEADER;
        final_status[e][`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] = `JK_LOCATION_FRAME;
      end else if (stop_entry[ENTRY_W-1]) begin
        final_zero[e] = 1'b0;
        final_status[e][`JK_ENTRY_STATUS_MSB:`JK_ENTRY_STATUS_LSB] = stop_entry[`JK_STATUS_W-1:0];
        final_status[e][`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] =
            stop_entry[`JK_STATUS_W+:`JK_PARTITION_W];
        final_status[e][`JK_ENTRY_COLUMN_MSB:`JK_ENTRY_COLUMN_LSB] =
            stop_entry[`JK_STATUS_W+`JK_PARTITION_W+:`JK_COLUMN_W];
        final_status[e][`JK_ENTRY_ROW_MSB:`JK_ENTRY_ROW_LSB] =
            stop_entry[`JK_STATUS_W+`JK_PARTITION_W+`JK_COLUMN_W+:`JK_ROW_W];
        final_status[e][`JK_ENTRY_SLICE_MSB:`JK_ENTRY_SLICE_LSB] =
            stop_entry[`JK_STATUS_W+`JK_PARTITION_W+`JK_COLUMN_W+:3] &
            ((3'd1 << gang_size_reg[e]) - 3'd1);
      end else begin
        final_zero[e] = 1'b0;
        final_status[e][`JK_ENTRY_PARTITION_MSB:`JK_ENTRY_PARTITION_LSB] = `JK_LOCATION_NONE;
      end
    end
  end

  // A gang whose suspension was taken goes to the save phases once every
  // engine has ended its save, and back to the run phase on any error, so
  // that its engines report their slices and the frame ends as usual
  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        phase_reg[e]               <= PHASE_IDLE;
        phase_count_reg[e]         <= 3'd0;
        gang_slot_reg[e]           <= {SLOT_W{1'b0}};
        gang_size_reg[e]           <= 2'd0;
        gang_stop_reg[e]           <= {ENTRY_W{1'b0}};
        gang_watchdog_reg[e]       <= 1'b0;
        gang_restore_reg[e]        <= 1'b0;
        gang_watchdog_slice_reg[e] <= {`JK_ENGINE_W{1'b0}};
        gang_abort_sent_reg[e]     <= 1'b0;
        abort_reg[e]               <= 1'b0;
        gang_ready_reg[e]          <= 1'b0;
        gang_ready_status_reg[e]   <= 32'd0;
        gang_ready_zero_reg[e]     <= 1'b0;
        suspended_reg[e]           <= 1'b0;
        ended_reg[e]               <= 1'b0;
      end else begin
        abort_reg[e] <= 1'b0;
        gang_ready_reg[e] <= 1'b0;
        suspended_reg[e] <= 1'b0;
        ended_reg[e] <= 1'b0;
        case (phase_reg[e])
          PHASE_IDLE: begin
            if (gang_start && gang_start_base == e[`JK_ENGINE_W-1:0]) begin
              phase_reg[e]               <= PHASE_SETTLE;
              phase_count_reg[e]         <= 3'd0;
              gang_slot_reg[e]           <= pending_slot_reg;
              gang_size_reg[e]           <= pending_size_reg;
              gang_stop_reg[e]           <= {ENTRY_W{1'b0}};
              gang_watchdog_reg[e]       <= 1'b0;
              gang_restore_reg[e]        <= 1'b0;
              gang_watchdog_slice_reg[e] <= {`JK_ENGINE_W{1'b0}};
              gang_abort_sent_reg[e]     <= 1'b0;
            end
          end
          PHASE_SETTLE: begin
            phase_count_reg[e] <= phase_count_reg[e] + 3'd1;
            if (phase_count_reg[e] == SETTLE_CYCLES) begin
              phase_reg[e] <= PHASE_RUN;
            end
          end
          PHASE_RUN, PHASE_FINAL, PHASE_SAVE_FINAL, PHASE_SAVE_DRAIN: begin
            gang_stop_reg[e] <= earlier(gang_stop_reg[e], block_result[e]);
            if (gang_watchdog_any[e] && !gang_watchdog_reg[e]) begin
              gang_watchdog_reg[e]       <= 1'b1;
              gang_watchdog_slice_reg[e] <= first_watchdog[e];
            end
            if (gang_restore_any[e]) begin
              gang_restore_reg[e] <= 1'b1;
            end
            // A failed record or save write stops the gang at once, and the
            // engines of a suspending gang wait after their saves until then
            if ((gang_watchdog_any[e] || gang_restore_any[e] || gang_failed_any[e]) &&
                !gang_abort_sent_reg[e]) begin
              abort_reg[e]           <= 1'b1;
              gang_abort_sent_reg[e] <= 1'b1;
            end
            case (phase_reg[e])
              PHASE_RUN: begin
                phase_count_reg[e] <= 3'd0;
                if (gang_all_done[e]) begin
                  phase_reg[e] <= PHASE_FINAL;
                end else if (suspend_taken[e] && gang_all_saved[e] && !gang_flagged[e]) begin
                  phase_reg[e] <= PHASE_SAVE_FINAL;
                end
              end
              PHASE_FINAL: begin
                phase_count_reg[e] <= phase_count_reg[e] + 3'd1;
                if (phase_count_reg[e] == FINAL_CYCLES) begin
                  phase_reg[e] <= PHASE_DRAIN;
                  ended_reg[e] <= 1'b1;
                end
              end
              PHASE_SAVE_FINAL: begin
                phase_count_reg[e] <= phase_count_reg[e] + 3'd1;
                if (gang_flagged[e]) begin
                  phase_reg[e] <= PHASE_RUN;
                end else if (phase_count_reg[e] == FINAL_CYCLES) begin
                  phase_reg[e] <= PHASE_SAVE_DRAIN;
                end
              end
              default: begin
                if (gang_flagged[e]) begin
                  phase_reg[e] <= PHASE_RUN;
                end else if (gang_all_idle[e]) begin
                  phase_reg[e]     <= PHASE_IDLE;
                  suspended_reg[e] <= 1'b1;
                end
              end
            endcase
          end
          PHASE_DRAIN: begin
            if (gang_all_idle[e]) begin
              gang_ready_reg[e]        <= 1'b1;
              gang_ready_status_reg[e] <= final_status[e];
              gang_ready_zero_reg[e]   <= final_zero[e];
              phase_reg[e]             <= PHASE_RETIRE;
            end
          end
          PHASE_RETIRE: begin
            if (slot_done[gang_slot_reg[e]]) begin
              phase_reg[e] <= PHASE_IDLE;
            end
          end
          default: phase_reg[e] <= PHASE_IDLE;
        endcase
      end
    end
  end

  // Engines freed when their gang leaves the retire phase
  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      release_reg[e] = 1'b0;
    end
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if ((phase_reg[e] == PHASE_RETIRE && slot_done[gang_slot_reg[e]]) ||
          (phase_reg[e] == PHASE_SAVE_DRAIN && !gang_flagged[e] && gang_all_idle[e])) begin
        for (s = 0; s < NUM_ENGINES; s = s + 1) begin
          if (s >= e && s < e + (1 << gang_size_reg[e])) begin
            release_reg[s] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Broadcast to each engine from its gang
  // ---------------------------------------------------------------------------
  reg [    NUM_ENGINES-1:0] stop_valid_out_reg;
  reg [      `JK_ROW_W-1:0] stop_row_out_reg   [0:NUM_ENGINES-1];
  reg [   `JK_COLUMN_W-1:0] stop_column_out_reg[0:NUM_ENGINES-1];
  reg [`JK_PARTITION_W-1:0] stop_rank_out_reg  [0:NUM_ENGINES-1];
  reg [    NUM_ENGINES-1:0] abort_out_reg;
  reg [        ENTRY_W-1:0] engine_stop        [0:NUM_ENGINES-1];
  reg [    NUM_ENGINES-1:0] engine_gang_live;
  reg [    NUM_ENGINES-1:0] engine_abort;
  reg [    NUM_ENGINES-1:0] base_live;
  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      base_live[e] = (phase_reg[e] != PHASE_IDLE) && (phase_reg[e] != PHASE_SETTLE);
    end
  end

  // A free engine keeps the base of its last gang, so it is masked here
  always @(*) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      engine_stop[e] = {ENTRY_W{1'b0}};
      engine_gang_live[e] = 1'b0;
      engine_abort[e] = 1'b0;
      for (i = 0; i < NUM_ENGINES; i = i + 1) begin
        if (engine_gang_base[e*`JK_ENGINE_W+:`JK_ENGINE_W] == i[`JK_ENGINE_W-1:0]) begin
          engine_stop[e] = gang_stop_reg[i];
          engine_gang_live[e] = engine_owned[e] && base_live[i];
          engine_abort[e] = engine_owned[e] && abort_reg[i];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        stop_valid_out_reg[e]  <= 1'b0;
        stop_row_out_reg[e]    <= {`JK_ROW_W{1'b0}};
        stop_column_out_reg[e] <= {`JK_COLUMN_W{1'b0}};
        stop_rank_out_reg[e]   <= {`JK_PARTITION_W{1'b0}};
        abort_out_reg[e]       <= 1'b0;
      end else begin
        stop_valid_out_reg[e] <= engine_stop[e][ENTRY_W-1] && engine_gang_live[e];
        stop_row_out_reg[e] <= engine_stop[e][`JK_STATUS_W+`JK_PARTITION_W+`JK_COLUMN_W+:`JK_ROW_W];
        stop_column_out_reg[e] <= engine_stop[e][`JK_STATUS_W+`JK_PARTITION_W+:`JK_COLUMN_W];
        stop_rank_out_reg[e] <= engine_stop[e][`JK_STATUS_W+:`JK_PARTITION_W];
        abort_out_reg[e] <= engine_abort[e];
      end
    end
  end

  genvar h;
  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_broadcast
      assign frame_stop_valid[h] = stop_valid_out_reg[h];
      assign frame_stop_row[h*`JK_ROW_W+:`JK_ROW_W] = stop_row_out_reg[h];
      assign frame_stop_column[h*`JK_COLUMN_W+:`JK_COLUMN_W] = stop_column_out_reg[h];
      assign frame_stop_rank[h*`JK_PARTITION_W+:`JK_PARTITION_W] = stop_rank_out_reg[h];
      assign frame_abort[h] = abort_out_reg[h];
    end
  endgenerate

  assign engine_release = release_reg;

  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_suspend
      assign gang_running[h]   = phase_reg[h] == PHASE_RUN;
      assign gang_error[h]     = gang_flagged[h];
      assign gang_suspended[h] = suspended_reg[h];
      assign gang_ended[h]     = ended_reg[h];
    end
  endgenerate

  generate
    for (h = 0; h < NUM_ENGINES; h = h + 1) begin : gen_ready
      assign gang_ready[h] = gang_ready_reg[h];
      assign gang_ready_slot[h*SLOT_W+:SLOT_W] = gang_slot_reg[h];
      assign gang_ready_status[h*32+:32] = gang_ready_status_reg[h];
      assign gang_ready_zero[h] = gang_ready_zero_reg[h];
    end
  endgenerate


endmodule

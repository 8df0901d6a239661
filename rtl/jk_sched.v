// =============================================================================
// jk_sched.v
// Scheduler: descriptor rings, admission, gangs and completion
// =============================================================================

`include "jk_defs.vh"

module jk_sched #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16,
    parameter REMAINING_W  = 35
) (
    input wire clk,
    input wire rst_n,

    // Configuration from the registers
    input wire                                             run,
    input wire [                         NUM_CHANNELS-1:0] channel_enable,
    input wire [                                     31:0] watchdog_limit,
    input wire [            NUM_CHANNELS*`JK_WEIGHT_W-1:0] weight,
    input wire [           NUM_CHANNELS*`JK_BIN_CAP_W-1:0] bin_cap,
    input wire [              NUM_CHANNELS*`JK_ADDR_W-1:0] desc_base,
    input wire [                       NUM_CHANNELS*4-1:0] desc_size_log2,
    input wire [        NUM_CHANNELS*`JK_RING_INDEX_W-1:0] desc_producer,
    input wire [     NUM_CHANNELS*`JK_RING_POSITION_W-1:0] out_consumer,
    input wire [                         NUM_CHANNELS-1:0] desc_consumer_write,
    input wire [                         NUM_CHANNELS-1:0] out_producer_write,
    input wire [                                     31:0] config_write_value,
    input wire [                  `JK_MAX_CHANNELS*28-1:0] window_base,
    input wire [                  `JK_MAX_CHANNELS*28-1:0] window_limit,
    input wire [`JK_MAX_CHANNELS*`JK_RING_SIZE_LOG2_W-1:0] ring_size_log2,
    input wire [                         NUM_CHANNELS-1:0] channel_preempt,
    input wire [                  `JK_MAX_CHANNELS*28-1:0] save_base,
    input wire [                                     31:0] preempt_threshold,

    // State and events to the registers
    output wire [   NUM_CHANNELS*`JK_RING_INDEX_W-1:0] desc_consumer,
    output wire [NUM_CHANNELS*`JK_RING_POSITION_W-1:0] out_producer,
    output wire [                    NUM_CHANNELS-1:0] channel_busy,
    output wire [                    NUM_CHANNELS-1:0] channel_stopped,
    output wire [                     NUM_ENGINES-1:0] engine_busy,
    output wire                                        retire_valid,
    output wire [                   `JK_CHANNEL_W-1:0] retire_channel,
    output wire                                        retire_failed,
    output wire                                        visible_valid,
    output wire [                   `JK_CHANNEL_W-1:0] visible_channel,
    output wire [                  `JK_DESC_TAG_W-1:0] visible_tag,
    output wire [                                31:0] visible_status,
    output wire                                        stop_valid,
    output wire [                   `JK_CHANNEL_W-1:0] stop_channel,
    output wire [                  `JK_DESC_TAG_W-1:0] stop_tag,
    output wire [                                31:0] stop_status,
    output wire [                  NUM_CHANNELS*9-1:0] count_bins,
    output wire [                  NUM_CHANNELS*4-1:0] count_engines,
    output wire [                    NUM_CHANNELS-1:0] suspend_count_increment,

    // Head frame and head-of-line reservation
    output wire                     head_valid,
    output wire [`JK_CHANNEL_W-1:0] head_channel,
    output wire [              1:0] head_slices_log2,
    output wire                     reserve_valid,
    output wire [`JK_CHANNEL_W-1:0] reserve_channel,
    output wire [  NUM_ENGINES-1:0] reserve_engines,

    // DESC frame taken from its head
    output wire                     desc_take_valid,
    output wire [`JK_CHANNEL_W-1:0] desc_take_channel,

    // Descriptor read requester
    output wire                     m_read_valid,
    input  wire                     m_read_ready,
    output wire [   `JK_ADDR_W-1:0] m_read_address,
    output wire                     m_read_beats,
    output wire [`JK_CHANNEL_W-1:0] m_read_channel,

    // Read return bus
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [ `JK_AXI_DATA_W-1:0] return_data,
    input wire                       return_poison,
    input wire [    NUM_ENGINES-1:0] engine_reads_idle,

    // Engine start and control
    output wire [                   NUM_ENGINES-1:0] start_valid,
    output wire [     NUM_ENGINES*`JK_CHANNEL_W-1:0] start_channel,
    output wire [        NUM_ENGINES*`JK_ADDR_W-1:0] start_frame_address,
    output wire [ NUM_ENGINES*`JK_DESC_LENGTH_W-1:0] start_frame_length,
    output wire [                 NUM_ENGINES*2-1:0] start_slices_log2,
    output wire [      NUM_ENGINES*`JK_ENGINE_W-1:0] start_slice_index,
    output wire [         NUM_ENGINES*`JK_ROW_W-1:0] start_rows,
    output wire [     NUM_ENGINES*`JK_BIN_CAP_W-1:0] start_bin_cap,
    output wire [NUM_ENGINES*`JK_REGION_BYTES_W-1:0] start_region_bytes,
    output wire [                   NUM_ENGINES-1:0] start_first,
    output wire [                   NUM_ENGINES-1:0] start_resume,
    output wire [        NUM_ENGINES*`JK_ADDR_W-1:0] start_save_address,
    output wire [       NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask,
    output wire [      NUM_ENGINES*`JK_ENGINE_W-1:0] start_gang_base,
    output wire [                NUM_ENGINES*32-1:0] start_watchdog_limit,
    output wire [                   NUM_ENGINES-1:0] frame_abort,
    output wire [                   NUM_ENGINES-1:0] frame_stop_valid,
    output wire [         NUM_ENGINES*`JK_ROW_W-1:0] frame_stop_row,
    output wire [      NUM_ENGINES*`JK_COLUMN_W-1:0] frame_stop_column,
    output wire [   NUM_ENGINES*`JK_PARTITION_W-1:0] frame_stop_rank,

    // Engine status
    input wire [                   NUM_ENGINES-1:0] header_error,
    input wire [                   NUM_ENGINES-1:0] error_valid,
    input wire [      NUM_ENGINES*`JK_STATUS_W-1:0] error_status,
    input wire [         NUM_ENGINES*`JK_ROW_W-1:0] error_row,
    input wire [      NUM_ENGINES*`JK_COLUMN_W-1:0] error_column,
    input wire [   NUM_ENGINES*`JK_PARTITION_W-1:0] error_rank,
    input wire [                   NUM_ENGINES-1:0] slice_done,
    input wire [NUM_ENGINES*`JK_REGION_BYTES_W-1:0] committed_bytes,
    input wire [   NUM_ENGINES*`JK_CTU_COUNT_W-1:0] committed_ctus,
    input wire [                 NUM_ENGINES*6-1:0] bins_decoded,

    // Suspension
    output wire [            NUM_ENGINES-1:0] suspend_request,
    output wire [            NUM_ENGINES-1:0] suspend_group_valid,
    output wire [          NUM_ENGINES*8-1:0] suspend_group,
    input  wire [            NUM_ENGINES-1:0] suspend_ready,
    input  wire [NUM_ENGINES*REMAINING_W-1:0] remaining_bits,
    input  wire [            NUM_ENGINES-1:0] suspend_answer_valid,
    input  wire [            NUM_ENGINES-1:0] suspend_answer_take,
    input  wire [          NUM_ENGINES*8-1:0] suspend_answer_group,
    input  wire [            NUM_ENGINES-1:0] suspend_done,

    // Neighbor routing
    output wire [             NUM_ENGINES-1:0] engine_owned,
    output wire [NUM_ENGINES*`JK_ENGINE_W-1:0] engine_gang_base,
    output wire [           NUM_ENGINES*2-1:0] engine_gang_size_log2,

    // Record writer
    output wire [                    NUM_ENGINES-1:0] region_valid,
    output wire [      NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel,
    output wire [NUM_ENGINES*`JK_RING_POSITION_W-1:0] region_offset,
    output wire [ NUM_ENGINES*`JK_REGION_BYTES_W-1:0] region_bytes,
    input  wire [                    NUM_ENGINES-1:0] lane_done,
    input  wire [                    NUM_ENGINES-1:0] lane_failed,
    output wire                                       completion_valid,
    input  wire                                       completion_ready,
    output wire [                  `JK_CHANNEL_W-1:0] completion_channel,
    output wire [            `JK_RING_POSITION_W-1:0] completion_offset,
    output wire [         `JK_COMPLETION_BYTES*8-1:0] completion_data,
    input  wire                                       completion_done,
    input  wire                                       completion_failed
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam GANG_LOG2_MAX = (NUM_ENGINES >= 8) ? 3 : (NUM_ENGINES >= 4) ? 2 :
      (NUM_ENGINES >= 2) ? 1 : 0;
  // One frame slot for each channel and a shared pool of the rest, with a
  // power-of-two total so that every slot index is in range
  localparam SLOT_W = $clog2(NUM_CHANNELS + NUM_ENGINES);
  localparam SLOTS = 1 << SLOT_W;
  localparam POOL = SLOTS - NUM_CHANNELS;
  localparam POOL_COUNT_W = 7;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire [                   NUM_CHANNELS-1:0] head_ready;
  wire [                   NUM_CHANNELS-1:0] head_error;
  wire [                 NUM_CHANNELS*2-1:0] slot_slices_log2;
  wire [NUM_CHANNELS*`JK_REGION_BYTES_W-1:0] head_total;
  wire                                       head_read_enable;
  wire [                  `JK_CHANNEL_W-1:0] head_read_channel;
  wire [                     `JK_ADDR_W-1:0] head_read_address;
  wire [              `JK_DESC_LENGTH_W-1:0] head_read_length;
  wire [                      `JK_ROW_W-1:0] head_read_rows;
  wire [                 `JK_DESC_TAG_W-1:0] head_read_tag;
  wire [               `JK_RING_INDEX_W-1:0] head_read_index;
  wire [             `JK_REGION_BYTES_W-1:0] head_read_region_big;
  wire [             `JK_REGION_BYTES_W-1:0] head_read_region_small;
  wire [                  `JK_CHANNEL_W-1:0] head_take_channel;
  wire [                   NUM_CHANNELS-1:0] fetch_busy;
  wire [                   NUM_CHANNELS-1:0] desc_queued;

  wire [                   NUM_CHANNELS-1:0] deficit_positive;
  wire [     NUM_CHANNELS*`JK_DEFICIT_W-1:0] deficit;
  wire [                   NUM_CHANNELS-1:0] backlogged;
  wire [                   NUM_CHANNELS-1:0] credit_request;
  wire [                   NUM_CHANNELS-1:0] credit_hold;
  wire                                       transfer_busy;
  wire [                   NUM_CHANNELS-1:0] ring_blocked;
  wire [                   NUM_CHANNELS-1:0] channel_slot_held;
  wire [                   POOL_COUNT_W-1:0] pool_used;
  wire [                `JK_MAX_ENGINES-1:0] reserve_mask;

  wire [                          SLOTS-1:0] slot_free;
  wire [                   NUM_CHANNELS-1:0] channel_full;
  wire [                    NUM_ENGINES-1:0] engine_release;
  wire [                   NUM_CHANNELS-1:0] allocation_reset;
  wire [                   NUM_CHANNELS-1:0] channel_frames_busy;

  wire                                       slot_allocate;
  wire [                         SLOT_W-1:0] slot_allocate_index;
  wire [                  `JK_CHANNEL_W-1:0] slot_allocate_channel;
  wire                                       slot_allocate_desc;
  wire [                   `JK_ENGINE_W-1:0] slot_allocate_base;
  wire [                                1:0] slot_allocate_slices_log2;
  wire [            `JK_RING_POSITION_W-1:0] slot_allocate_start;
  wire [            `JK_RING_POSITION_W-1:0] slot_allocate_end;
  wire [             `JK_REGION_BYTES_W-1:0] slot_allocate_size;
  wire [                 `JK_DESC_TAG_W-1:0] slot_allocate_tag;
  wire [               `JK_RING_INDEX_W-1:0] slot_allocate_desc_index;
  wire                                       gang_start;
  wire [                   `JK_ENGINE_W-1:0] gang_start_base;

  wire [      NUM_ENGINES*`JK_CHANNEL_W-1:0] engine_channel;

  // Suspension and resume
  wire                                       slot_take;
  wire [                   NUM_CHANNELS-1:0] channel_resumable;
  wire [                 NUM_CHANNELS*2-1:0] resume_slices_log2;
  wire [                     `JK_ADDR_W-1:0] resume_address;
  wire [                               31:0] resume_length;
  wire [                      `JK_ROW_W-1:0] resume_rows;
  wire [                               31:0] resume_region_start;
  wire [                               31:0] resume_region_big;
  wire [                               31:0] resume_region_small;
  wire [                                2:0] resume_region_split;
  wire [                         SLOT_W-1:0] resume_slot;
  wire                                       resume_fire;
  wire [                  `JK_CHANNEL_W-1:0] resume_channel;
  wire [                    NUM_ENGINES-1:0] engine_qualify;
  wire [                  `JK_CHANNEL_W-1:0] gang_start_channel;
  wire [                     `JK_ADDR_W-1:0] gang_start_address;
  wire [                               31:0] gang_start_length;
  wire [                      `JK_ROW_W-1:0] gang_start_rows;
  wire [                                1:0] gang_start_slices_log2;
  wire [                               31:0] gang_start_region_start;
  wire [                               31:0] gang_start_region_big;
  wire [                               31:0] gang_start_region_small;
  wire [                                2:0] gang_start_region_split;
  wire [                         SLOT_W-1:0] gang_start_slot;
  wire [                    NUM_ENGINES-1:0] suspend_taken;
  wire [                    NUM_ENGINES-1:0] gang_running;
  wire [                    NUM_ENGINES-1:0] gang_error;
  wire [                    NUM_ENGINES-1:0] gang_suspended;
  wire [                    NUM_ENGINES-1:0] gang_ended;
  wire [                          SLOTS-1:0] slot_suspended;
  wire [                   NUM_CHANNELS-1:0] suspended_discard;
  wire [                   NUM_CHANNELS-1:0] channel_suspending;
  wire [                   NUM_CHANNELS-1:0] channel_suspended;


  wire [                    NUM_ENGINES-1:0] gang_ready;
  wire [             NUM_ENGINES*SLOT_W-1:0] gang_ready_slot;
  wire [                 NUM_ENGINES*32-1:0] gang_ready_status;
  wire [                    NUM_ENGINES-1:0] gang_ready_zero;
  wire [                          SLOTS-1:0] slot_done;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  jk_sched_fetch #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .GANG_LOG2_MAX(GANG_LOG2_MAX)
  ) fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .channel_enable        (channel_enable),
      .channel_stopped       (channel_stopped),
      .desc_base             (desc_base),
      .desc_size_log2        (desc_size_log2),
      .desc_producer         (desc_producer),
      .desc_consumer_write   (desc_consumer_write),
      .config_write_value    (config_write_value),
      .window_base           (window_base),
      .window_limit          (window_limit),
      .ring_size_log2        (ring_size_log2),
      .m_read_valid          (m_read_valid),
      .m_read_ready          (m_read_ready),
      .m_read_address        (m_read_address),
      .m_read_beats          (m_read_beats),
      .m_read_channel        (m_read_channel),
      .return_valid          (return_valid),
      .return_kind           (return_kind),
      .return_data           (return_data),
      .return_poison         (return_poison),
      .head_ready            (head_ready),
      .head_error            (head_error),
      .head_slices_log2      (slot_slices_log2),
      .head_total            (head_total),
      .head_read_enable      (head_read_enable),
      .head_read_channel     (head_read_channel),
      .head_read_address     (head_read_address),
      .head_read_length      (head_read_length),
      .head_read_rows        (head_read_rows),
      .head_read_tag         (head_read_tag),
      .head_read_index       (head_read_index),
      .head_read_region_big  (head_read_region_big),
      .head_read_region_small(head_read_region_small),
      .head_take             (slot_take),
      .head_take_channel     (head_take_channel),
      .desc_consumer         (desc_consumer),
      .fetch_busy            (fetch_busy),
      .desc_queued           (desc_queued)
  );

  jk_sched_admit #(
      .NUM_ENGINES  (NUM_ENGINES),
      .NUM_CHANNELS (NUM_CHANNELS),
      .GANG_LOG2_MAX(GANG_LOG2_MAX),
      .SLOTS        (SLOTS),
      .SLOT_W       (SLOT_W),
      .POOL         (POOL),
      .POOL_COUNT_W (POOL_COUNT_W)
  ) admit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .run                      (run),
      .channel_enable           (channel_enable),
      .out_consumer             (out_consumer),
      .ring_size_log2           (ring_size_log2),
      .bin_cap                  (bin_cap),
      .watchdog_limit           (watchdog_limit),
      .out_producer_write       (out_producer_write),
      .config_write_value       (config_write_value),
      .head_ready               (head_ready),
      .head_error               (head_error),
      .channel_stopped          (channel_stopped),
      .head_slices_log2         (slot_slices_log2),
      .head_total               (head_total),
      .head_read_enable         (head_read_enable),
      .head_read_channel        (head_read_channel),
      .head_read_address        (head_read_address),
      .head_read_length         (head_read_length),
      .head_read_rows           (head_read_rows),
      .head_read_tag            (head_read_tag),
      .head_read_index          (head_read_index),
      .head_read_region_big     (head_read_region_big),
      .head_read_region_small   (head_read_region_small),
      .slot_take                (slot_take),
      .head_take_channel        (head_take_channel),
      .desc_take_valid          (desc_take_valid),
      .channel_resumable        (channel_resumable),
      .resume_slices_log2       (resume_slices_log2),
      .resume_address           (resume_address),
      .resume_length            (resume_length),
      .resume_rows              (resume_rows),
      .resume_region_start      (resume_region_start),
      .resume_region_big        (resume_region_big),
      .resume_region_small      (resume_region_small),
      .resume_region_split      (resume_region_split),
      .resume_slot              (resume_slot),
      .save_base                (save_base),
      .resume_fire              (resume_fire),
      .resume_channel           (resume_channel),
      .engine_qualify           (engine_qualify),
      .gang_start_channel       (gang_start_channel),
      .gang_start_address       (gang_start_address),
      .gang_start_length        (gang_start_length),
      .gang_start_rows          (gang_start_rows),
      .gang_start_slices_log2   (gang_start_slices_log2),
      .gang_start_region_start  (gang_start_region_start),
      .gang_start_region_big    (gang_start_region_big),
      .gang_start_region_small  (gang_start_region_small),
      .gang_start_region_split  (gang_start_region_split),
      .gang_start_slot          (gang_start_slot),
      .desc_take_channel        (desc_take_channel),
      .deficit_positive         (deficit_positive),
      .credit_request           (credit_request),
      .credit_hold              (credit_hold),
      .transfer_busy            (transfer_busy),
      .ring_blocked             (ring_blocked),
      .channel_slot_held        (channel_slot_held),
      .pool_used                (pool_used),
      .reserve_valid            (reserve_valid),
      .reserve_channel          (reserve_channel),
      .reserve_mask             (reserve_mask),
      .head_valid               (head_valid),
      .head_channel             (head_channel),
      .head_size_log2           (head_slices_log2),
      .slot_free                (slot_free),
      .channel_full             (channel_full),
      .engine_release           (engine_release),
      .allocation_reset         (allocation_reset),
      .out_producer             (out_producer),
      .slot_allocate            (slot_allocate),
      .slot_allocate_index      (slot_allocate_index),
      .slot_allocate_channel    (slot_allocate_channel),
      .slot_allocate_desc       (slot_allocate_desc),
      .slot_allocate_base       (slot_allocate_base),
      .slot_allocate_slices_log2(slot_allocate_slices_log2),
      .slot_allocate_start      (slot_allocate_start),
      .slot_allocate_end        (slot_allocate_end),
      .slot_allocate_size       (slot_allocate_size),
      .slot_allocate_tag        (slot_allocate_tag),
      .slot_allocate_desc_index (slot_allocate_desc_index),
      .gang_start               (gang_start),
      .gang_start_base          (gang_start_base),
      .engine_owned             (engine_owned),
      .engine_gang_base         (engine_gang_base),
      .engine_gang_size_log2    (engine_gang_size_log2),
      .engine_channel           (engine_channel),
      .start_valid              (start_valid),
      .start_channel            (start_channel),
      .start_frame_address      (start_frame_address),
      .start_frame_length       (start_frame_length),
      .start_slices_log2        (start_slices_log2),
      .start_slice_index        (start_slice_index),
      .start_rows               (start_rows),
      .start_bin_cap            (start_bin_cap),
      .start_region_bytes       (start_region_bytes),
      .start_first              (start_first),
      .start_resume             (start_resume),
      .start_save_address       (start_save_address),
      .start_gang_mask          (start_gang_mask),
      .start_gang_base          (start_gang_base),
      .start_watchdog_limit     (start_watchdog_limit),
      .region_valid             (region_valid),
      .region_channel           (region_channel),
      .region_offset            (region_offset),
      .region_bytes             (region_bytes)
  );

  jk_sched_frame #(
      .NUM_ENGINES(NUM_ENGINES),
      .SLOTS      (SLOTS),
      .SLOT_W     (SLOT_W)
  ) frame (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_allocate            (slot_allocate),
      .slot_allocate_index      (slot_allocate_index),
      .slot_allocate_desc       (slot_allocate_desc),
      .slot_allocate_slices_log2(slot_allocate_slices_log2),
      .gang_start               (gang_start),
      .gang_start_base          (gang_start_base),
      .resume_fire              (resume_fire),
      .resume_slot              (resume_slot),
      .resume_slices_log2       (resume_slices_log2[resume_channel*2+:2]),
      .engine_owned             (engine_owned),
      .engine_gang_base         (engine_gang_base),
      .header_error             (header_error),
      .error_valid              (error_valid),
      .error_status             (error_status),
      .error_row                (error_row),
      .error_column             (error_column),
      .error_rank               (error_rank),
      .slice_done               (slice_done),
      .engine_reads_idle        (engine_reads_idle),
      .lane_done                (lane_done),
      .lane_failed              (lane_failed),
      .suspend_taken            (suspend_taken),
      .suspend_done             (suspend_done),
      .gang_running             (gang_running),
      .gang_error               (gang_error),
      .gang_suspended           (gang_suspended),
      .gang_ended               (gang_ended),
      .frame_stop_valid         (frame_stop_valid),
      .frame_stop_row           (frame_stop_row),
      .frame_stop_column        (frame_stop_column),
      .frame_stop_rank          (frame_stop_rank),
      .frame_abort              (frame_abort),
      .gang_ready               (gang_ready),
      .gang_ready_slot          (gang_ready_slot),
      .gang_ready_status        (gang_ready_status),
      .gang_ready_zero          (gang_ready_zero),
      .slot_done                (slot_done),
      .engine_release           (engine_release)
  );

  jk_sched_retire #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (SLOTS),
      .SLOT_W      (SLOT_W),
      .POOL_COUNT_W(POOL_COUNT_W)
  ) retire (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_allocate            (slot_allocate),
      .slot_allocate_index      (slot_allocate_index),
      .slot_allocate_channel    (slot_allocate_channel),
      .slot_allocate_desc       (slot_allocate_desc),
      .slot_allocate_base       (slot_allocate_base),
      .slot_allocate_slices_log2(slot_allocate_slices_log2),
      .slot_allocate_start      (slot_allocate_start),
      .slot_allocate_end        (slot_allocate_end),
      .slot_allocate_size       (slot_allocate_size),
      .slot_allocate_tag        (slot_allocate_tag),
      .slot_allocate_desc_index (slot_allocate_desc_index),
      .slot_suspended           (slot_suspended),
      .resume_fire              (resume_fire),
      .resume_slot              (resume_slot),
      .suspended_discard        (suspended_discard),
      .gang_ready               (gang_ready),
      .gang_ready_slot          (gang_ready_slot),
      .gang_ready_status        (gang_ready_status),
      .gang_ready_zero          (gang_ready_zero),
      .slot_done                (slot_done),
      .committed_bytes          (committed_bytes),
      .committed_ctus           (committed_ctus),
      .completion_valid         (completion_valid),
      .completion_ready         (completion_ready),
      .completion_channel       (completion_channel),
      .completion_offset        (completion_offset),
      .completion_data          (completion_data),
      .completion_done          (completion_done),
      .completion_failed        (completion_failed),
      .slot_free                (slot_free),
      .channel_full             (channel_full),
      .allocation_reset         (allocation_reset),
      .out_producer_write       (out_producer_write),
      .config_write_value       (config_write_value),
      .out_producer             (out_producer),
      .channel_frames_busy      (channel_frames_busy),
      .channel_stopped          (channel_stopped),
      .channel_slot_held        (channel_slot_held),
      .pool_used                (pool_used),
      .retire_valid             (retire_valid),
      .retire_channel           (retire_channel),
      .retire_failed            (retire_failed),
      .visible_valid            (visible_valid),
      .visible_channel          (visible_channel),
      .visible_tag              (visible_tag),
      .visible_status           (visible_status),
      .stop_valid               (stop_valid),
      .stop_channel             (stop_channel),
      .stop_tag                 (stop_tag),
      .stop_status              (stop_status)
  );

  assign channel_busy = fetch_busy | channel_frames_busy;
  assign engine_busy = engine_owned;
  assign reserve_engines = reserve_mask[NUM_ENGINES-1:0];

  // ---------------------------------------------------------------------------
  // Bins and engine-cycles of each channel, two stages
  // ---------------------------------------------------------------------------
  reg     [ NUM_ENGINES-1:0] count_owned_reg;
  reg     [NUM_CHANNELS-1:0] count_channel_reg[ 0:NUM_ENGINES-1];
  reg     [             5:0] count_bins_reg   [ 0:NUM_ENGINES-1];
  reg     [             8:0] channel_bins_reg [0:NUM_CHANNELS-1];
  reg     [             3:0] channel_count_reg[0:NUM_CHANNELS-1];
  reg     [             8:0] bins_sum         [0:NUM_CHANNELS-1];
  reg     [             3:0] engine_sum       [0:NUM_CHANNELS-1];
  integer                    e;
  integer                    c;

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (!rst_n) begin
        count_owned_reg[e]   <= 1'b0;
        count_channel_reg[e] <= {NUM_CHANNELS{1'b0}};
        count_bins_reg[e]    <= 6'd0;
      end else begin
        count_owned_reg[e] <= engine_owned[e];
        for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
          count_channel_reg[e][c] <= engine_channel[e*`JK_CHANNEL_W+:`JK_CHANNEL_W] ==
              c[`JK_CHANNEL_W-1:0];
        end
        count_bins_reg[e] <= engine_owned[e] ? bins_decoded[e*6+:6] : 6'd0;
      end
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      bins_sum[c]   = 9'd0;
      engine_sum[c] = 4'd0;
      for (e = 0; e < NUM_ENGINES; e = e + 1) begin
        if (count_owned_reg[e] && count_channel_reg[e][c]) begin
          bins_sum[c]   = bins_sum[c] + {3'd0, count_bins_reg[e]};
          engine_sum[c] = engine_sum[c] + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        channel_bins_reg[c]  <= 9'd0;
        channel_count_reg[c] <= 4'd0;
      end else begin
        channel_bins_reg[c]  <= bins_sum[c];
        channel_count_reg[c] <= engine_sum[c];
      end
    end
  end

  genvar h;
  generate
    for (h = 0; h < NUM_CHANNELS; h = h + 1) begin : gen_counts
      assign count_bins[h*9+:9]    = channel_bins_reg[h];
      assign count_engines[h*4+:4] = channel_count_reg[h];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Deficits, charged with the engine counts above
  // ---------------------------------------------------------------------------
  jk_sched_share #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) share (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .channel_enable   (channel_enable),
      .weight           (weight),
      .fetch_busy       (fetch_busy),
      .desc_queued      (desc_queued),
      .ring_blocked     (ring_blocked),
      .head_ready       (head_ready),
      .channel_stopped  (channel_stopped),
      .channel_resumable(channel_resumable),
      .channel_engines  (count_engines),
      .engine_owned     (engine_owned),
      .reserve_valid    (reserve_valid),
      .reserve_channel  (reserve_channel),
      .reserve_mask     (reserve_mask),
      .desc_take_valid  (desc_take_valid),
      .desc_take_channel(desc_take_channel),
      .credit_request   (credit_request),
      .credit_hold      (credit_hold),
      .transfer_busy    (transfer_busy),
      .deficit_positive (deficit_positive),
      .deficit          (deficit),
      .backlogged       (backlogged)
  );

  // ---------------------------------------------------------------------------
  // Suspension policy and suspended frames
  // ---------------------------------------------------------------------------
  jk_sched_preempt #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (SLOTS),
      .SLOT_W      (SLOT_W),
      .REMAINING_W (REMAINING_W)
  ) preempt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .channel_enable         (channel_enable),
      .channel_preempt        (channel_preempt),
      .preempt_threshold      (preempt_threshold),
      .deficit                (deficit),
      .deficit_positive       (deficit_positive),
      .credit_hold            (credit_hold),
      .reserve_valid          (reserve_valid),
      .reserve_channel        (reserve_channel),
      .reserve_mask           (reserve_mask),
      .gang_start             (gang_start),
      .gang_start_base        (gang_start_base),
      .gang_start_channel     (gang_start_channel),
      .gang_start_address     (gang_start_address),
      .gang_start_length      (gang_start_length),
      .gang_start_rows        (gang_start_rows),
      .gang_start_slices_log2 (gang_start_slices_log2),
      .gang_start_region_start(gang_start_region_start),
      .gang_start_region_big  (gang_start_region_big),
      .gang_start_region_small(gang_start_region_small),
      .gang_start_region_split(gang_start_region_split),
      .gang_start_slot        (gang_start_slot),
      .gang_running           (gang_running),
      .gang_error             (gang_error),
      .gang_suspended         (gang_suspended),
      .gang_ended             (gang_ended),
      .engine_owned           (engine_owned),
      .engine_gang_base       (engine_gang_base),
      .suspend_request        (suspend_request),
      .suspend_group_valid    (suspend_group_valid),
      .suspend_group          (suspend_group),
      .suspend_ready          (suspend_ready),
      .remaining_bits         (remaining_bits),
      .suspend_answer_valid   (suspend_answer_valid),
      .suspend_answer_take    (suspend_answer_take),
      .suspend_answer_group   (suspend_answer_group),
      .suspend_taken          (suspend_taken),
      .engine_qualify         (engine_qualify),
      .suspend_count_increment(suspend_count_increment),
      .channel_suspending     (channel_suspending),
      .channel_suspended      (channel_suspended),
      .slot_suspended         (slot_suspended),
      .suspended_discard      (suspended_discard),
      .channel_resumable      (channel_resumable),
      .resume_slices_log2     (resume_slices_log2),
      .resume_fire            (resume_fire),
      .resume_channel         (resume_channel),
      .allocation_reset       (allocation_reset),
      .resume_address         (resume_address),
      .resume_length          (resume_length),
      .resume_rows            (resume_rows),
      .resume_region_start    (resume_region_start),
      .resume_region_big      (resume_region_big),
      .resume_region_small    (resume_region_small),
      .resume_region_split    (resume_region_split),
      .resume_slot            (resume_slot)
  );

  // DESC frames are charged as they are taken, not as they retire
  wire unused_deficit = &{1'b0, backlogged, channel_suspending, channel_suspended};

endmodule

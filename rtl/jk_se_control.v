// =============================================================================
// jk_se_control.v
// Slice sequence, stop point, errors and watchdog
// =============================================================================

`include "jk_defs.vh"

module jk_se_control (
    input wire clk,
    input wire rst_n,

    // Slice control from the scheduler
    input wire                     start_valid,
    input wire [              1:0] start_slices_log2,
    input wire [              2:0] start_slice_index,
    input wire [    `JK_ROW_W-1:0] start_rows,
    input wire [`JK_BIN_CAP_W-1:0] start_bin_cap,
    input wire [             31:0] start_region_bytes,
    input wire                     start_first,
    input wire [             31:0] watchdog_limit,
    input wire                     start_resume,
    // The scheduler contract names this port; it is no C++ symbol here
    /* verilator lint_off SYMRSVDWORD */
    input wire                     abort,
    /* verilator lint_on SYMRSVDWORD */

    // Frame stop broadcast
    input wire                    frame_stop_valid,
    input wire [   `JK_ROW_W-1:0] frame_stop_row,
    input wire [`JK_COLUMN_W-1:0] frame_stop_column,
    input wire [             2:0] frame_stop_rank,

    // Header reader and prefetch
    input  wire        bsfe_header_done,
    input  wire        bsfe_header_error,
    input  wire [15:0] bsfe_width,
    input  wire [15:0] bsfe_height,
    input  wire        bsfe_reads_idle,
    output wire        bsfe_abort,

    // Context image load
    output wire                    load_start_issue,
    output wire                    load_issuer,
    input  wire                    load_done,
    input  wire                    load_error,
    input  wire [`JK_STATUS_W-1:0] load_status,

    // Slice geometry
    output wire                     slice_start,
    output wire                     slice_skip,
    output wire                     slice_running,
    output wire                     neighbor_keep,
    output wire [    `JK_ROW_W-1:0] slice_first_row,
    output wire [              3:0] slice_row_step,
    output wire [    `JK_ROW_W-1:0] slice_rows,
    output wire [             13:0] slice_ctus,
    output wire [              7:0] frame_columns,
    output wire [    `JK_ROW_W-1:0] frame_rows,
    output wire [             10:0] frame_width8,
    output wire [              9:0] frame_height8,
    output wire [`JK_BIN_CAP_W-1:0] bin_cap,
    output wire [             31:0] region_bytes,

    // Partition errors and completion
    input wire [             `JK_PARTITIONS-1:0] partition_error_valid,
    input wire [`JK_PARTITIONS*`JK_STATUS_W-1:0] partition_error_status,
    input wire [   `JK_PARTITIONS*`JK_ROW_W-1:0] partition_error_row,
    input wire [`JK_PARTITIONS*`JK_COLUMN_W-1:0] partition_error_column,
    input wire [             `JK_PARTITIONS-1:0] partition_slice_done,
    input wire                                   partition_fifos_empty,

    // Record assembler
    input wire                    budget_valid,
    input wire [   `JK_ROW_W-1:0] budget_row,
    input wire [`JK_COLUMN_W-1:0] budget_column,
    input wire [   `JK_ROW_W-1:0] current_row,
    input wire [`JK_COLUMN_W-1:0] current_column,
    input wire                    assembler_done,
    input wire                    neighbor_done,
    input wire                    progress,
    input wire                    gang_progress,

    // Suspension and resume
    input  wire                 boundary_valid,
    input  wire [`JK_ROW_W-1:0] boundary_row,
    input  wire                 watchdog_pause,
    output wire                 save_start,
    input  wire                 save_finished,
    output wire                 restore_start,
    output wire                 restore_stop,
    input  wire                 restore_done,
    input  wire                 restore_ended,
    input  wire                 restore_error,
    input  wire                 restore_quiet,
    input  wire [`JK_ROW_W-1:0] resume_group,
    output wire                 resuming,

    // Stop point to the partitions and the assembler
    output wire                    stop_valid,
    output wire [   `JK_ROW_W-1:0] stop_row,
    output wire [`JK_COLUMN_W-1:0] stop_column,
    output wire [             2:0] stop_rank,
    output wire                    halt,

    // Status to the scheduler
    output wire                    header_done,
    output wire                    header_error,
    output wire                    error_valid,
    output wire [`JK_STATUS_W-1:0] error_status,
    output wire [   `JK_ROW_W-1:0] error_row,
    output wire [`JK_COLUMN_W-1:0] error_column,
    output wire [             2:0] error_rank,
    output wire                    slice_done,
    output wire                    busy
);

  // ===========================================================================
  // Encodings
  // ===========================================================================
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_HEADER = 4'd1;
  localparam [STATE_W-1:0] STATE_GEOMETRY = 4'd2;
  localparam [STATE_W-1:0] STATE_SIZE = 4'd3;
  localparam [STATE_W-1:0] STATE_LOAD = 4'd4;
  localparam [STATE_W-1:0] STATE_RUN = 4'd5;
  localparam [STATE_W-1:0] STATE_FINISH = 4'd6;
  localparam [STATE_W-1:0] STATE_DONE = 4'd7;
  localparam [STATE_W-1:0] STATE_RESTORE = 4'd8;
  localparam [STATE_W-1:0] STATE_RESIZE = 4'd9;
  localparam [STATE_W-1:0] STATE_SAVE = 4'd10;
  localparam [STATE_W-1:0] STATE_SUSPENDED = 4'd11;

  // Error sources: five partitions, then the assembler's BUDGET
  localparam SOURCES = `JK_PARTITIONS + 1;
  localparam [2:0] RANK_SLICE = 3'd5;
  localparam KEY_W = `JK_ROW_W + `JK_COLUMN_W + 3;

  // Levels from other units are trusted only this many cycles after a pulse
  localparam [1:0] SETTLE_CYCLES = 2'd2;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [STATE_W-1:0] state_reg, state_next;
  reg [1:0] settle_reg, settle_next;

  reg [1:0] slices_log2_reg, slices_log2_next;
  reg [2:0] slice_index_reg, slice_index_next;
  reg [`JK_ROW_W-1:0] rows_reg, rows_next;
  reg first_reg, first_next;
  reg [`JK_BIN_CAP_W-1:0] bin_cap_reg, bin_cap_next;
  reg [31:0] region_bytes_reg, region_bytes_next;
  reg [31:0] watchdog_limit_reg, watchdog_limit_next;
  reg resume_reg, resume_next;
  reg [`JK_ROW_W-1:0] first_row_reg, first_row_next;
  reg save_start_reg, save_start_next;
  reg restore_start_reg, restore_start_next;
  reg dropped_reg, dropped_next;

  reg [`JK_ROW_W-1:0] slice_rows_reg, slice_rows_next;
  reg [7:0] frame_columns_reg, frame_columns_next;
  reg [13:0] slice_ctus_reg, slice_ctus_next;
  reg [10:0] frame_width8_reg, frame_width8_next;
  reg [9:0] frame_height8_reg, frame_height8_next;

  reg header_done_reg, header_done_next;
  reg header_error_reg, header_error_next;
  reg slice_start_reg, slice_start_next;
  reg slice_skip_reg, slice_skip_next;
  reg started_reg, started_next;
  reg load_start_reg, load_start_next;
  reg load_pending_reg, load_pending_next;
  reg [1:0] load_settle_reg, load_settle_next;
  reg bsfe_abort_reg, bsfe_abort_next;
  reg halt_reg, halt_next;

  reg [SOURCES-1:0] pending_valid_reg, pending_valid_next;
  reg [SOURCES*`JK_STATUS_W-1:0] pending_status_reg, pending_status_next;
  reg [SOURCES*`JK_ROW_W-1:0] pending_row_reg, pending_row_next;
  reg [SOURCES*`JK_COLUMN_W-1:0] pending_column_reg, pending_column_next;

  reg own_valid_reg, own_valid_next;
  reg own_locked_reg, own_locked_next;
  reg [`JK_STATUS_W-1:0] own_status_reg, own_status_next;
  reg [KEY_W-1:0] own_key_reg, own_key_next;

  reg stop_valid_reg, stop_valid_next;
  reg [KEY_W-1:0] stop_key_reg, stop_key_next;

  reg [31:0] watchdog_count_reg, watchdog_count_next;

  // ===========================================================================
  // Error merge: one pending source a cycle, lowest index first
  // ===========================================================================
  // The source is kept as a one-hot mask, so every array index is a constant
  wire [SOURCES-1:0] pick_onehot = pending_valid_reg & (~pending_valid_reg + 1'b1);
  wire pick_valid = |pending_valid_reg;
  reg [`JK_STATUS_W-1:0] pick_status;
  reg [KEY_W-1:0] pick_key;
  integer i;
  always @* begin
    pick_status = {`JK_STATUS_W{1'b0}};
    pick_key = {KEY_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (pick_onehot[i]) begin
        pick_status = pending_status_reg[i*`JK_STATUS_W+:`JK_STATUS_W];
        pick_key = {pending_row_reg[i*`JK_ROW_W+:`JK_ROW_W], {`JK_COLUMN_W{1'b0}}, i[2:0]};
        pick_key[3+:`JK_COLUMN_W] = pending_column_reg[i*`JK_COLUMN_W+:`JK_COLUMN_W];
      end
    end
  end

  wire pick_earlier = !own_valid_reg || (pick_key < own_key_reg);

  // ===========================================================================
  // Slice geometry
  // ===========================================================================
  wire [3:0] row_step = 4'd1 << slices_log2_reg;
  wire slice_has_rows = rows_reg > {4'd0, slice_index_reg};
  wire [`JK_ROW_W-1:0] rows_after_first = rows_reg - {4'd0, slice_index_reg} - 7'd1;
  wire [`JK_ROW_W-1:0] rows_of_slice = (rows_after_first >> slices_log2_reg) + 7'd1;
  // The header checks bound the width to 8192 and the height to 4320, and the
  // slice to 68 rows of 128 CTUs, so the bits left out here are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] width_rounded = {1'b0, bsfe_width} + 17'd63;
  wire [14:0] ctus_product = slice_rows_reg * frame_columns_reg;
  wire [15:0] height_in = bsfe_height;
  /* verilator lint_on UNUSEDSIGNAL */

  // A resume begins at row (j + 1) S + s, after j + 1 rows of the slice
  wire [`JK_ROW_W-1:0] resume_rows = resume_group + 7'd1;
  wire [`JK_ROW_W-1:0] resume_first_row = (resume_rows << slices_log2_reg) +
      {4'd0, slice_index_reg};

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  wire working = (state_reg != STATE_IDLE) && (state_reg != STATE_DONE) &&
      (state_reg != STATE_SUSPENDED);
  // The watchdog rests from the boundary until the gang is freed, and from
  // a resume until the slice starts on its restored state
  wire watchdog_rest = watchdog_pause || (state_reg == STATE_SAVE) || (resume_reg && !started_reg);
  // Progress of any engine of the gang restarts the count, because a slice
  // can wait far longer than the limit for the rows of the slices above it
  wire watchdog_progress = progress || gang_progress;
  wire watchdog_fire = working && !watchdog_progress && !own_locked_reg && !watchdog_rest &&
      (watchdog_limit_reg != 32'd0) && (watchdog_count_reg == watchdog_limit_reg);

  // ===========================================================================
  // Next state
  // ===========================================================================
  wire all_partitions_done = &partition_slice_done;
  wire stop_at_first = stop_valid_reg && (stop_key_reg == {KEY_W{1'b0}});

  always @* begin
    state_next = state_reg;
    settle_next = (settle_reg != 2'd0) ? settle_reg - 2'd1 : 2'd0;
    slices_log2_next = slices_log2_reg;
    slice_index_next = slice_index_reg;
    rows_next = rows_reg;
    first_next = first_reg;
    bin_cap_next = bin_cap_reg;
    region_bytes_next = region_bytes_reg;
    watchdog_limit_next = watchdog_limit_reg;
    resume_next = resume_reg;
    first_row_next = first_row_reg;
    save_start_next = 1'b0;
    restore_start_next = 1'b0;
    dropped_next = dropped_reg || frame_stop_valid || abort;
    slice_rows_next = slice_rows_reg;
    frame_columns_next = frame_columns_reg;
    slice_ctus_next = slice_ctus_reg;
    frame_width8_next = frame_width8_reg;
    frame_height8_next = frame_height8_reg;
    header_done_next = header_done_reg;
    header_error_next = header_error_reg;
    slice_start_next = 1'b0;
    slice_skip_next = 1'b0;
    started_next = started_reg;
    load_start_next = 1'b0;
    load_pending_next = load_pending_reg;
    load_settle_next = (load_settle_reg != 2'd0) ? load_settle_reg - 2'd1 : 2'd0;
    bsfe_abort_next = 1'b0;
    halt_next = halt_reg || abort;
    pending_valid_next = pending_valid_reg;
    pending_status_next = pending_status_reg;
    pending_row_next = pending_row_reg;
    pending_column_next = pending_column_reg;
    own_valid_next = own_valid_reg;
    own_locked_next = own_locked_reg;
    own_status_next = own_status_reg;
    own_key_next = own_key_reg;

    // Issuer's image load ends with load_done
    if (load_pending_reg && (load_settle_reg == 2'd0) && load_done) begin
      load_pending_next = 1'b0;
    end

    // Merge one pending error into the engine's earliest
    if (pick_valid) begin
      pending_valid_next = pending_valid_next & ~pick_onehot;
      if (pick_earlier && !own_locked_reg) begin
        own_valid_next  = 1'b1;
        own_status_next = pick_status;
        own_key_next    = pick_key;
      end
    end

    // New errors of this cycle
    for (i = 0; i < `JK_PARTITIONS; i = i + 1) begin
      if (partition_error_valid[i] && started_reg) begin
        pending_valid_next[i] = 1'b1;
        pending_status_next[i*`JK_STATUS_W+:`JK_STATUS_W] =
            partition_error_status[i*`JK_STATUS_W+:`JK_STATUS_W];
        pending_row_next[i*`JK_ROW_W+:`JK_ROW_W] = partition_error_row[i*`JK_ROW_W+:`JK_ROW_W];
        pending_column_next[i*`JK_COLUMN_W+:`JK_COLUMN_W] =
            partition_error_column[i*`JK_COLUMN_W+:`JK_COLUMN_W];
      end
    end
    if (budget_valid) begin
      pending_valid_next[SOURCES-1] = 1'b1;
      pending_status_next[(SOURCES-1)*`JK_STATUS_W+:`JK_STATUS_W] = `JK_STATUS_BUDGET;
      pending_row_next[(SOURCES-1)*`JK_ROW_W+:`JK_ROW_W] = budget_row;
      pending_column_next[(SOURCES-1)*`JK_COLUMN_W+:`JK_COLUMN_W] = budget_column;
    end

    // Watchdog
    if (!working || watchdog_progress || own_locked_reg || watchdog_rest) begin
      watchdog_count_next = 32'd0;
    end else begin
      watchdog_count_next = watchdog_count_reg + 32'd1;
    end
    if (watchdog_fire) begin
      own_valid_next = 1'b1;
      own_locked_next = 1'b1;
      own_status_next = `JK_STATUS_WATCHDOG;
      // Before the slice starts its current CTU is its first
      own_key_next    = started_reg ? {current_row, current_column, RANK_SLICE} :
          {4'd0, slice_index_reg, {`JK_COLUMN_W{1'b0}}, RANK_SLICE};
      halt_next = 1'b1;
    end

    // Slice sequence
    case (state_reg)
      STATE_HEADER: begin
        if (halt_reg) begin
          state_next = STATE_FINISH;
          settle_next = SETTLE_CYCLES;
          slice_skip_next = 1'b1;
          bsfe_abort_next = 1'b1;
        end else if (bsfe_header_done) begin
          header_done_next = 1'b1;
          if (bsfe_header_error && resume_reg) begin
            // A header that fails at a resume ends the frame as RESTORE
            if (!own_locked_reg) begin
              own_valid_next  = 1'b1;
              own_status_next = `JK_STATUS_RESTORE;
              own_key_next    = {KEY_W{1'b0}};
            end
            state_next = STATE_FINISH;
            settle_next = SETTLE_CYCLES;
            slice_skip_next = 1'b1;
            bsfe_abort_next = 1'b1;
          end else if (bsfe_header_error) begin
            header_error_next = 1'b1;
            state_next = STATE_FINISH;
            settle_next = SETTLE_CYCLES;
            slice_skip_next = 1'b1;
            bsfe_abort_next = 1'b1;
          end else begin
            state_next = STATE_GEOMETRY;
          end
        end
      end

      STATE_GEOMETRY: begin
        slice_rows_next = slice_has_rows ? rows_of_slice : 7'd0;
        frame_columns_next = width_rounded[13:6];
        frame_width8_next = bsfe_width[13:3];
        frame_height8_next = height_in[12:3];
        state_next = STATE_SIZE;
      end

      STATE_SIZE: begin
        slice_ctus_next = ctus_product[13:0];
        if (halt_reg || (slice_rows_reg == 7'd0)) begin
          state_next = STATE_FINISH;
          settle_next = SETTLE_CYCLES;
          slice_skip_next = 1'b1;
          bsfe_abort_next = 1'b1;
        end else begin
          state_next  = STATE_LOAD;
          settle_next = SETTLE_CYCLES;
          if (first_reg) begin
            load_start_next   = 1'b1;
            load_pending_next = 1'b1;
            load_settle_next  = SETTLE_CYCLES;
          end
        end
      end

      STATE_LOAD: begin
        // A stop at the frame's first CTU and partition can come from a
        // HEADER error of the issuer, whose image load then never starts
        if (halt_reg || stop_at_first) begin
          state_next = STATE_FINISH;
          settle_next = SETTLE_CYCLES;
          slice_skip_next = 1'b1;
          bsfe_abort_next = 1'b1;
        end else if ((settle_reg == 2'd0) && load_done) begin
          if (load_error) begin
            // Image errors are located at CTU (0, 0), partition 0
            if (!own_locked_reg) begin
              own_valid_next  = 1'b1;
              own_status_next = resume_reg ? `JK_STATUS_RESTORE : load_status;
              own_key_next    = {KEY_W{1'b0}};
            end
            state_next = STATE_FINISH;
            settle_next = SETTLE_CYCLES;
            slice_skip_next = 1'b1;
            bsfe_abort_next = 1'b1;
          end else if (resume_reg) begin
            state_next = STATE_RESTORE;
            restore_start_next = 1'b1;
          end else begin
            state_next = STATE_RUN;
            settle_next = SETTLE_CYCLES;
            slice_start_next = 1'b1;
            started_next = 1'b1;
          end
        end
      end

      STATE_RESTORE: begin
        if (restore_done) begin
          slice_rows_next = slice_rows_reg - resume_rows;
          first_row_next = resume_first_row;
          state_next = STATE_RESIZE;
        end else if (restore_ended) begin
          if (restore_error && !own_locked_reg) begin
            own_valid_next  = 1'b1;
            own_status_next = `JK_STATUS_RESTORE;
            own_key_next    = {KEY_W{1'b0}};
          end
          state_next = STATE_FINISH;
          settle_next = SETTLE_CYCLES;
          slice_skip_next = 1'b1;
          bsfe_abort_next = 1'b1;
        end
      end

      STATE_RESIZE: begin
        slice_ctus_next = ctus_product[13:0];
        state_next = STATE_RUN;
        settle_next = SETTLE_CYCLES;
        slice_start_next = 1'b1;
        started_next = 1'b1;
      end

      STATE_RUN: begin
        if ((settle_reg == 2'd0) && all_partitions_done && assembler_done && neighbor_done) begin
          settle_next = SETTLE_CYCLES;
          // The streams run on through the save, so that every idle decoder
          // can take its pending shift before its state is read
          if (boundary_valid && !halt_reg && !own_valid_reg && !dropped_reg) begin
            state_next = STATE_SAVE;
            save_start_next = 1'b1;
          end else begin
            state_next = STATE_FINISH;
            bsfe_abort_next = 1'b1;
          end
        end
      end

      STATE_SAVE: begin
        if (save_finished) begin
          state_next = dropped_reg ? STATE_FINISH : STATE_SUSPENDED;
          settle_next = SETTLE_CYCLES;
          bsfe_abort_next = 1'b1;
        end
      end

      STATE_SUSPENDED: begin
        // A frame stop after the save ends the slice with its counts
        if (dropped_reg || halt_reg) begin
          state_next  = STATE_FINISH;
          settle_next = SETTLE_CYCLES;
        end
      end

      STATE_FINISH: begin
        if ((settle_reg == 2'd0) && bsfe_reads_idle && partition_fifos_empty &&
            assembler_done && neighbor_done && !load_pending_reg && restore_quiet) begin
          state_next = STATE_DONE;
        end
      end

      default: begin
      end
    endcase

    // A new frame restarts everything
    if (start_valid) begin
      state_next = STATE_HEADER;
      settle_next = 2'd0;
      slices_log2_next = start_slices_log2;
      slice_index_next = start_slice_index;
      rows_next = start_rows;
      first_next = start_first;
      bin_cap_next = start_bin_cap;
      region_bytes_next = start_region_bytes;
      watchdog_limit_next = watchdog_limit;
      resume_next = start_resume;
      first_row_next = {4'd0, start_slice_index};
      save_start_next = 1'b0;
      restore_start_next = 1'b0;
      dropped_next = 1'b0;
      slice_rows_next = 7'd0;
      slice_ctus_next = 14'd0;
      header_done_next = 1'b0;
      header_error_next = 1'b0;
      slice_start_next = 1'b0;
      slice_skip_next = 1'b0;
      started_next = 1'b0;
      load_start_next = 1'b0;
      load_pending_next = 1'b0;
      bsfe_abort_next = 1'b0;
      halt_next = 1'b0;
      pending_valid_next = {SOURCES{1'b0}};
      own_valid_next = 1'b0;
      own_locked_next = 1'b0;
      watchdog_count_next = 32'd0;
    end
  end

  // Stop point: the earliest of the engine's own error and the frame's. It
  // is held until the next start, because the frame broadcast ends when the
  // gang is released.
  wire [KEY_W-1:0] frame_stop_key = {frame_stop_row, frame_stop_column, frame_stop_rank};
  wire [KEY_W-1:0] boundary_key = {boundary_row, {`JK_COLUMN_W{1'b0}}, 3'd0};
  wire own_stop_earlier = own_valid_reg && (!stop_valid_reg || (own_key_reg < stop_key_reg));
  reg held_valid;
  reg [KEY_W-1:0] held_key;

  always @* begin
    held_valid = stop_valid_reg || own_valid_reg;
    held_key = own_stop_earlier ? own_key_reg : stop_key_reg;
    stop_valid_next = held_valid || frame_stop_valid;
    stop_key_next = held_key;
    if (frame_stop_valid && (!held_valid || (frame_stop_key < held_key))) begin
      stop_key_next = frame_stop_key;
    end
    // The suspension boundary stops the slice before row (j + 1) S + s
    if (boundary_valid && (!stop_valid_next || (boundary_key < stop_key_next))) begin
      stop_valid_next = 1'b1;
      stop_key_next   = boundary_key;
    end
    if (halt_reg || abort) begin
      stop_valid_next = 1'b1;
      stop_key_next   = {KEY_W{1'b0}};
    end
    if (start_valid) begin
      stop_valid_next = 1'b0;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= STATE_IDLE;
      settle_reg         <= 2'd0;
      header_done_reg    <= 1'b0;
      header_error_reg   <= 1'b0;
      slice_start_reg    <= 1'b0;
      slice_skip_reg     <= 1'b0;
      started_reg        <= 1'b0;
      load_start_reg     <= 1'b0;
      load_pending_reg   <= 1'b0;
      load_settle_reg    <= 2'd0;
      bsfe_abort_reg     <= 1'b0;
      halt_reg           <= 1'b0;
      pending_valid_reg  <= {SOURCES{1'b0}};
      own_valid_reg      <= 1'b0;
      own_locked_reg     <= 1'b0;
      stop_valid_reg     <= 1'b0;
      watchdog_count_reg <= 32'd0;
      save_start_reg     <= 1'b0;
      restore_start_reg  <= 1'b0;
      dropped_reg        <= 1'b0;
    end else begin
      state_reg          <= state_next;
      settle_reg         <= settle_next;
      header_done_reg    <= header_done_next;
      header_error_reg   <= header_error_next;
      slice_start_reg    <= slice_start_next;
      slice_skip_reg     <= slice_skip_next;
      started_reg        <= started_next;
      load_start_reg     <= load_start_next;
      load_pending_reg   <= load_pending_next;
      load_settle_reg    <= load_settle_next;
      bsfe_abort_reg     <= bsfe_abort_next;
      halt_reg           <= halt_next;
      pending_valid_reg  <= pending_valid_next;
      own_valid_reg      <= own_valid_next;
      own_locked_reg     <= own_locked_next;
      stop_valid_reg     <= stop_valid_next;
      watchdog_count_reg <= watchdog_count_next;
      save_start_reg     <= save_start_next;
      restore_start_reg  <= restore_start_next;
      dropped_reg        <= dropped_next;
    end
  end

  // Slice settings
  always @(posedge clk) begin
    if (!rst_n) begin
      slices_log2_reg    <= 2'd0;
      slice_index_reg    <= 3'd0;
      rows_reg           <= {`JK_ROW_W{1'b0}};
      first_reg          <= 1'b0;
      bin_cap_reg        <= {`JK_BIN_CAP_W{1'b0}};
      region_bytes_reg   <= 32'd0;
      watchdog_limit_reg <= 32'd0;
      resume_reg         <= 1'b0;
      first_row_reg      <= {`JK_ROW_W{1'b0}};
      slice_rows_reg     <= {`JK_ROW_W{1'b0}};
      frame_columns_reg  <= 8'd0;
      slice_ctus_reg     <= 14'd0;
      frame_width8_reg   <= 11'd0;
      frame_height8_reg  <= 10'd0;
    end else begin
      slices_log2_reg    <= slices_log2_next;
      slice_index_reg    <= slice_index_next;
      rows_reg           <= rows_next;
      first_reg          <= first_next;
      bin_cap_reg        <= bin_cap_next;
      region_bytes_reg   <= region_bytes_next;
      watchdog_limit_reg <= watchdog_limit_next;
      resume_reg         <= resume_next;
      first_row_reg      <= first_row_next;
      slice_rows_reg     <= slice_rows_next;
      frame_columns_reg  <= frame_columns_next;
      slice_ctus_reg     <= slice_ctus_next;
      frame_width8_reg   <= frame_width8_next;
      frame_height8_reg  <= frame_height8_next;
    end
  end

  // Error data, qualified by the valid flags above
  always @(posedge clk) begin
    pending_status_reg <= pending_status_next;
    pending_row_reg    <= pending_row_next;
    pending_column_reg <= pending_column_next;
    own_status_reg     <= own_status_next;
    own_key_reg        <= own_key_next;
    stop_key_reg       <= stop_key_next;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign bsfe_abort = bsfe_abort_reg;
  assign load_start_issue = load_start_reg;
  assign load_issuer = first_reg;

  assign slice_start = slice_start_reg;
  assign slice_skip = slice_skip_reg;
  assign slice_running = (state_reg == STATE_RUN) && (settle_reg == 2'd0);
  assign neighbor_keep = !halt_reg && ((state_reg == STATE_HEADER) ||
      (state_reg == STATE_GEOMETRY) || (state_reg == STATE_SIZE) ||
      (state_reg == STATE_LOAD) || (state_reg == STATE_RUN) ||
      (state_reg == STATE_RESTORE) || (state_reg == STATE_RESIZE) ||
      (state_reg == STATE_SAVE) || (state_reg == STATE_SUSPENDED));

  assign save_start = save_start_reg;
  assign restore_start = restore_start_reg;
  assign restore_stop = halt_reg || dropped_reg;
  assign resuming = resume_reg;

  assign slice_first_row = first_row_reg;
  assign slice_row_step = row_step;
  assign slice_rows = slice_rows_reg;
  assign slice_ctus = slice_ctus_reg;
  assign frame_columns = frame_columns_reg;
  assign frame_rows = rows_reg;
  assign frame_width8 = frame_width8_reg;
  assign frame_height8 = frame_height8_reg;
  assign bin_cap = bin_cap_reg;
  assign region_bytes = region_bytes_reg;

  assign stop_valid = stop_valid_reg;
  assign stop_row = stop_key_reg[KEY_W-1-:`JK_ROW_W];
  assign stop_column = stop_key_reg[3+:`JK_COLUMN_W];
  assign stop_rank = stop_key_reg[2:0];
  assign halt = halt_reg || abort;

  assign header_done = header_done_reg;
  assign header_error = header_error_reg;
  assign error_valid = own_valid_reg;
  assign error_status = own_status_reg;
  assign error_row = own_key_reg[KEY_W-1-:`JK_ROW_W];
  assign error_column = own_key_reg[3+:`JK_COLUMN_W];
  assign error_rank = own_key_reg[2:0];
  assign slice_done = (state_reg == STATE_DONE) || (state_reg == STATE_IDLE);
  assign busy = working;

endmodule

// =============================================================================
// jk_cover_points.sv
// Test-plan cover points seen inside the RTL
// =============================================================================

// -----------------------------------------------------------------------------
// Admission
// -----------------------------------------------------------------------------
module jk_sched_admit_cover #(
    parameter NUM_CHANNELS = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    gang_start,
    input wire [             1:0] gang_slices,
    input wire [NUM_CHANNELS-1:0] ring_blocked
);

  gang_of_1_started: cover property (@(posedge clk) disable iff (!rst_n)
      gang_start && gang_slices == 2'd0);
  gang_of_2_started: cover property (@(posedge clk) disable iff (!rst_n)
      gang_start && gang_slices == 2'd1);
  gang_of_4_started: cover property (@(posedge clk) disable iff (!rst_n)
      gang_start && gang_slices == 2'd2);
  gang_of_8_started: cover property (@(posedge clk) disable iff (!rst_n)
      gang_start && gang_slices == 2'd3);

  // A head that waits for space in its channel's output ring
  output_ring_full: cover property (@(posedge clk) disable iff (!rst_n) |ring_blocked);

endmodule

bind jk_sched_admit jk_sched_admit_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .gang_start  (commit.commit_fire && !commit.chosen_desc),
    .gang_slices (commit.chosen_slices),
    .ring_blocked(ring_blocked)
);

// -----------------------------------------------------------------------------
// Descriptor fetch
// -----------------------------------------------------------------------------
module jk_sched_fetch_cover #(
    parameter NUM_CHANNELS = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [NUM_CHANNELS-1:0] channel_enable,
    input wire [NUM_CHANNELS-1:0] pending,
    input wire [NUM_CHANNELS-1:0] head_valid
);

  fetch_in_flight_at_disable: cover property (@(posedge clk) disable iff (!rst_n)
      |(~channel_enable & pending));
  head_discarded_at_disable: cover property (@(posedge clk) disable iff (!rst_n)
      |(~channel_enable & head_valid));

endmodule

bind jk_sched_fetch jk_sched_fetch_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) cover_points (
    .clk           (clk),
    .rst_n         (rst_n),
    .channel_enable(channel_enable),
    .pending       (fetch_outstanding),
    .head_valid    (head_valid_reg)
);

// -----------------------------------------------------------------------------
// Wavefront of a multi-slice frame
// -----------------------------------------------------------------------------
module jk_se_neighbor_cover (
    input wire clk,
    input wire rst_n,
    input wire waiting
);

  wavefront_wait: cover property (@(posedge clk) disable iff (!rst_n) waiting);

endmodule

// Partition 0 wants the row above from the upper slice's engine, and that
// engine has not committed the CTU it needs yet
bind jk_se_neighbor jk_se_neighbor_cover cover_points (
    .clk    (clk),
    .rst_n  (rst_n),
    .waiting(reader_active && !line_mode && !above_valid_reg && !read_pending_reg &&
        !wavefront_open)
);

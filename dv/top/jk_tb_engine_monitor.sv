// =============================================================================
// jk_tb_engine_monitor.sv
// Bins, work and stalls of one slice engine
// =============================================================================

`include "jk_defs.vh"

module jk_tb_engine_monitor (
    input wire clk,
    input wire rst_n,
    input wire steady,

    // Slice engine ports
    input wire       start_valid,
    input wire [5:0] bins_decoded,

    // Bit windows, partition p in field p
    input wire [29:0] bits_valid,
    input wire [29:0] bits_consume,
    input wire [ 4:0] bits_at_end,
    input wire [ 4:0] bits_length_zero,

    // Partition progress
    input wire [4:0] partition_done,
    input wire [4:0] output_blocked,

    // Counts over the steady-state interval, partition p in field p
    output logic [ 63:0] bins_count,
    output logic [319:0] work_count,
    output logic [319:0] window_stall_count,
    output logic [319:0] output_stall_count
);

  localparam int PARTITIONS = `JK_PARTITIONS;
  // One decoder cycle consumes at most this many bits
  localparam int BITS_PER_CYCLE = 10;

  longint bins_total;
  longint bins_steady;
  longint work_steady[PARTITIONS];
  longint window_stall_steady[PARTITIONS];
  longint output_stall_steady[PARTITIONS];
  bit working[PARTITIONS];
  bit was_done[PARTITIONS];

  function automatic void clear();
    bins_total  = 0;
    bins_steady = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      work_steady[p] = 0;
      window_stall_steady[p] = 0;
      output_stall_steady[p] = 0;
      working[p] = 1'b0;
      was_done[p] = 1'b0;
    end
  endfunction

  initial clear();

  task automatic on_clock();
    if (!rst_n) begin
      clear();
    end else begin
      bins_total += longint'(bins_decoded);
      if (steady) bins_steady += longint'(bins_decoded);
      for (int p = 0; p < PARTITIONS; p++) begin
        bit idle_window;
        // The end of a slice is the rise of its done flag
        if (start_valid) working[p] = 1'b1;
        else if (partition_done[p] && !was_done[p]) working[p] = 1'b0;
        was_done[p] = partition_done[p];
        if (!steady || !working[p]) continue;
        work_steady[p]++;
        if (bits_consume[6*p+:6] != 6'd0) continue;
        idle_window = int'(bits_valid[6*p+:6]) < BITS_PER_CYCLE && !bits_at_end[p] &&
            !bits_length_zero[p];
        if (idle_window) window_stall_steady[p]++;
        else if (output_blocked[p]) output_stall_steady[p]++;
      end
    end
    bins_count = bins_steady;
    for (int p = 0; p < PARTITIONS; p++) begin
      work_count[64*p+:64] = work_steady[p];
      window_stall_count[64*p+:64] = window_stall_steady[p];
      output_stall_count[64*p+:64] = output_stall_steady[p];
    end
  endtask

  always @(posedge clk) on_clock();

endmodule

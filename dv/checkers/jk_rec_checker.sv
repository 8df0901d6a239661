// =============================================================================
// jk_rec_checker.sv
// Assertions on the record writer
// =============================================================================

`include "jk_defs.vh"

module jk_rec_checker #(
    parameter NUM_ENGINES = 8
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [       NUM_ENGINES-1:0] region_valid,
    input wire [    NUM_ENGINES*32-1:0] region_bytes,
    input wire [       NUM_ENGINES-1:0] s_lane_valid,
    input wire [       NUM_ENGINES-1:0] s_lane_ready,
    input wire [    NUM_ENGINES*64-1:0] s_lane_data,
    input wire [       NUM_ENGINES-1:0] s_lane_end,
    input wire [       NUM_ENGINES-1:0] lane_done,
    input wire                          completion_valid,
    input wire                          completion_ready,
    input wire [                   3:0] completion_channel,
    input wire [                  31:0] completion_offset,
    input wire [                 511:0] completion_data,
    input wire                          completion_done,
    input wire [         NUM_ENGINES:0] m_write_valid,
    input wire [         NUM_ENGINES:0] m_write_ready,
    input wire [(NUM_ENGINES+1)*40-1:0] m_write_address,
    input wire [(NUM_ENGINES+1)*64-1:0] m_write_data,
    input wire [ (NUM_ENGINES+1)*4-1:0] m_write_channel,
    input wire [         NUM_ENGINES:0] m_write_flush
);

  localparam int NE = NUM_ENGINES;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  completion_held :
  assert property (completion_valid && !completion_ready |=> completion_valid && $stable(
      {completion_channel, completion_offset, completion_data}
  ))
  else $error("jk_rec: completion withdrawn or changed while waiting");

  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_engine
      lane_held :
      assert property (s_lane_valid[g] && !s_lane_ready[g] |=> s_lane_valid[g] && $stable(
          s_lane_data[g*64+:64]
      ))
      else $error("jk_rec: record of lane %0d withdrawn or changed while waiting", g);
    end

    for (g = 0; g <= NE; g = g + 1) begin : g_write
      write_held :
      assert property (m_write_valid[g] && !m_write_ready[g] |=> m_write_valid[g] && $stable(
          {m_write_address[g*40+:40], m_write_data[g*64+:64],
                                m_write_channel[g*4+:4], m_write_flush[g]}
      ))
      else $error("jk_rec: write of lane %0d withdrawn or changed while waiting", g);

      write_aligned :
      assert property (m_write_valid[g] |-> m_write_address[g*40+:3] == 3'd0)
      else $error("jk_rec: write of lane %0d at %h", g, m_write_address[g*40+:40]);
    end
  endgenerate

  // ===========================================================================
  // Regions: no record past the region, nothing after the lane is done
  // ===========================================================================
  longint region_left[NE];
  bit end_seen[NE];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NE; e++) begin
        region_left[e] = 0;
        end_seen[e] = 1'b0;
      end
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (s_lane_valid[e] && s_lane_ready[e]) begin
          if (region_left[e] < 8) begin
            $error("jk_rec: record of lane %0d past its region", e);
          end
          region_left[e] -= 8;
        end
        if (lane_done[e] && !end_seen[e]) begin
          $error("jk_rec: lane_done[%0d] without an end since the region started", e);
        end
        if (lane_done[e] && m_write_valid[e]) begin
          $error("jk_rec: lane %0d writes after it reported done", e);
        end
        if (m_write_valid[e] && m_write_flush[e] && !end_seen[e]) begin
          $error("jk_rec: lane %0d flushed before its end", e);
        end
        if (s_lane_end[e]) end_seen[e] = 1'b1;
        if (region_valid[e]) begin
          region_left[e] = longint'(region_bytes[e*32+:32]);
          end_seen[e] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Completion entries: one line of eight words, one answer each
  // ===========================================================================
  int entries_open;
  int entry_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      entries_open = 0;
      entry_words  = 0;
    end else begin
      if (m_write_valid[NE] && m_write_ready[NE]) begin
        if (entries_open == 0) $error("jk_rec: completion write with no entry accepted");
        if (m_write_address[NE*40+:6] != 6'(8 * entry_words)) begin
          $error("jk_rec: completion word %0d at %h", entry_words, m_write_address[NE*40+:40]);
        end
        if (m_write_flush[NE] != (entry_words == 7)) begin
          $error("jk_rec: completion word %0d with flush %b", entry_words, m_write_flush[NE]);
        end
        entry_words = (entry_words + 1) % 8;
      end
      if (completion_done) begin
        if (entries_open == 0 || entry_words != 0) begin
          $error("jk_rec: completion answered with %0d entries open, word %0d", entries_open,
                 entry_words);
        end
        entries_open--;
      end
      if (completion_valid && completion_ready) entries_open++;
      if (entries_open > 1) $error("jk_rec: %0d completion entries open", entries_open);
    end
  end

endmodule

bind jk_rec jk_rec_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_rec_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .region_valid      (region_valid),
    .region_bytes      (region_bytes),
    .s_lane_valid      (s_lane_valid),
    .s_lane_ready      (s_lane_ready),
    .s_lane_data       (s_lane_data),
    .s_lane_end        (s_lane_end),
    .lane_done         (lane_done),
    .completion_valid  (completion_valid),
    .completion_ready  (completion_ready),
    .completion_channel(completion_channel),
    .completion_offset (completion_offset),
    .completion_data   (completion_data),
    .completion_done   (completion_done),
    .m_write_valid     (m_write_valid),
    .m_write_ready     (m_write_ready),
    .m_write_address   (m_write_address),
    .m_write_data      (m_write_data),
    .m_write_channel   (m_write_channel),
    .m_write_flush     (m_write_flush)
);

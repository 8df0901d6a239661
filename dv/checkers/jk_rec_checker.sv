// =============================================================================
// jk_rec_checker.sv
// Assertions on the record writer
// =============================================================================

`include "jk_defs.vh"

module jk_rec_checker #(
    parameter NUM_ENGINES = 8
) (
    input wire                          clk,
    input wire                          unit_rst_n,
    input wire [       NUM_ENGINES-1:0] region_valid,
    input wire [    NUM_ENGINES*32-1:0] region_bytes,
    input wire [       NUM_ENGINES-1:0] s_lane_valid,
    input wire [       NUM_ENGINES-1:0] s_lane_ready,
    input wire [    NUM_ENGINES*64-1:0] s_lane_data,
    input wire [       NUM_ENGINES-1:0] s_lane_end,
    input wire [       NUM_ENGINES-1:0] s_lane_save,
    input wire [    NUM_ENGINES*37-1:0] s_lane_address,
    input wire [       NUM_ENGINES-1:0] s_lane_seek,
    input wire [       NUM_ENGINES-1:0] lane_done,
    input wire                          completion_valid,
    input wire                          completion_ready,
    input wire [                   3:0] completion_channel,
    input wire [                  31:0] completion_offset,
    input wire [                 511:0] completion_data,
    input wire                          completion_done,
    input wire                          completion_answer_valid,
    input wire [                   3:0] outstanding,
    input wire [         NUM_ENGINES:0] m_write_valid,
    input wire [         NUM_ENGINES:0] m_write_ready,
    input wire [(NUM_ENGINES+1)*40-1:0] m_write_address,
    input wire [(NUM_ENGINES+1)*64-1:0] m_write_data,
    input wire [ (NUM_ENGINES+1)*4-1:0] m_write_channel,
    input wire [         NUM_ENGINES:0] m_write_flush
);

  // Checks run once the unit's own reset has been seen, because the unit's
  // reset copy powers up unknown
  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!unit_rst_n) reset_seen_reg <= 1'b1;
  end

  // Disables read this reset as sampled at the edge. A simulator that
  // reads the live net there already sees the unit's reset copy released
  // while the unit's outputs still hold their values from before the reset.
  wire rst_n = unit_rst_n && reset_seen_reg;

  localparam int Outstanding = `JK_COMPLETION_OUTSTANDING;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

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
    for (g = 0; g < NUM_ENGINES; g = g + 1) begin : g_engine
      lane_held :
      assert property (s_lane_valid[g] && !s_lane_ready[g] |=> s_lane_valid[g] && $stable(
          {s_lane_data[g*64+:64], s_lane_save[g], s_lane_seek[g],
           s_lane_save[g] ? s_lane_address[g*37+:37] : 37'd0}
      ))
      else $error("jk_rec: word of lane %0d withdrawn or changed while waiting", g);

      save_or_seek :
      assert property (s_lane_valid[g] |-> !(s_lane_save[g] && s_lane_seek[g]))
      else $error("jk_rec: word of lane %0d is both a save and a seek", g);
    end

    for (g = 0; g <= NUM_ENGINES; g = g + 1) begin : g_write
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
  // A seek comes only as the first word of a lane, with a whole number of
  // words inside the region. Save words follow every record of the lane and
  // never share a line with one, and their writes keep their own address.
  longint region_left[NUM_ENGINES];
  bit end_seen[NUM_ENGINES];
  bit word_seen[NUM_ENGINES];
  bit save_seen[NUM_ENGINES];
  bit record_seen[NUM_ENGINES];
  logic [39:6] record_line[NUM_ENGINES];
  logic [36:0] save_pending[NUM_ENGINES][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        region_left[e] = 0;
        end_seen[e] = 1'b0;
        word_seen[e] = 1'b0;
        save_seen[e] = 1'b0;
        record_seen[e] = 1'b0;
        save_pending[e].delete();
      end
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (m_write_valid[e] && m_write_ready[e]) begin
          if (save_pending[e].size() != 0 && m_write_address[e*40+3+:37] == save_pending[e][0])
          begin
            if (record_seen[e] && m_write_address[e*40+6+:34] == record_line[e]) begin
              $error("jk_rec: save word of lane %0d in the line of a record", e);
            end
            void'(save_pending[e].pop_front());
          end else begin
            record_seen[e] = 1'b1;
            record_line[e] = m_write_address[e*40+6+:34];
          end
        end
        if (s_lane_valid[e] && s_lane_ready[e]) begin
          if (s_lane_seek[e]) begin
            if (word_seen[e]) begin
              $error("jk_rec: seek of lane %0d after its first word", e);
            end
            if (s_lane_data[e*64+:3] != 3'd0 ||
                longint'(s_lane_data[e*64+:32]) > region_left[e]) begin
              $error("jk_rec: seek of lane %0d by %0d bytes, %0d left in the region", e,
                     s_lane_data[e*64+:32], region_left[e]);
            end
            region_left[e] -= longint'(s_lane_data[e*64+:32]);
          end else if (s_lane_save[e]) begin
            save_seen[e] = 1'b1;
            save_pending[e].push_back(s_lane_address[e*37+:37]);
          end else begin
            if (region_left[e] < 8) begin
              $error("jk_rec: record of lane %0d past its region", e);
            end
            if (save_seen[e]) begin
              $error("jk_rec: record of lane %0d after a save word", e);
            end
            region_left[e] -= 8;
          end
          word_seen[e] = 1'b1;
        end
        if (lane_done[e] && save_pending[e].size() != 0) begin
          $error("jk_rec: lane_done[%0d] with %0d save words not written", e,
                 save_pending[e].size());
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
          word_seen[e] = 1'b0;
          save_seen[e] = 1'b0;
          record_seen[e] = 1'b0;
          save_pending[e].delete();
        end
      end
    end
  end

  // ===========================================================================
  // Completion entries
  // ===========================================================================
  // Lines in flight stay within the limit, an entry is taken only below it,
  // and every answer is for a line in flight and reaches the scheduler in
  // the next cycle
  outstanding_bounded :
  assert property (outstanding <= 4'(Outstanding))
  else $error("jk_rec: %0d completion lines in flight", outstanding);

  accept_below_limit :
  assert property (completion_valid && completion_ready |-> outstanding < 4'(Outstanding))
  else $error("jk_rec: completion entry taken with %0d lines in flight", outstanding);

  answer_in_flight :
  assert property (completion_answer_valid |-> outstanding != 4'd0)
  else $error("jk_rec: completion answer with no line in flight");

  // The answer sampled at a reset edge is dropped, so the edge after a
  // reset checks the cleared flag instead
  answer_reset_clear :
  assert property (!$past(rst_n) |-> !completion_done)
  else $error("jk_rec: completion_done set after a reset");

  answer_passed :
  assert property ($past(rst_n) |-> completion_done == $past(completion_answer_valid))
  else $error("jk_rec: completion_done does not follow the answer");

  // Each taken entry is written as one line of eight words, in the order the
  // entries were taken, with the data and channel it was offered with
  logic [511:0] taken_data[$];
  logic [3:0] taken_channel[$];
  int taken_total;
  int answered_total;
  int entry_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_data.delete();
      taken_channel.delete();
      taken_total = 0;
      answered_total = 0;
      entry_words = 0;
    end else begin
      if (m_write_valid[NUM_ENGINES] && m_write_ready[NUM_ENGINES]) begin
        if (taken_data.size() == 0) begin
          $error("jk_rec: completion write with no entry taken");
        end else begin
          if (m_write_address[NUM_ENGINES*40+:6] != 6'(8 * entry_words)) begin
            $error("jk_rec: completion word %0d at %h", entry_words, m_write_address[NUM_ENGINES*40+:40]);
          end
          if (m_write_flush[NUM_ENGINES] != (entry_words == 7)) begin
            $error("jk_rec: completion word %0d with flush %b", entry_words, m_write_flush[NUM_ENGINES]);
          end
          if (m_write_data[NUM_ENGINES*64+:64] !== taken_data[0][64*entry_words+:64] ||
              m_write_channel[NUM_ENGINES*4+:4] !== taken_channel[0]) begin
            $error("jk_rec: completion word %0d is not that of the oldest entry taken",
                   entry_words);
          end
          if (entry_words == 7) begin
            void'(taken_data.pop_front());
            void'(taken_channel.pop_front());
          end
          entry_words = (entry_words + 1) % 8;
        end
      end
      if (completion_done) begin
        answered_total++;
        if (answered_total > taken_total) begin
          $error("jk_rec: completion answer %0d with %0d entries taken", answered_total,
                 taken_total);
        end
      end
      if (completion_valid && completion_ready) begin
        taken_data.push_back(completion_data);
        taken_channel.push_back(completion_channel);
        taken_total++;
      end
      if (taken_total - answered_total > Outstanding) begin
        $error("jk_rec: %0d completion entries open", taken_total - answered_total);
      end
    end
  end

endmodule

bind jk_rec jk_rec_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_rec_checker (
    .clk                    (clk),
    .unit_rst_n             (rst_n),
    .region_valid           (region_valid),
    .region_bytes           (region_bytes),
    .s_lane_valid           (s_lane_valid),
    .s_lane_ready           (s_lane_ready),
    .s_lane_data            (s_lane_data),
    .s_lane_end             (s_lane_end),
    .s_lane_save            (s_lane_save),
    .s_lane_address         (s_lane_address),
    .s_lane_seek            (s_lane_seek),
    .lane_done              (lane_done),
    .completion_valid       (completion_valid),
    .completion_ready       (completion_ready),
    .completion_channel     (completion_channel),
    .completion_offset      (completion_offset),
    .completion_data        (completion_data),
    .completion_done        (completion_done),
    .completion_answer_valid(line_answer_valid),
    .outstanding            (4'(outstanding_reg)),
    .m_write_valid          (m_write_valid),
    .m_write_ready          (m_write_ready),
    .m_write_address        (m_write_address),
    .m_write_data           (m_write_data),
    .m_write_channel        (m_write_channel),
    .m_write_flush          (m_write_flush)
);

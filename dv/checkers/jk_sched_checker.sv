// =============================================================================
// jk_sched_checker.sv
// Assertions on the scheduler's handshakes and invariants
// =============================================================================

module jk_sched_checker #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire                               m_read_valid,
    input wire                               m_read_ready,
    input wire [                       39:0] m_read_address,
    input wire                               m_read_beats,
    input wire [                        3:0] m_read_channel,
    input wire                               completion_valid,
    input wire                               completion_ready,
    input wire [                        3:0] completion_channel,
    input wire [                       31:0] completion_offset,
    input wire [                      511:0] completion_data,
    input wire                               completion_done,
    input wire [            NUM_ENGINES-1:0] start_valid,
    input wire [            NUM_ENGINES-1:0] engine_owned,
    input wire [          NUM_ENGINES*3-1:0] engine_gang_base,
    input wire [          NUM_ENGINES*2-1:0] engine_gang_size_log2,
    input wire [NUM_ENGINES*NUM_ENGINES-1:0] start_gang_mask,
    input wire [            NUM_ENGINES-1:0] region_valid,
    input wire                               visible_valid,
    input wire                               stop_valid
);

  // Descriptor reads
  property request_held;
    @(posedge clk) disable iff (!rst_n) m_read_valid && !m_read_ready |=> m_read_valid;
  endproperty
  property request_stable;
    @(posedge clk) disable iff (!rst_n) m_read_valid && !m_read_ready |=> $stable(
        {m_read_address, m_read_beats, m_read_channel}
    );
  endproperty
  assert property (request_held)
  else $error("descriptor read dropped before ready");
  assert property (request_stable)
  else $error("descriptor read changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n) m_read_valid |-> m_read_address[4:0] == 5'd0)
  else $error("descriptor read not 32-byte aligned");

  // Completion entries
  property completion_held;
    @(posedge clk) disable iff (!rst_n) completion_valid && !completion_ready |=> completion_valid;
  endproperty
  property completion_stable;
    @(posedge clk) disable iff (!rst_n) completion_valid && !completion_ready |=> $stable(
        {completion_channel, completion_offset, completion_data}
    );
  endproperty
  assert property (completion_held)
  else $error("completion entry dropped before ready");
  assert property (completion_stable)
  else $error("completion entry changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      completion_valid |-> completion_offset[5:0] == 6'd0)
  else $error("completion entry not 64-byte aligned");

  // Owner table
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : gen_engine
      wire [2:0] base = engine_gang_base[e*3+:3];
      wire [1:0] size = engine_gang_size_log2[e*2+:2];
      // A gang is aligned to its size and contains the engine
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_owned[e] |-> ((base & ((3'd1 << size) - 3'd1)) == 3'd0) &&
          (e >= base) && (e < base + (1 << size)))
      else $error("engine %0d owned by a misaligned gang", e);
      // Every engine of a gang agrees on it, so no engine is in two gangs
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_owned[e] |-> engine_owned[base] && engine_gang_base[base*3+:3] == base &&
          engine_gang_size_log2[base*2+:2] == size)
      else $error("engine %0d disagrees with its gang base", e);
      // Gang routes hold while the engine is owned
      assert property (@(posedge clk) disable iff (!rst_n) engine_owned[e] && $past(
          engine_owned[e]
      ) |-> $stable(
          engine_gang_base[e*3+:3]
      ) && $stable(
          engine_gang_size_log2[e*2+:2]
      ))
      else $error("gang of engine %0d changed while owned", e);
      // Engines start only when owned, together with their record region
      assert property (@(posedge clk) disable iff (!rst_n) start_valid[e] |-> engine_owned[e])
      else $error("engine %0d started while free", e);
      assert property (@(posedge clk) disable iff (!rst_n) start_valid[e] == region_valid[e])
      else $error("engine %0d start and region out of step", e);
      assert property (@(posedge clk) disable iff (!rst_n)
          start_valid[e] |-> start_gang_mask[e*NUM_ENGINES+:NUM_ENGINES] == (start_valid & engine_owned))
      else $error("engine %0d started apart from its gang", e);
    end
  endgenerate

  wire unused = &{1'b0, completion_done, visible_valid, stop_valid};

endmodule

bind jk_sched jk_sched_checker #(
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_read_valid         (m_read_valid),
    .m_read_ready         (m_read_ready),
    .m_read_address       (m_read_address),
    .m_read_beats         (m_read_beats),
    .m_read_channel       (m_read_channel),
    .completion_valid     (completion_valid),
    .completion_ready     (completion_ready),
    .completion_channel   (completion_channel),
    .completion_offset    (completion_offset),
    .completion_data      (completion_data),
    .completion_done      (completion_done),
    .start_valid          (start_valid),
    .engine_owned         (engine_owned),
    .engine_gang_base     (engine_gang_base),
    .engine_gang_size_log2(engine_gang_size_log2),
    .start_gang_mask      (start_gang_mask),
    .region_valid         (region_valid),
    .visible_valid        (visible_valid),
    .stop_valid           (stop_valid)
);

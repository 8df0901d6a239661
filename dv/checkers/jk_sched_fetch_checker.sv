// =============================================================================
// jk_sched_fetch_checker.sv
// Assertions on descriptor fetch order and head slots
// =============================================================================

module jk_sched_fetch_checker #(
    parameter NUM_CHANNELS = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    descriptor_return,
    input wire                    order_m_valid,
    input wire                    pick_fire,
    input wire                    order_s_ready,
    input wire                    head_take,
    input wire [             3:0] head_take_channel,
    input wire [NUM_CHANNELS-1:0] head_ready,
    input wire [NUM_CHANNELS-1:0] pending_reg,
    input wire [NUM_CHANNELS-1:0] head_valid_reg
);

  // Order FIFO: no pop when empty, no push when full
  assert property (@(posedge clk) disable iff (!rst_n) descriptor_return |-> order_m_valid)
  else $error("descriptor returned with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> order_s_ready)
  else $error("descriptor read picked with the order FIFO full");

  // Only a ready head is taken
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> head_ready[head_take_channel])
  else $error("head slot of channel %0d taken while not ready", head_take_channel);

  // A channel never has a fetch in flight and a head at once
  assert property (@(posedge clk) disable iff (!rst_n) (pending_reg & head_valid_reg) == 0)
  else $error("channel with both a fetch in flight and a full head slot");

endmodule

bind jk_sched_fetch jk_sched_fetch_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) assertions (
    .clk              (clk),
    .rst_n            (rst_n),
    .descriptor_return(descriptor_return),
    .order_m_valid    (order_m_valid),
    .pick_fire        (pick_fire),
    .order_s_ready    (order_s_ready),
    .head_take        (head_take),
    .head_take_channel(head_take_channel),
    .head_ready       (head_ready),
    .pending_reg      (pending_reg),
    .head_valid_reg   (head_valid_reg)
);

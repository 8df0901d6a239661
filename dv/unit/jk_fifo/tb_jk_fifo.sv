// =============================================================================
// tb_jk_fifo.sv
// Unit testbench of the FIFO wrapper
// =============================================================================

module tb_jk_fifo;

  localparam int PhaseFill = 0;
  localparam int PhaseFlow = 1;
  localparam int PhaseDrain = 2;
  localparam int PhaseRandom = 3;
  localparam int PhaseIdle = 4;
  localparam longint WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int     phase = PhaseIdle;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_jk_fifo: watchdog after %0d cycles", cycle);
  end

  wire [2:0] lane_full;
  wire [2:0] lane_empty;
  int        lane_errors     [3];
  int        lane_pops       [3];
  int        lane_flow_misses[3];

  // Flop arrays of even and odd depth, and one on the register-file macro
  tb_jk_fifo_lane #(
      .WIDTH(8),
      .DEPTH(4),
      .SEED (32'h1111_0001)
  ) u_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .full       (lane_full[0]),
      .empty      (lane_empty[0]),
      .errors     (lane_errors[0]),
      .pops       (lane_pops[0]),
      .flow_misses(lane_flow_misses[0])
  );

  tb_jk_fifo_lane #(
      .WIDTH(16),
      .DEPTH(5),
      .SEED (32'h2222_0002)
  ) u_odd (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .full       (lane_full[1]),
      .empty      (lane_empty[1]),
      .errors     (lane_errors[1]),
      .pops       (lane_pops[1]),
      .flow_misses(lane_flow_misses[1])
  );

  tb_jk_fifo_lane #(
      .WIDTH(64),
      .DEPTH(128),
      .SEED (32'h3333_0003)
  ) u_macro (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .full       (lane_full[2]),
      .empty      (lane_empty[2]),
      .errors     (lane_errors[2]),
      .pops       (lane_pops[2]),
      .flow_misses(lane_flow_misses[2])
  );

  int failures = 0;

  task automatic run_phase(int next_phase, int cycles);
    @(negedge clk);
    phase = next_phase;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic expect_state(logic [2:0] want_full, logic [2:0] want_empty, string what);
    @(negedge clk);
    if (lane_full !== want_full || lane_empty !== want_empty) begin
      $error("tb_jk_fifo: after %s: full %b empty %b, expected %b %b", what, lane_full, lane_empty,
             want_full, want_empty);
      failures++;
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    expect_state(3'b000, 3'b111, "reset");

    // Fill, then push and pop together while full
    run_phase(PhaseFill, 140);
    expect_state(3'b111, 3'b000, "fill");
    run_phase(PhaseFlow, 300);
    expect_state(3'b111, 3'b000, "flow while full");

    // Drain, then push and pop together from empty
    run_phase(PhaseDrain, 140);
    expect_state(3'b000, 3'b111, "drain");
    run_phase(PhaseFlow, 300);
    run_phase(PhaseDrain, 140);
    expect_state(3'b000, 3'b111, "second drain");

    // Random traffic
    run_phase(PhaseRandom, 40000);
    run_phase(PhaseDrain, 140);
    run_phase(PhaseIdle, 4);
    expect_state(3'b000, 3'b111, "random traffic");

    for (int i = 0; i < 3; i++) begin
      failures += lane_errors[i] + lane_flow_misses[i];
      if (lane_pops[i] < 10000) begin
        $error("tb_jk_fifo: lane %0d popped only %0d entries", i, lane_pops[i]);
        failures++;
      end
    end
    $display("tb_jk_fifo: pops %0d %0d %0d in %0d cycles", lane_pops[0], lane_pops[1],
             lane_pops[2], cycle);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_jk_fifo: %0d failures", failures);
    end
    $finish;
  end

endmodule

// =============================================================================
// One FIFO with its driver and scoreboard
// =============================================================================
module tb_jk_fifo_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic clk,
    input  logic rst_n,
    input  int   phase,
    output logic full,
    output logic empty,
    output int   errors,
    output int   pops,
    output int   flow_misses
);

  localparam int PhaseFill = 0;
  localparam int PhaseFlow = 1;
  localparam int PhaseDrain = 2;
  localparam int PhaseRandom = 3;

  logic                       s_valid = 1'b0;
  logic                       s_ready;
  logic [          WIDTH-1:0] s_data = '0;
  logic                       m_valid;
  logic                       m_ready = 1'b0;
  logic [          WIDTH-1:0] m_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  jk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  logic [31:0] random_state = SEED;
  function automatic logic [31:0] next_random();
    logic [31:0] x;
    x = random_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    random_state = x;
    return x;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = next_random();
    return word;
  endfunction

  logic [WIDTH-1:0] model              [$];
  int               ready_percent = 50;
  int               valid_percent = 60;

  initial begin
    errors = 0;
    pops = 0;
    flow_misses = 0;
  end

  assign full  = count == DEPTH;
  assign empty = count == 0;

  // Drive after the falling edge; a request stays up until it is taken
  always @(negedge clk) begin
    if (!s_valid || s_ready) begin
      case (phase)
        PhaseFill, PhaseFlow: s_valid <= 1'b1;
        PhaseRandom:          s_valid <= (next_random() % 100) < valid_percent;
        default:              s_valid <= 1'b0;
      endcase
      s_data <= random_word();
    end
    case (phase)
      PhaseFlow, PhaseDrain: m_ready <= 1'b1;
      PhaseRandom:           m_ready <= (next_random() % 100) < ready_percent;
      default:               m_ready <= 1'b0;
    endcase
    // Random phases of slow and fast consumers
    if (phase == PhaseRandom && next_random() % 500 == 0) begin
      ready_percent = 10 + int'(next_random() % 91);
      valid_percent = 10 + int'(next_random() % 91);
    end
  end

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(count) != model.size()) begin
        $error("tb_jk_fifo: depth %0d: count %0d, model holds %0d", DEPTH, count, model.size());
        errors++;
      end
      // Push and pop together every cycle once the flow is running
      if (phase == PhaseFlow && s_valid && m_valid && !(s_ready && m_ready)) begin
        $error("tb_jk_fifo: depth %0d: flow stalled with count %0d", DEPTH, count);
        flow_misses++;
      end
      if (phase == PhaseFlow && !m_valid && model.size() != 0) begin
        $error("tb_jk_fifo: depth %0d: entries held but none offered", DEPTH);
        flow_misses++;
      end
      if (m_valid && m_ready) begin
        if (model.size() == 0) begin
          $error("tb_jk_fifo: depth %0d: pop from an empty model", DEPTH);
          errors++;
        end else begin
          if (m_data !== model[0]) begin
            $error("tb_jk_fifo: depth %0d: popped %h, expected %h", DEPTH, m_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
        end
        pops++;
      end
      if (s_valid && s_ready) model.push_back(s_data);
    end
  end

endmodule

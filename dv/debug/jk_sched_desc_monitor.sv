// =============================================================================
// jk_sched_desc_monitor.sv
// Wait causes of DESC heads before their take
// =============================================================================

// Taken in by adding this file to a test's file list. Every cycle in which a
// channel's head slot holds a checked DESC head that is not taken is counted
// once, against the first unmet condition of admission in the order below.
module jk_sched_desc_monitor #(
    parameter NUM_CHANNELS = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    run,
    input wire [NUM_CHANNELS-1:0] channel_enable,
    input wire [NUM_CHANNELS-1:0] head_ready,
    input wire [NUM_CHANNELS-1:0] head_error,
    input wire [NUM_CHANNELS-1:0] credit_ok,
    input wire [NUM_CHANNELS-1:0] channel_full,
    input wire [NUM_CHANNELS-1:0] channel_ready,
    input wire [NUM_CHANNELS-1:0] selectable,
    input wire [NUM_CHANNELS-1:0] eligible,
    input wire [NUM_CHANNELS-1:0] candidate,
    input wire                    take,
    input wire [             3:0] take_channel
);

  localparam int Causes = 8;
  string cause_name[Causes] = '{
      "disabled",
      "ring check or ring full",
      "frames in flight",
      "frame slot",
      "reservation",
      "pointer",
      "not candidate",
      "pick or admission busy"
  };

  longint waited[NUM_CHANNELS][Causes];
  longint takes[NUM_CHANNELS];
  longint run_length[NUM_CHANNELS];
  longint longest[NUM_CHANNELS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int cause;
        if (take && int'(take_channel) == c && head_error[c]) begin
          takes[c]++;
          if (run_length[c] > longest[c]) longest[c] = run_length[c];
          run_length[c] = 0;
          continue;
        end
        if (!(head_ready[c] && head_error[c])) continue;
        run_length[c]++;
        if (!run || !channel_enable[c]) cause = 0;
        else if (!credit_ok[c]) cause = 1;
        else if (channel_full[c]) cause = 2;
        else if (!channel_ready[c]) cause = 3;
        else if (!selectable[c]) cause = 4;
        else if (!eligible[c]) cause = 5;
        else if (!candidate[c]) cause = 6;
        else cause = 7;
        waited[c][cause]++;
      end
    end
  end

  final begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      string line;
      if (takes[c] == 0) continue;
      line = $sformatf("desc monitor: channel %0d takes %0d longest wait %0d cycles;", c, takes[c],
                       longest[c]);
      for (int k = 0; k < Causes; k++) begin
        line = {line, $sformatf(" %s %0d,", cause_name[k], waited[c][k])};
      end
      $display("%s", line);
    end
  end

endmodule

bind jk_sched_admit jk_sched_desc_monitor #(
    .NUM_CHANNELS(NUM_CHANNELS)
) desc_monitor (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .channel_enable(channel_enable),
    .head_ready    (head_ready),
    .head_error    (head_error),
    .credit_ok     (credit_ok),
    .channel_full  (channel_full),
    .channel_ready (channel_ready),
    .selectable    (selectable),
    .eligible      (eligible),
    .candidate     (candidate),
    .take          (slot_allocate && slot_allocate_desc),
    .take_channel  (slot_allocate_channel)
);

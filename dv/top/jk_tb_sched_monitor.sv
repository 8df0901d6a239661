// =============================================================================
// jk_tb_sched_monitor.sv
// Gang, retire and service records at the scheduler ports
// =============================================================================

`include "jk_defs.vh"

module jk_tb_sched_monitor #(
    parameter int NUM_ENGINES  = 8,
    parameter int NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Engine start and ownership
    input wire [              NUM_ENGINES-1:0] start_valid,
    input wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] start_channel,
    input wire [            NUM_ENGINES*2-1:0] start_slices_log2,
    input wire [ NUM_ENGINES*`JK_ENGINE_W-1:0] start_gang_base,
    input wire [              NUM_ENGINES-1:0] engine_busy,

    // Regions of a starting gang
    input wire [              NUM_ENGINES-1:0] region_valid,
    input wire [NUM_ENGINES*`JK_CHANNEL_W-1:0] region_channel,
    input wire [           NUM_ENGINES*32-1:0] region_offset,

    // Engine status
    input wire [NUM_ENGINES-1:0] header_error,
    input wire [NUM_ENGINES-1:0] error_valid,
    input wire [NUM_ENGINES-1:0] slice_done,
    input wire [NUM_ENGINES-1:0] lane_done,
    input wire [NUM_ENGINES-1:0] lane_failed,

    // Completion entries and their answers
    input wire                     completion_valid,
    input wire                     completion_ready,
    input wire [`JK_CHANNEL_W-1:0] completion_channel,
    input wire [             31:0] completion_offset,
    input wire                     completion_done,
    input wire                     completion_failed,

    // DESC frames taken from their heads with their entries reserved
    input wire                     take_valid,
    input wire [`JK_CHANNEL_W-1:0] take_channel,
    input wire [             31:0] take_offset,

    // Retire and visibility events
    input wire                     retire_valid,
    input wire [`JK_CHANNEL_W-1:0] retire_channel,
    input wire                     visible_valid,
    input wire [`JK_CHANNEL_W-1:0] visible_channel,

    // Descriptor reads and their data
    input wire                       read_valid,
    input wire                       read_ready,
    input wire [  `JK_CHANNEL_W-1:0] read_channel,
    input wire                       return_valid,
    input wire [`JK_READ_KIND_W-1:0] return_kind,
    input wire [`JK_AXI_DATA_W-1:0] return_data,
    input wire                       return_poison,

    // Head frame and head-of-line reservation
    input wire                     head_valid,
    input wire [`JK_CHANNEL_W-1:0] head_channel,
    input wire [              1:0] head_slices_log2,
    input wire                     reserve_valid,
    input wire [`JK_CHANNEL_W-1:0] reserve_channel,
    input wire [  NUM_ENGINES-1:0] reserve_engines,

    // DESC frames taken from the head with their entry reserved
    input wire                     desc_take_valid,
    input wire [`JK_CHANNEL_W-1:0] desc_take_channel,

    // Steady-state interval, seen by the engine monitors one cycle later
    output reg steady
);

  localparam int CHANNEL_W = `JK_CHANNEL_W;
  localparam int ENGINE_W = `JK_ENGINE_W;

  typedef struct {
    int     channel;
    int     base;
    int     size;
    longint start;
    longint offset;
    bit     offset_known;
    longint first_flag;
    longint final_stop;
    longint lanes_done;
    longint free;
    int     engines_free;
    int     stopped;
    int     lanes;
    longint engine_cycles;
    longint head;
  } gang_t;

  typedef struct {
    int     channel;
    longint offset;
    longint cycle;
    longint handed;
    bit     failed;
  } answer_t;

  // Cycles [from, to) in which a reservation of one holder kept the same
  // number of engines idle
  typedef struct {
    int     channel;
    int     engines;
    longint from;
    longint to;
  } reserved_run_t;

  typedef struct {
    longint cycle;
    int     channel;
    logic [31:0] tag;
    bit     poison;
  } fetch_t;

  typedef struct {
    longint cycle;
    int     channel;
    longint offset;
  } take_t;

  // ===========================================================================
  // Records
  // ===========================================================================
  longint cycle;
  gang_t gangs[$];
  answer_t answers[$];
  fetch_t fetches[$];
  take_t takes[$];
  reserved_run_t reserved_runs[$];
  longint channel_reserved_idle[NUM_CHANNELS];

  // The reservation of the previous cycle, and the first run charged since
  // the reservation was made, so that a takeover can move its charge
  bit last_reserve_valid;
  int last_reserve_channel;
  logic [NUM_ENGINES-1:0] last_reserve_engines;
  int reservation_first_run;
  longint reserved_idle_total;
  int pending_channel[$];
  longint pending_offset[$];
  longint pending_cycle[$];
  int read_channels[$];

  int engine_gang[NUM_ENGINES];
  bit engine_active[NUM_ENGINES];
  bit engine_stopped[NUM_ENGINES];
  bit engine_lane[NUM_ENGINES];
  bit engine_was_busy[NUM_ENGINES];
  longint engine_rise[NUM_ENGINES];
  longint region_pending[NUM_ENGINES];
  bit region_pending_valid[NUM_ENGINES];

  longint channel_cycles[NUM_CHANNELS];
  int channel_starts[NUM_CHANNELS];
  int channel_reads[NUM_CHANNELS];
  int channel_returns[NUM_CHANNELS];
  longint desc_takes[NUM_CHANNELS][$];
  int channel_engine_starts[NUM_CHANNELS];
  int channel_released[NUM_CHANNELS];
  int channel_in_flight[NUM_CHANNELS];
  // Set by the testbench at time 0, so they take no initial block
  int channel_frames_expected[NUM_CHANNELS] = '{default: 0};
  int starts_limit = 0;
  longint channel_last_start[NUM_CHANNELS];
  int block_in_flight;
  int protocol_errors;
  int channel_weight[NUM_CHANNELS] = '{default: 1};

  // First cycle the widest head of each channel was seen, until it starts.
  // A started head is ignored until the scheduler stops showing it. The
  // testbench may follow the heads of a narrower gang instead.
  longint widest_head[NUM_CHANNELS];
  int head_slices = 0;
  bit head_started[NUM_CHANNELS];

  longint all_busy_cycle;
  longint dry_cycle;
  int dry_channel;
  longint last_start_cycle;
  int total_starts;
  longint steady_cycles;
  longint engine_busy_steady[NUM_ENGINES];

  // Largest gang of the build
  function automatic int largest_gang();
    int gang = 1;
    while (gang * 2 <= NUM_ENGINES) gang = gang * 2;
    return gang;
  endfunction

  // Gang size whose heads are followed, the largest unless the testbench
  // names another
  function automatic int followed_slices();
    return head_slices > 0 ? head_slices : largest_gang();
  endfunction

  function automatic void clear();
    gangs.delete();
    answers.delete();
    fetches.delete();
    takes.delete();
    reserved_runs.delete();
    reserved_idle_total = 0;
    last_reserve_valid = 1'b0;
    last_reserve_channel = -1;
    last_reserve_engines = '0;
    reservation_first_run = 0;
    pending_channel.delete();
    pending_offset.delete();
    pending_cycle.delete();
    read_channels.delete();
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_gang[e] = -1;
      engine_active[e] = 1'b0;
      engine_stopped[e] = 1'b0;
      engine_lane[e] = 1'b0;
      engine_was_busy[e] = 1'b0;
      engine_rise[e] = -1;
      region_pending[e] = 0;
      region_pending_valid[e] = 1'b0;
      engine_busy_steady[e] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      channel_cycles[c] = 0;
      channel_reserved_idle[c] = 0;
      channel_starts[c] = 0;
      channel_reads[c] = 0;
      channel_returns[c] = 0;
      desc_takes[c].delete();
      channel_engine_starts[c] = 0;
      channel_released[c] = 0;
      channel_in_flight[c] = 0;
      channel_last_start[c] = -1;
    end
    block_in_flight = 0;
    protocol_errors = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      widest_head[c]  = -1;
      head_started[c] = 1'b0;
    end
    all_busy_cycle = -1;
    dry_cycle = -1;
    dry_channel = -1;
    last_start_cycle = -1;
    total_starts = 0;
    steady_cycles = 0;
  endfunction

  // Frames that start gangs, per channel, so that the first channel to run
  // dry can be seen at the release of its last frame; 0 leaves a channel out
  function automatic void expect_frames(int channel, int count, int weight);
    channel_frames_expected[channel] = count;
    channel_weight[channel] = weight;
  endfunction

  // Gangs that start in the run: every frame that runs on one, or fewer when
  // the testbench stops admission after starts_limit of them
  function automatic int starts_expected();
    int total = 0;
    if (starts_limit > 0) return starts_limit;
    for (int c = 0; c < NUM_CHANNELS; c++) total += channel_frames_expected[c];
    return total;
  endfunction

  initial begin
    clear();
    cycle  = 0;
    steady = 1'b0;
  end

  // ===========================================================================
  // Per cycle
  // ===========================================================================
  task automatic on_clock();
    if (!rst_n) begin
      clear();
      steady <= 1'b0;
    end else begin
      cycle++;

      if (steady) begin
        steady_cycles++;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (engine_busy[e]) engine_busy_steady[e]++;
        end
      end

      // Frees: the owner bit falls
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (engine_active[e] && engine_was_busy[e] && !engine_busy[e]) begin
          int g = engine_gang[e];
          engine_active[e] = 1'b0;
          gangs[g].engines_free++;
          if (gangs[g].engines_free == gangs[g].size) begin
            int channel = gangs[g].channel;
            gangs[g].free = cycle;
            channel_released[channel]++;
            if (channel_frames_expected[channel] > 0 && dry_cycle < 0 && all_busy_cycle >= 0 &&
                channel_released[channel] == channel_frames_expected[channel]) begin
              dry_cycle   = cycle;
              dry_channel = channel;
            end
          end
        end
        if (!engine_was_busy[e] && engine_busy[e]) engine_rise[e] = cycle;
        engine_was_busy[e] = engine_busy[e];
      end

      // Engine-cycles of the cycle, engines still owned
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (engine_active[e]) begin
          channel_cycles[gangs[engine_gang[e]].channel]++;
          gangs[engine_gang[e]].engine_cycles++;
        end
      end

      // Regions
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (region_valid[e]) begin
          int g = engine_gang[e];
          longint offset = longint'(region_offset[32*e+:32]);
          if (g >= 0 && engine_active[e] && gangs[g].base == e && !gangs[g].offset_known) begin
            gangs[g].offset = offset;
            gangs[g].offset_known = 1'b1;
          end else begin
            region_pending[e] = offset;
            region_pending_valid[e] = 1'b1;
          end
        end
      end

      // Starts
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (start_valid[e]) begin
          int base = int'(start_gang_base[ENGINE_W*e+:ENGINE_W]);
          int size = 1 << start_slices_log2[2*e+:2];
          int channel = int'(start_channel[CHANNEL_W*e+:CHANNEL_W]);
          int g = engine_gang[base];
          if (engine_active[e]) begin
            $error("monitor: engine %0d started while its gang is still held", e);
            protocol_errors++;
          end
          if (e < base || e >= base + size) begin
            $error("monitor: engine %0d started in the gang of %0d engines at %0d", e, size, base);
            protocol_errors++;
          end
          if (g < 0 || gangs[g].start != cycle || gangs[g].base != base) begin
            gang_t gang;
            gang.channel = channel;
            gang.base = base;
            gang.size = size;
            gang.start = cycle;
            gang.offset = 0;
            gang.offset_known = 1'b0;
            gang.first_flag = -1;
            gang.final_stop = -1;
            gang.lanes_done = -1;
            gang.free = -1;
            gang.engines_free = 0;
            gang.stopped = 0;
            gang.lanes = 0;
            gang.engine_cycles = 0;
            gang.head = size == followed_slices() ? widest_head[channel] : -1;
            if (size == followed_slices()) begin
              widest_head[channel]  = -1;
              head_started[channel] = 1'b1;
            end
            if (region_pending_valid[base]) begin
              gang.offset = region_pending[base];
              gang.offset_known = 1'b1;
              region_pending_valid[base] = 1'b0;
            end
            gangs.push_back(gang);
            g = gangs.size() - 1;
            channel_starts[channel]++;
            total_starts++;
            channel_last_start[channel] = cycle;
            channel_in_flight[channel]++;
            block_in_flight++;
          end
          engine_gang[e] = g;
          engine_active[e] = 1'b1;
          engine_stopped[e] = 1'b0;
          engine_lane[e] = 1'b0;
          channel_engine_starts[channel]++;
          // The start cycle is charged, and so is every cycle the owner bit
          // was already set for this gang
          channel_cycles[channel]++;
          gangs[g].engine_cycles++;
          if (engine_busy[e] && engine_rise[e] >= 0 && engine_rise[e] < cycle) begin
            channel_cycles[channel] += cycle - engine_rise[e];
            gangs[g].engine_cycles += cycle - engine_rise[e];
          end
        end
      end

      // Error flags, slice ends and lane ends of running gangs
      for (int e = 0; e < NUM_ENGINES; e++) begin
        int g = engine_gang[e];
        if (g < 0 || !engine_active[e] || gangs[g].start == cycle) continue;
        if ((error_valid[e] || header_error[e] || (lane_done[e] && lane_failed[e])) &&
            gangs[g].first_flag < 0) begin
          gangs[g].first_flag = cycle;
        end
        if (slice_done[e] && !engine_stopped[e]) begin
          engine_stopped[e] = 1'b1;
          gangs[g].stopped++;
          if (gangs[g].stopped == gangs[g].size) gangs[g].final_stop = cycle;
        end
        if (lane_done[e] && !engine_lane[e]) begin
          engine_lane[e] = 1'b1;
          gangs[g].lanes++;
          if (gangs[g].lanes == gangs[g].size) gangs[g].lanes_done = cycle;
        end
      end

      // Completion answers come in order of hand-over
      if (completion_done) begin
        if (pending_offset.size() == 0) begin
          $error("monitor: completion answer with no entry handed over");
          protocol_errors++;
        end else begin
          answer_t answer;
          answer.channel = pending_channel.pop_front();
          answer.offset = pending_offset.pop_front();
          answer.handed = pending_cycle.pop_front();
          answer.cycle = cycle;
          answer.failed = completion_failed;
          answers.push_back(answer);
        end
      end
      if (take_valid) begin
        take_t take;
        take.cycle = cycle;
        take.channel = int'(take_channel);
        take.offset = longint'(take_offset);
        takes.push_back(take);
      end
      if (completion_valid && completion_ready) begin
        pending_channel.push_back(int'(completion_channel));
        pending_offset.push_back(longint'(completion_offset));
        pending_cycle.push_back(cycle);
      end

      // Visibility frees the frame slots
      if (visible_valid) begin
        if (channel_in_flight[visible_channel] > 0) channel_in_flight[visible_channel]--;
        if (block_in_flight > 0) block_in_flight--;
      end

      // Descriptor reads return in the order they were issued
      if (return_valid && return_kind == `JK_READ_DESCRIPTOR) begin
        fetch_t fetch;
        fetch.cycle = cycle;
        fetch.channel = read_channels.size() > 0 ? read_channels.pop_front() : -1;
        fetch.tag = return_data[32*5+:32];
        fetch.poison = return_poison;
        fetches.push_back(fetch);
        if (fetch.channel >= 0) channel_returns[fetch.channel]++;
      end
      if (read_valid && read_ready) begin
        read_channels.push_back(int'(read_channel));
        channel_reads[read_channel]++;
      end

      if (desc_take_valid) desc_takes[desc_take_channel].push_back(cycle);

      reservation();

      // Steady state: all engines owned, until the last gang of the run starts
      if (all_busy_cycle < 0 && &engine_busy) all_busy_cycle = cycle;
      if (all_busy_cycle >= 0 && last_start_cycle < 0 && total_starts == starts_expected()) begin
        last_start_cycle = cycle;
      end
      steady <= all_busy_cycle >= 0 && last_start_cycle < 0;
    end
  endtask

  always @(posedge clk) on_clock();

  // ===========================================================================
  // Head and reservation
  // ===========================================================================
  // The widest head is taken from the first cycle the scheduler shows it.
  // Reserved engines that no gang owns are charged to the holder, as runs of
  // cycles with the same holder and count. An engine in its start cycle is
  // charged to its gang, not to the reservation. When a wider head takes the
  // reservation over and its block holds the old one, every run charged since
  // the reservation was made moves to the taker, as the scheduler moves that
  // charge. A taker whose block shares no engine with the old one leaves the
  // old holder its charge.
  function automatic void reservation();
    int idle = 0;
    int holder = int'(reserve_channel);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!head_valid || int'(head_channel) != c) head_started[c] = 1'b0;
    end
    if (head_valid && (1 << head_slices_log2) == followed_slices() && !head_started[head_channel] &&
        widest_head[head_channel] < 0) begin
      widest_head[head_channel] = cycle;
    end
    if (reserve_valid && !last_reserve_valid) begin
      reservation_first_run = reserved_runs.size();
    end else if (reserve_valid && holder != last_reserve_channel) begin
      if ((reserve_engines & last_reserve_engines) == last_reserve_engines) begin
        for (int r = reservation_first_run; r < reserved_runs.size(); r++) begin
          longint charge = longint'(reserved_runs[r].engines) *
              (reserved_runs[r].to - reserved_runs[r].from);
          channel_reserved_idle[reserved_runs[r].channel] -= charge;
          channel_reserved_idle[holder] += charge;
          reserved_runs[r].channel = holder;
        end
      end else begin
        reservation_first_run = reserved_runs.size();
      end
    end
    last_reserve_valid = reserve_valid;
    last_reserve_channel = holder;
    last_reserve_engines = reserve_engines;
    if (!reserve_valid) return;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (reserve_engines[e] && !engine_busy[e] && !engine_active[e] && !start_valid[e]) idle++;
    end
    if (idle == 0) return;
    channel_reserved_idle[holder] += idle;
    reserved_idle_total += idle;
    if (reserved_runs.size() > reservation_first_run && reserved_runs[$].channel == holder &&
        reserved_runs[$].engines == idle && reserved_runs[$].to == cycle) begin
      reserved_runs[$].to = cycle + 1;
    end else begin
      reserved_run_t run;
      run.channel = holder;
      run.engines = idle;
      run.from = cycle;
      run.to = cycle + 1;
      reserved_runs.push_back(run);
    end
  endfunction

  // ===========================================================================
  // Queries
  // ===========================================================================
  // The gang of a frame by its channel and entry ring index; -1 if none
  function automatic int gang_of(int channel, longint entry_index);
    longint region = (entry_index + 64) & 64'hFFFF_FFFF;
    for (int g = 0; g < gangs.size(); g++) begin
      if (gangs[g].channel == channel && gangs[g].offset_known &&
          (gangs[g].offset & 64'hFFFF_FFFF) == region) begin
        return g;
      end
    end
    return -1;
  endfunction

  // Cycle of the last answer for an entry; -1 if never answered
  function automatic longint answer_of(int channel, longint entry_index, output bit failed);
    longint last = -1;
    failed = 1'b0;
    foreach (answers[k]) begin
      if (answers[k].channel == channel &&
          (answers[k].offset & 64'hFFFF_FFFF) == (entry_index & 64'hFFFF_FFFF)) begin
        last   = answers[k].cycle;
        failed = answers[k].failed;
      end
    end
    return last;
  endfunction

  // Cycle of the last answer for an entry handed over before a cycle (no
  // limit when it is negative); -1 if none
  function automatic longint answer_before(int channel, longint entry_index, longint limit,
                                           output bit failed);
    longint last = -1;
    failed = 1'b0;
    foreach (answers[k]) begin
      if (answers[k].channel == channel && (limit < 0 || answers[k].handed < limit) &&
          (answers[k].offset & 64'hFFFF_FFFF) == (entry_index & 64'hFFFF_FFFF)) begin
        last   = answers[k].cycle;
        failed = answers[k].failed;
      end
    end
    return last;
  endfunction

  // Cycle the entry was first handed to the record writer; -1 if never
  function automatic longint handed_of(int channel, longint entry_index);
    foreach (answers[k]) begin
      if (answers[k].channel == channel &&
          (answers[k].offset & 64'hFFFF_FFFF) == (entry_index & 64'hFFFF_FFFF)) begin
        return answers[k].handed;
      end
    end
    return -1;
  endfunction

  // Take of a DESC frame by its channel and entry ring index; -1 if never
  function automatic longint take_of(int channel, longint entry_index);
    foreach (takes[k]) begin
      if (takes[k].channel == channel &&
          (takes[k].offset & 64'hFFFF_FFFF) == (entry_index & 64'hFFFF_FFFF)) begin
        return takes[k].cycle;
      end
    end
    return -1;
  endfunction

  // First return of a descriptor by its tag; -1 if never seen
  function automatic longint fetch_of(logic [31:0] tag, output int channel);
    channel = -1;
    foreach (fetches[k]) begin
      if (!fetches[k].poison && fetches[k].tag == tag) begin
        channel = fetches[k].channel;
        return fetches[k].cycle;
      end
    end
    return -1;
  endfunction

  // Engine-cycles a reservation held idle, charged to its holder, inside
  // [from, to); -1 for every channel
  function automatic longint reserved_between(int channel, longint from, longint to);
    longint total = 0;
    foreach (reserved_runs[r]) begin
      longint first;
      longint last;
      if (channel >= 0 && reserved_runs[r].channel != channel) continue;
      first = reserved_runs[r].from > from ? reserved_runs[r].from : from;
      last  = reserved_runs[r].to < to ? reserved_runs[r].to : to;
      if (last > first) total += longint'(reserved_runs[r].engines) * (last - first);
    end
    return total;
  endfunction

  // The fairness charge: running gangs and reserved idle engines
  function automatic longint charged_between(int channel, longint from, longint to);
    return cycles_between(channel, from, to) + reserved_between(channel, from, to);
  endfunction

  // Engine-cycles of a channel inside [from, to), counted per gang
  function automatic longint cycles_between(int channel, longint from, longint to);
    longint total = 0;
    foreach (gangs[g]) begin
      longint first;
      longint last;
      if (channel >= 0 && gangs[g].channel != channel) continue;
      first = gangs[g].start > from ? gangs[g].start : from;
      last  = gangs[g].free < 0 ? cycle : gangs[g].free;
      last  = last < to ? last : to;
      if (last > first) total += longint'(gangs[g].size) * (last - first);
    end
    return total;
  endfunction

endmodule

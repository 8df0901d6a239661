// =============================================================================
// jk_tb_preempt_checks.svh
// Save areas, suspension counts and mode changes
// =============================================================================

  localparam int CH_CONTROL_PAGE = int'(`JK_CH_CONTROL);
  localparam int CH_SAVE_BASE = int'(`JK_CH_SAVE_BASE);
  localparam int CH_SUSPENDS = int'(`JK_CH_SUSPENDS);
  localparam int REG_RUN_CONTROL = int'(`JK_REG_CONTROL);
  localparam logic [31:0] CONTROL_ENABLE = 32'h1;
  localparam logic [31:0] CONTROL_PREEMPT = 32'h1 << `JK_CONTROL_PREEMPT;
  localparam logic [31:0] STATUS_BUSY_BIT = 32'h2;
  localparam logic [31:0] STATUS_IDLE_BIT = 32'h4;
  localparam longint SAVE_GRANULE_BYTES = 4096;
  localparam int SAVE_CONTEXT_BYTES = `JK_SAVE_CONTEXT_BYTES;
  localparam int SAVE_STATE_OFFSET = `JK_SAVE_STATE_OFFSET;
  localparam int SAVE_STATE_BYTES = `JK_SAVE_STATE_BYTES;
  localparam int SAVE_LINE_OFFSET = `JK_SAVE_LINE_OFFSET;
  localparam int GROUP_KEYS = 256;

  // Mode changes while a frame is suspended
  localparam int SCENARIO_DISABLE = 1;
  localparam int SCENARIO_RUN = 2;

  // ===========================================================================
  // Expectations
  // ===========================================================================
  // save.hex holds {frame[95:80], group[79:64], offset[63:32], word[31:0]}:
  // every 32-bit word that a suspension of the frame at the end of that row
  // group writes, by byte offset from the area, from the reference model.
  // preempt.hex holds {frame[47:32], least[31:16], last_group[15:0]} for every
  // frame of a channel with PREEMPT set that has a usable boundary.
  logic   [ 95:0] save_lines           [int];
  logic   [ 47:0] preempt_lines        [int];
  logic   [ 31:0] save_expected        [int] [int];
  int             frame_last_group     [int];
  int             frame_least          [int];
  int             frame_suspensions    [int];
  int             frame_group_seen     [int];
  bit             frame_consumed       [int];
  int             channel_area         [int];
  int             channel_suspensions  [int];
  bit             preempt_channel      [int];

  // Uninterrupted expectations, for a case whose expected result needs a
  // save-area fault at a suspension
  logic   [255:0] alternate_frames     [int];
  logic   [511:0] alternate_entries    [int];
  logic   [ 63:0] alternate_records    [int];
  logic   [103:0] alternate_words      [int];
  logic   [ 47:0] alternate_registers  [int];
  bit             alternate_loaded = 1'b0;
  bit             alternate_used = 1'b0;

  // Suspensions seen, each with the engine of every slice at the save
  typedef struct {
    int     frame;
    int     channel;
    longint cycle;
    int     engines[8];
  } suspension_t;
  suspension_t suspensions_seen[$];

  bit run_cleared_caught = 1'b0;
  bit disable_caught = 1'b0;

  function automatic int slices_of(int frame);
    return 1 << int'((frame_word(frame, 6) >> 24) & 32'h3);
  endfunction

  function automatic int key_of(int frame, int group);
    return frame * GROUP_KEYS + group;
  endfunction

  // Save areas of the channels whose PREEMPT the set-up writes leave set, and
  // the expectations of a preemption case
  function automatic void preempt_load();
    longint save_base[int];
    logic [31:0] control[int];
    u_memory.save_base.delete();
    u_memory.save_channel.delete();
    u_memory.clear_save_traffic();
    save_lines.delete();
    preempt_lines.delete();
    save_expected.delete();
    frame_last_group.delete();
    frame_least.delete();
    frame_suspensions.delete();
    frame_group_seen.delete();
    frame_consumed.delete();
    channel_area.delete();
    channel_suspensions.delete();
    preempt_channel.delete();
    suspensions_seen.delete();
    foreach (register_writes[k]) begin
      int offset = int'(register_writes[k][47:32]);
      if (offset >= PAGE_BASE) begin
        int channel = (offset - PAGE_BASE) / PAGE_BYTES;
        case ((offset - PAGE_BASE) % PAGE_BYTES)
          CH_SAVE_BASE: save_base[channel] = longint'(register_writes[k][27:0]) * SAVE_GRANULE_BYTES;
          CH_CONTROL_PAGE: control[channel] = register_writes[k][31:0];
          default: ;
        endcase
      end
    end
    for (int c = 0; c < channel_count; c++) begin
      channel_area[c] = -1;
      channel_suspensions[c] = 0;
      preempt_channel[c] = control.exists(c) && (control[c] & CONTROL_PREEMPT) != 0;
      if (preempt_channel[c] && save_base.exists(c)) begin
        channel_area[c] = u_memory.save_base.size();
        u_memory.add_save_area(c, save_base[c]);
      end
    end
    u_memory.log_writes = get("moved_least") != 0;

    if (get("preempt_checks") != 0) begin
      $readmemh({case_prefix, "save.hex"}, save_lines);
      $readmemh({case_prefix, "preempt.hex"}, preempt_lines);
      expect_count("save.hex", save_lines.num(), int'(get("save_words")));
      expect_count("preempt.hex", preempt_lines.num(), int'(get("preempt_frames")));
      foreach (save_lines[k]) begin
        int frame = int'(save_lines[k][95:80]);
        int group = int'(save_lines[k][79:64]);
        save_expected[key_of(frame, group)][int'(save_lines[k][63:32])] = save_lines[k][31:0];
      end
      foreach (preempt_lines[k]) begin
        int frame = int'(preempt_lines[k][47:32]);
        frame_least[frame] = int'(preempt_lines[k][31:16]);
        frame_last_group[frame] = int'(preempt_lines[k][15:0]);
        frame_suspensions[frame] = 0;
        frame_group_seen[frame] = -1;
      end
    end

    alternate_loaded = 1'b0;
    alternate_used = 1'b0;
    if (get("alternate_case") != 0) begin
      $readmemh({case_prefix, "alternate_frames.hex"}, alternate_frames);
      $readmemh({case_prefix, "alternate_entries.hex"}, alternate_entries);
      $readmemh({case_prefix, "alternate_records.hex"}, alternate_records);
      $readmemh({case_prefix, "alternate_expected.hex"}, alternate_words);
      $readmemh({case_prefix, "alternate_registers_expected.hex"}, alternate_registers);
      expect_count("alternate_frames.hex", alternate_frames.num(), frame_total);
      expect_count("alternate_entries.hex", alternate_entries.num(), frame_total);
      alternate_loaded = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Save-area check at each resume
  // ===========================================================================
  // A suspension is taken at the first read of its channel's save area after
  // the save, which is the first read of the resume. The area is then final,
  // because the gang was freed only after every save write had its response,
  // and no save can begin before the frame has run one more row group. The
  // row group is taken from word 1 of slice 0's state block, and the area
  // must equal the model's save of a frame of the channel still in flight at
  // that group exactly: every word of the blocks written, each byte written
  // since the last resume, nothing else written, and each slice's blocks from
  // one engine, the line-buffer block from slice 0's.
  function automatic string save_difference(int area, int frame, int group,
                                            output int engines[8]);
    longint base = u_memory.save_base[area];
    int key = key_of(frame, group);
    int writer[int];
    foreach (engines[s]) engines[s] = -1;
    foreach (save_expected[key][offset]) begin
      logic [31:0] seen;
      int block;
      if (offset < SAVE_STATE_OFFSET) block = offset / SAVE_CONTEXT_BYTES;
      else if (offset < SAVE_LINE_OFFSET) block = (offset - SAVE_STATE_OFFSET) / SAVE_STATE_BYTES;
      else block = 0;
      for (int b = 0; b < 4; b++) begin
        longint address = base + longint'(offset) + longint'(b);
        int id = u_memory.save_writer(area, address);
        if (id < 0) return $sformatf("byte %04h of the area was not written", offset + b);
        if (!writer.exists(block)) writer[block] = id;
        else if (writer[block] != id) begin
          return $sformatf("byte %04h written by engine %0d, the rest of slice %0d's blocks by engine %0d",
                           offset + b, id, block, writer[block]);
        end
        seen[8*b+:8] = u_memory.read_byte(address);
      end
      if (seen !== save_expected[key][offset]) begin
        return $sformatf("word at %04h expected %08h seen %08h", offset, save_expected[key][offset],
                         seen);
      end
    end
    u_memory.list_save_bytes(area);
    foreach (u_memory.save_byte_list[k]) begin
      int offset = int'(u_memory.save_byte_list[k] - base);
      if (!save_expected[key].exists(offset & ~3)) begin
        return $sformatf("byte %04h written outside the blocks of the save", offset);
      end
    end
    foreach (writer[s]) if (s < 8) engines[s] = writer[s];
    return "";
  endfunction

  function automatic void check_resume(int area);
    int channel = u_memory.save_channel[area];
    longint base = u_memory.save_base[area];
    logic [63:0] position = u_memory.read_word(base + longint'(SAVE_STATE_OFFSET));
    int group = int'(position[63:56]);
    string first_problem = "";
    int first_frame = -1;
    int engines[8];
    if (get("preempt_checks") == 0) begin
      report($sformatf("save area: channel %0d resumed at cycle %0d, and the case has no save expectations",
                       channel, cycle));
      return;
    end
    foreach (channel_frames[channel][k]) begin
      int f = channel_frames[channel][k];
      string problem;
      if (!frame_last_group.exists(f) || frame_consumed.exists(f)) continue;
      if (!save_expected.exists(key_of(f, group))) continue;
      problem = save_difference(area, f, group, engines);
      if (problem == "") begin
        suspension_t seen;
        if (group <= frame_group_seen[f]) begin
          report($sformatf("save area: channel %0d frame %0d saved at group %0d after group %0d",
                           channel, frame_word(f, 4), group, frame_group_seen[f]));
        end
        frame_group_seen[f] = group;
        frame_suspensions[f]++;
        channel_suspensions[channel]++;
        seen.frame = f;
        seen.channel = channel;
        seen.cycle = u_memory.cycle;
        seen.engines = engines;
        suspensions_seen.push_back(seen);
        $display("cycle %0d: channel %0d frame %0d resumed from its save at group %0d (suspension %0d of the frame)",
                 cycle, channel, frame_word(f, 4), group, frame_suspensions[f]);
        return;
      end
      if (first_frame < 0) begin
        first_frame = f;
        first_problem = problem;
      end
    end
    if (first_frame < 0) begin
      report($sformatf("save area: channel %0d resumed at cycle %0d from group %0d, which no frame in flight can be suspended at",
                       channel, cycle, group));
    end else begin
      report($sformatf("save area: channel %0d frame %0d resumed at cycle %0d from group %0d: %s",
                       channel, frame_word(first_frame, 4), cycle, group, first_problem));
    end
  endfunction

  always @(posedge clk) begin
    while (u_memory.save_resumes.size() != 0) check_resume(u_memory.save_resumes.pop_front());
  end

  // ===========================================================================
  // Frames whose expected result needs a save-area fault
  // ===========================================================================
  // Such a frame retires with WRITE or RESTORE only once a save write or a
  // resume read of its channel has failed. Without that fault the frame runs
  // as if never suspended, so the uninterrupted expectations are taken from
  // then on, and the missing suspension is reported.
  function automatic void use_alternate();
    int counted = 0;
    frames = alternate_frames;
    entries = alternate_entries;
    records = alternate_records;
    expected_words = alternate_words;
    registers_expected = alternate_registers;
    for (int f = 0; f < frame_total; f++) begin
      record_start[f] = counted;
      if (frame_visible(f)) for (int s = 0; s < 8; s++) counted += int'(entry_word(f, 4 + s)) / 8;
    end
    if (counted != records.num()) begin
      $fatal(1, "alternate_entries.hex counts %0d records, alternate_records.hex holds %0d",
             counted, records.num());
    end
    alternate_used = 1'b1;
  endfunction

  function automatic void preempt_frame_visible(int channel, int f);
    frame_consumed[f] = 1'b1;
    if (alternate_loaded && !alternate_used && frames[f] !== alternate_frames[f]) begin
      int area = channel_area.exists(channel) ? channel_area[channel] : -1;
      bit fault = area >= 0 &&
          (u_memory.save_count(area, 2) != 0 || u_memory.save_count(area, 3) != 0);
      if (!fault) begin
        report($sformatf("suspensions: channel %0d frame %0d retired with no failed save write or resume read, which its expected status %0d needs; its uninterrupted result is checked",
                         channel, frame_word(f, 4), frame_word(f, 6) & 32'hF));
        use_alternate();
      end
    end
  endfunction

  // ===========================================================================
  // Mode changes while a frame is suspended
  // ===========================================================================
  function automatic bit channel_consumed(int channel);
    foreach (channel_frames[channel][k]) begin
      if (frame_visible(channel_frames[channel][k]) && !frame_consumed.exists(channel_frames[channel][k]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Waits for SUSPENDS of the channel to pass the count given; returns 0 when
  // the channel's frames are done first
  task automatic wait_suspension(int channel, longint count, int my_epoch, output bit found);
    logic [31:0] value;
    found = 1'b0;
    forever begin
      register_read(page(channel, CH_SUSPENDS), value);
      if (epoch != my_epoch) return;
      if (longint'(value) > count) begin
        found = 1'b1;
        return;
      end
      if (channel_consumed(channel)) return;
      repeat (int'(get("poll_interval"))) @(posedge clk);
      if (epoch != my_epoch) return;
    end
  endtask

  // ENABLE cleared once the channel's frame is suspended: the frame resumes
  // and retires, and the channel reports IDLE only after every frame of it
  // is visible. The channel is enabled again at IDLE.
  task automatic disable_while_suspended(int channel, int my_epoch);
    logic [31:0] status;
    logic [31:0] producer;
    bit found;
    bit given;
    logic [31:0] final_producer;
    final_producer = expected_register(page(channel, CH_OUT_PRODUCER), given);
    wait_suspension(channel, 0, my_epoch, found);
    if (!found || epoch != my_epoch) return;
    $display("cycle %0d: channel %0d disabled with its frame suspended", cycle, channel);
    register_write(page(channel, CH_CONTROL_PAGE), CONTROL_PREEMPT);
    disable_caught = 1'b1;
    forever begin
      register_read(page(channel, CH_STATUS), status);
      if (epoch != my_epoch) return;
      if ((status & STATUS_IDLE_BIT) != 0) break;
      repeat (int'(get("poll_interval"))) @(posedge clk);
      if (epoch != my_epoch) return;
    end
    register_read(page(channel, CH_OUT_PRODUCER), producer);
    if (!given || producer !== final_producer) begin
      report($sformatf("disable: channel %0d reported IDLE at cycle %0d with OUT_PRODUCER %08h, before its last frame at %08h was visible",
                       channel, cycle, producer, final_producer));
    end
    $display("cycle %0d: channel %0d idle, enabled again", cycle, channel);
    register_write(page(channel, CH_CONTROL_PAGE), CONTROL_ENABLE | CONTROL_PREEMPT);
  endtask

  // RUN cleared once a frame of the channel is suspended: no resume while RUN
  // is 0, and the channel stays busy. A resume that had begun before the
  // write shows within the settle time, and the next suspension is taken.
  task automatic run_cleared_while_suspended(int channel, int my_epoch);
    int area = channel_area[channel];
    longint count = 0;
    longint settle = get("run_settle_cycles");
    longint hold = get("run_hold_cycles");
    forever begin
      bit found;
      longint resumes;
      logic [31:0] status;
      logic [31:0] value;
      wait_suspension(channel, count, my_epoch, found);
      if (!found || epoch != my_epoch) return;
      register_read(page(channel, CH_SUSPENDS), value);
      count = longint'(value);
      resumes = u_memory.save_count(area, 0);
      register_write(REG_RUN_CONTROL, 32'h0);
      $display("cycle %0d: RUN cleared after suspension %0d of channel %0d", cycle, count, channel);
      repeat (int'(settle)) @(posedge clk);
      if (epoch != my_epoch) return;
      if (u_memory.save_count(area, 0) != resumes) begin
        $display("cycle %0d: the frame had resumed before RUN fell, RUN set again", cycle);
        register_write(REG_RUN_CONTROL, 32'h1);
        continue;
      end
      repeat (int'(hold - settle)) @(posedge clk);
      if (epoch != my_epoch) return;
      if (u_memory.save_count(area, 0) != resumes) begin
        report($sformatf("run cleared: channel %0d resumed its suspended frame while RUN was 0",
                         channel));
      end
      register_read(page(channel, CH_STATUS), status);
      if ((status & STATUS_BUSY_BIT) == 0) begin
        report($sformatf("run cleared: channel %0d STATUS %08h with a frame suspended, expected BUSY",
                         channel, status));
      end
      run_cleared_caught = 1'b1;
      $display("cycle %0d: RUN set again", cycle);
      register_write(REG_RUN_CONTROL, 32'h1);
      return;
    end
  endtask

  task automatic preempt_scenarios(int my_epoch);
    int channel = int'(get("scenario_channel"));
    case (int'(get("suspension_scenario")))
      SCENARIO_DISABLE: disable_while_suspended(channel, my_epoch);
      SCENARIO_RUN: run_cleared_while_suspended(channel, my_epoch);
      default: ;
    endcase
  endtask

  // ===========================================================================
  // End of test
  // ===========================================================================
  // First record write after a resume into a slice's region of the frame, by
  // the write log, or -1
  function automatic int engine_after(int f, int slice, longint after);
    int channel = frame_channel(f);
    longint ring = longint'(1) << out_log2[channel];
    longint reservation = longint'(frame_word(f, 2));
    longint start = longint'(regions[f][32*slice+:32]);
    longint finish = slice + 1 < slices_of(f) ? longint'(regions[f][32*(slice+1)+:32]) :
        reservation + longint'(frame_word(f, 3));
    longint size = (finish - start) & (ring - 1);
    foreach (u_memory.write_log[k]) begin
      longint index = u_memory.write_log[k].address - out_base[channel];
      if (u_memory.write_log[k].cycle <= after) continue;
      if (index < 0 || index >= ring) continue;
      if (((index - start) & (ring - 1)) < size) return u_memory.write_log[k].id;
    end
    return -1;
  endfunction

  task automatic preempt_final_checks();
    logic [31:0] value;
    int total = 0;
    int moved = 0;

    // SUSPENDS of every channel against the suspensions seen
    for (int c = 0; c < channel_count; c++) begin
      register_read(page(c, CH_SUSPENDS), value);
      if (longint'(value) != longint'(channel_suspensions[c])) begin
        report($sformatf("suspension count: channel %0d SUSPENDS reads %0d, %0d suspensions seen",
                         c, value, channel_suspensions[c]));
      end
      total += channel_suspensions[c];
      if (channel_area[c] >= 0 && u_memory.save_count(channel_area[c], 1) != 0) begin
        report($sformatf("save area: channel %0d's area was read %0d times with no save before",
                         c, u_memory.save_count(channel_area[c], 1)));
      end
    end
    $display("suspensions seen: %0d", total);

    // Suspensions the case needs, and the most it allows
    if (total < int'(get("suspensions_least"))) begin
      if (total == 0) report("suspensions: none seen");
      else report($sformatf("suspensions: %0d seen, expected at least %0d", total,
                            get("suspensions_least")));
    end
    if (get("suspensions_most") >= 0 && longint'(total) > get("suspensions_most")) begin
      report($sformatf("suspensions: %0d seen, expected at most %0d", total,
                       get("suspensions_most")));
    end
    foreach (frame_least[f]) begin
      if (frame_suspensions[f] < frame_least[f]) begin
        report($sformatf("suspensions: channel %0d frame %0d (%0d slices) suspended %0d times, expected at least %0d",
                         frame_channel(f), frame_word(f, 4), slices_of(f), frame_suspensions[f],
                         frame_least[f]));
      end
    end

    // Resumes on engines other than those of the save
    foreach (suspensions_seen[k]) begin
      bit differs = 1'b0;
      for (int s = 0; s < slices_of(suspensions_seen[k].frame); s++) begin
        int engine = engine_after(suspensions_seen[k].frame, s, suspensions_seen[k].cycle);
        if (engine >= 0 && engine != suspensions_seen[k].engines[s]) differs = 1'b1;
      end
      if (differs) moved++;
    end
    if (get("moved_least") != 0) $display("resumes on other engines: %0d", moved);
    if (longint'(moved) < get("moved_least")) begin
      report($sformatf("suspensions: %0d resumes on other engines than the save's, expected at least %0d",
                       moved, get("moved_least")));
    end

    // A channel whose deficit must stay above -T
    if (get("cycles_channel") >= 0) begin
      longint engine_cycles;
      read_counter(int'(get("cycles_channel")), CH_CYCLES_LO, engine_cycles);
      $display("channel %0d: %0d engine-cycles charged, limit %0d", get("cycles_channel"),
               engine_cycles, get("cycles_limit"));
      if (engine_cycles >= get("cycles_limit")) begin
        report($sformatf("deficit: channel %0d was charged %0d engine-cycles, not below %0d",
                         get("cycles_channel"), engine_cycles, get("cycles_limit")));
      end
    end

    case (int'(get("suspension_scenario")))
      SCENARIO_DISABLE:
      if (!disable_caught) report("suspensions: the channel was never disabled with a frame suspended");
      SCENARIO_RUN:
      if (!run_cleared_caught) report("suspensions: RUN was never cleared with a frame suspended");
      default: ;
    endcase
  endtask

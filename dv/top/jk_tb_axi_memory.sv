// =============================================================================
// jk_tb_axi_memory.sv
// AXI4 memory model with latency, backpressure and faults
// =============================================================================

`include "jk_defs.vh"

module jk_tb_axi_memory (
    input  wire                        clk,
    input  wire                        rst_n,
    // Read address
    input  wire                        s_axi_arvalid,
    output reg                         s_axi_arready,
    input  wire [    `JK_AXI_ID_W-1:0] s_axi_arid,
    input  wire [      `JK_ADDR_W-1:0] s_axi_araddr,
    input  wire [                 7:0] s_axi_arlen,
    // Read data
    output reg                         s_axi_rvalid,
    input  wire                        s_axi_rready,
    output reg  [    `JK_AXI_ID_W-1:0] s_axi_rid,
    output reg  [  `JK_AXI_DATA_W-1:0] s_axi_rdata,
    output reg  [                 1:0] s_axi_rresp,
    output reg                         s_axi_rlast,
    // Write address
    input  wire                        s_axi_awvalid,
    output reg                         s_axi_awready,
    input  wire [    `JK_AXI_ID_W-1:0] s_axi_awid,
    input  wire [      `JK_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                 7:0] s_axi_awlen,
    // Write data
    input  wire                        s_axi_wvalid,
    output reg                         s_axi_wready,
    input  wire [  `JK_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`JK_AXI_DATA_W/8-1:0] s_axi_wstrb,
    input  wire                        s_axi_wlast,
    // Write response
    output reg                         s_axi_bvalid,
    input  wire                        s_axi_bready,
    output reg  [    `JK_AXI_ID_W-1:0] s_axi_bid,
    output reg  [                 1:0] s_axi_bresp
);

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam [1:0] DECERR = 2'b11;
  localparam int BEAT_BYTES = `JK_BEAT_BYTES;
  localparam int BEAT_WORDS = BEAT_BYTES / 8;
  localparam int QUEUE_LIMIT = 64;
  localparam [31:0] ERROR_DATA = 32'hDEAD_BEEF;
  localparam longint SAVE_AREA_BYTES = `JK_SAVE_GRANULES * 4096;

  // ===========================================================================
  // Settings, written by the testbench before traffic
  // ===========================================================================
  int read_latency_min = 50;
  int read_latency_max = 400;
  int write_latency_min = 50;
  int write_latency_max = 400;
  int fixed_latency = 0;
  int backpressure = 0;
  int write_backpressure = 0;
  longint hold_address = 0;
  longint hold_bytes = 0;
  int hold_cycles = 0;
  longint stop_at = 0;
  longint stop_cycles = 0;
  int write_error_id = -1;
  int write_error_index = 0;
  // One write in each run of write_error_period writes of AWIDs 0 to
  // write_error_last_id fails, at a drawn place in the run, with SLVERR or
  // DECERR drawn too; 0 for none. Runs carry on across resets.
  int write_error_period = 0;
  int write_error_last_id = 0;
  int write_error_left = 0;
  int write_error_place = 0;

  // Output rings, and the save areas of channels with PREEMPT set: the only
  // places a write may land
  longint ring_base[$];
  longint ring_bytes[$];
  longint save_base[$];
  int save_channel[$];

  // Save-area traffic. A save is the set of bytes written to an area since
  // its last resume, each with its AWID. The first read after a save is its
  // resume, queued for the testbench's check; later reads of the same resume
  // find the save already taken. A read with no save before it is stray.
  int save_written[int][longint];
  bit save_resumed[int];
  int save_resumes[$];
  longint save_resume_count[int];
  longint save_stray_reads[int];
  longint save_write_failures[int];
  longint save_read_faults[int];

  // Byte ranges that no read may touch, such as the context image of a frame
  // whose header fails
  longint unread_base[$];
  longint unread_bytes[$];

  // Record and completion writes, kept only when log_writes is set
  typedef struct {
    longint cycle;
    int     id;
    longint address;
    int     bytes;
  } write_log_t;
  bit log_writes = 1'b0;
  write_log_t write_log[$];

  // ===========================================================================
  // Contents
  // ===========================================================================
  // 64-bit words by byte address / 8; words never given read as zero
  logic [63:0] words[longint];
  // Read faults by beat address / 32: the status of the model (READ or WINDOW)
  int poison[longint];
  // Failing 64-byte lines by address / 64
  bit failing_lines[longint];

  // Statistics, cleared by reset like the rest of the model
  longint cycle;
  longint read_bursts;
  longint read_beats;
  longint write_bursts;
  longint write_beats;
  longint read_errors;
  longint write_errors;
  longint write_decerrs;
  longint held_reads;
  int errors;

  // ===========================================================================
  // Backdoor
  // ===========================================================================
  function automatic logic [63:0] read_word(longint address);
    longint index = address >>> 3;
    return words.exists(index) ? words[index] : 64'd0;
  endfunction

  function automatic void write_word(longint address, logic [63:0] value);
    words[address>>>3] = value;
  endfunction

  function automatic logic [7:0] read_byte(longint address);
    logic [63:0] word = read_word(address);
    return word[8*int'(address&7)+:8];
  endfunction

  // memory.hex of a case: 64-bit words indexed from base
  function automatic void load(string file, longint base);
    logic [63:0] image[longint];
    $readmemh(file, image);
    foreach (image[index]) words[(base>>>3)+index] = image[index];
  endfunction

  function automatic void add_poison(longint address, int status);
    poison[address>>>5] = status;
  endfunction

  function automatic void add_failing_line(longint address);
    failing_lines[address>>>6] = 1'b1;
  endfunction

  function automatic void add_ring(longint base, longint bytes);
    ring_base.push_back(base);
    ring_bytes.push_back(bytes);
  endfunction

  function automatic bit in_rings(longint address);
    foreach (ring_base[k]) begin
      if (address >= ring_base[k] && address < ring_base[k] + ring_bytes[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_unread(longint base, longint bytes);
    unread_base.push_back(base);
    unread_bytes.push_back(bytes);
  endfunction

  // First unread range that a burst touches, or -1
  function automatic int unread_range_of(longint address, longint bytes);
    foreach (unread_base[k]) begin
      if (address < unread_base[k] + unread_bytes[k] && address + bytes > unread_base[k]) return k;
    end
    return -1;
  endfunction

  function automatic void add_save_area(int channel, longint base);
    save_base.push_back(base);
    save_channel.push_back(channel);
  endfunction

  // Save area holding the address, or -1
  function automatic int save_area_of(longint address);
    foreach (save_base[k]) begin
      if (address >= save_base[k] && address < save_base[k] + SAVE_AREA_BYTES) return k;
    end
    return -1;
  endfunction

  // AWID that wrote a byte of the area's current save, or -1
  function automatic int save_writer(int area, longint address);
    if (!save_written.exists(area) || !save_written[area].exists(address)) return -1;
    return save_written[area][address];
  endfunction

  // Bytes of the area's current save, into save_byte_list
  longint save_byte_list[$];
  function automatic void list_save_bytes(int area);
    save_byte_list.delete();
    if (!save_written.exists(area)) return;
    foreach (save_written[area][address]) save_byte_list.push_back(address);
  endfunction

  function automatic longint save_count(int area, int kind);
    case (kind)
      0: return save_resume_count.exists(area) ? save_resume_count[area] : 0;
      1: return save_stray_reads.exists(area) ? save_stray_reads[area] : 0;
      2: return save_write_failures.exists(area) ? save_write_failures[area] : 0;
      default: return save_read_faults.exists(area) ? save_read_faults[area] : 0;
    endcase
  endfunction

  function automatic void clear_save_traffic();
    save_written.delete();
    save_resumed.delete();
    save_resumes.delete();
    save_resume_count.delete();
    save_stray_reads.delete();
    save_write_failures.delete();
    save_read_faults.delete();
    write_log.delete();
  endfunction

  // ===========================================================================
  // Timing helpers
  // ===========================================================================
  function automatic int draw(int low, int high);
    if (fixed_latency != 0) return fixed_latency;
    if (high <= low) return low;
    return int'($urandom_range(high, low));
  endfunction

  function automatic bit pass_draw();
    return backpressure == 0 || int'($urandom_range(99, 0)) >= backpressure;
  endfunction

  function automatic bit stopped();
    return stop_cycles != 0 && cycle >= stop_at && cycle < stop_at + stop_cycles;
  endfunction

  // ===========================================================================
  // Reads
  // ===========================================================================
  typedef struct {
    longint serial;
    int     id;
    longint address;
    int     beats;
    int     beat;
    longint due;
  } read_t;

  read_t reads[$];
  longint read_serial;
  longint read_current;

  function automatic logic [`JK_AXI_DATA_W-1:0] beat_data(longint address);
    logic [`JK_AXI_DATA_W-1:0] data;
    for (int k = 0; k < BEAT_WORDS; k++) data[64*k+:64] = read_word(address + 8 * k);
    return data;
  endfunction

  function automatic logic [1:0] beat_response(longint address);
    longint beat = address >>> 5;
    if (!poison.exists(beat)) return OKAY;
    return poison[beat] == 4 ? SLVERR : DECERR;
  endfunction

  // Position of the oldest due request of a randomly chosen ID, or -1
  function automatic int pick_read();
    int candidates[$];
    bit [15:0] seen = '0;
    foreach (reads[k]) begin
      if (!seen[reads[k].id]) begin
        seen[reads[k].id] = 1'b1;
        if (reads[k].due <= cycle) candidates.push_back(k);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic void save_read(longint address);
    int area = save_area_of(address);
    if (area < 0) return;
    if (save_written.exists(area) && !save_resumed[area]) begin
      save_resumed[area] = 1'b1;
      save_resume_count[area]++;
      save_resumes.push_back(area);
    end else if (!save_written.exists(area)) begin
      save_stray_reads[area]++;
    end
  endfunction

  function automatic int find_read(longint serial);
    foreach (reads[k]) if (reads[k].serial == serial) return k;
    return -1;
  endfunction

  /* verilator lint_off BLKSEQ */  // queues of the model change in order within a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      read_bursts = 0;
      read_beats = 0;
      read_errors = 0;
      held_reads = 0;
      errors = 0;
      reads.delete();
      read_serial  = 0;
      read_current = -1;
      clear_save_traffic();
      s_axi_arready <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= OKAY;
      s_axi_rlast <= 1'b0;
    end else begin
      automatic int position;
      cycle++;

      // Address accepted
      if (s_axi_arvalid && s_axi_arready) begin
        automatic read_t request;
        automatic int unread;
        request.serial = read_serial;
        request.id = int'(s_axi_arid);
        request.address = longint'(s_axi_araddr);
        request.beats = int'(s_axi_arlen) + 1;
        request.beat = 0;
        request.due = cycle + longint'(draw(read_latency_min, read_latency_max));
        if (hold_bytes != 0 && request.address < hold_address + hold_bytes &&
            request.address + BEAT_BYTES * request.beats > hold_address) begin
          request.due += longint'(hold_cycles);
          held_reads++;
        end
        unread = unread_range_of(request.address, longint'(BEAT_BYTES * request.beats));
        if (unread >= 0) begin
          $error("unread range: %0d-beat read of ID %0d at %h touches range %0d, %0d bytes at %h",
                 request.beats, request.id, request.address, unread, unread_bytes[unread],
                 unread_base[unread]);
          errors++;
        end
        read_serial++;
        read_bursts++;
        reads.push_back(request);
        save_read(request.address);
      end

      // Beat taken
      if (s_axi_rvalid && s_axi_rready) begin
        position = find_read(read_current);
        if (position < 0) begin
          $error("memory: read beat for a request that is gone");
          errors++;
        end else begin
          reads[position].beat++;
          read_beats++;
          if (reads[position].beat == reads[position].beats) reads.delete(position);
        end
        read_current = -1;
      end

      // Next beat: any due ID, interleaving allowed, beats of an ID in order
      if (!s_axi_rvalid || s_axi_rready) begin
        position = stopped() || !pass_draw() ? -1 : pick_read();
        if (position >= 0) begin
          automatic
          longint
          address = reads[position].address + longint'(BEAT_BYTES * reads[position].beat);
          read_current = reads[position].serial;
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= reads[position].id[`JK_AXI_ID_W-1:0];
          s_axi_rresp <= beat_response(address);
          s_axi_rlast <= reads[position].beat == reads[position].beats - 1;
          // A failed beat carries no data worth using
          if (beat_response(address) != OKAY) begin
            s_axi_rdata <= {(`JK_AXI_DATA_W / 32) {ERROR_DATA}};
            read_errors++;
            if (save_area_of(address) >= 0) save_read_faults[save_area_of(address)]++;
          end else begin
            s_axi_rdata <= beat_data(address);
          end
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      s_axi_arready <= !stopped() && reads.size() < QUEUE_LIMIT && pass_draw();
    end
  end
  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Writes
  // ===========================================================================
  typedef struct {
    int     id;
    longint address;
    int     beats;
  } write_address_t;

  typedef struct {
    logic [`JK_AXI_DATA_W-1:0]   data;
    logic [`JK_AXI_DATA_W/8-1:0] strb;
    bit                          last;
  } write_beat_t;

  typedef struct {
    longint     serial;
    int         id;
    logic [1:0] response;
    longint     due;
  } response_t;

  write_address_t write_addresses  [ $];
  write_beat_t    write_data       [ $];
  response_t      responses        [ $];
  longint         response_serial;
  longint         response_current;
  int             writes_of_id     [16];

  // Apply one burst; returns the response
  function automatic logic [1:0] apply_write(write_address_t request);
    bit fail = 1'b0;
    logic [1:0] answer = SLVERR;
    for (int beat = 0; beat < request.beats; beat++) begin
      longint line = (request.address + BEAT_BYTES * beat) >>> 6;
      if (failing_lines.exists(line)) fail = 1'b1;
    end
    if (request.id == write_error_id && writes_of_id[request.id] == write_error_index) begin
      fail = 1'b1;
      $display("memory: SLVERR injected on write %0d of ID %0d at %h", write_error_index,
               request.id, request.address);
    end
    // No draw is taken while the period is 0, so other runs keep their
    // sequence
    if (write_error_period != 0 && request.id <= write_error_last_id) begin
      if (write_error_left == 0) begin
        write_error_left  = write_error_period;
        write_error_place = int'($urandom_range(write_error_period - 1, 0));
      end
      write_error_left--;
      if (write_error_left == write_error_place) begin
        fail   = 1'b1;
        answer = $urandom_range(1, 0) != 0 ? DECERR : SLVERR;
        if (answer == DECERR) write_decerrs++;
      end
    end
    writes_of_id[request.id]++;
    if (fail && save_area_of(request.address) >= 0) begin
      save_write_failures[save_area_of(request.address)]++;
    end
    if (!fail && log_writes && save_area_of(request.address) < 0) begin
      write_log.push_back('{cycle, request.id, request.address, BEAT_BYTES * request.beats});
    end
    for (int beat = 0; beat < request.beats; beat++) begin
      write_beat_t data = write_data.pop_front();
      longint address = request.address + longint'(BEAT_BYTES * beat);
      write_beats++;
      if (data.last != (beat == request.beats - 1)) begin
        $error("memory: WLAST %0d on beat %0d of a %0d-beat write at %h", data.last, beat,
               request.beats, request.address);
        errors++;
      end
      if (fail) continue;
      for (int k = 0; k < BEAT_BYTES; k++) begin
        if (data.strb[k]) begin
          longint byte_address = address + longint'(k);
          logic [63:0] word = read_word(byte_address & ~longint'(7));
          if (!in_rings(byte_address)) begin
            automatic int area = save_area_of(byte_address);
            if (area < 0) begin
              $error("memory: write of byte %h outside every output ring and save area",
                     byte_address);
              errors++;
            end else begin
              // The first write after a resume begins the next save
              if (save_resumed.exists(area) && save_resumed[area]) begin
                save_written[area].delete();
                save_resumed[area] = 1'b0;
              end
              save_written[area][byte_address] = request.id;
              if (!save_resumed.exists(area)) save_resumed[area] = 1'b0;
            end
          end
          word[8*int'(byte_address&7)+:8] = data.data[8*k+:8];
          write_word(byte_address & ~longint'(7), word);
        end
      end
    end
    if (fail) write_errors++;
    return fail ? answer : OKAY;
  endfunction

  function automatic int pick_response();
    int candidates[$];
    bit [15:0] seen = '0;
    foreach (responses[k]) begin
      if (!seen[responses[k].id]) begin
        seen[responses[k].id] = 1'b1;
        if (responses[k].due <= cycle) candidates.push_back(k);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  /* verilator lint_off BLKSEQ */  // queues of the model change in order within a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      write_bursts = 0;
      write_beats  = 0;
      write_errors = 0;
      write_addresses.delete();
      write_data.delete();
      responses.delete();
      response_serial  = 0;
      response_current = -1;
      foreach (writes_of_id[k]) writes_of_id[k] = 0;
      write_decerrs = 0;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= OKAY;
    end else begin
      automatic int position;
      automatic bit write_held;

      if (s_axi_awvalid && s_axi_awready) begin
        automatic write_address_t request;
        request.id = int'(s_axi_awid);
        request.address = longint'(s_axi_awaddr);
        request.beats = int'(s_axi_awlen) + 1;
        write_addresses.push_back(request);
        write_bursts++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        automatic write_beat_t data;
        data.data = s_axi_wdata;
        data.strb = s_axi_wstrb;
        data.last = s_axi_wlast;
        write_data.push_back(data);
      end

      // Bursts whose data is complete land in memory
      while (write_addresses.size() != 0 && write_data.size() >= write_addresses[0].beats) begin
        automatic write_address_t request = write_addresses.pop_front();
        automatic response_t response;
        response.serial = response_serial++;
        response.id = request.id;
        response.response = apply_write(request);
        response.due = cycle + longint'(draw(write_latency_min, write_latency_max));
        responses.push_back(response);
      end

      if (s_axi_bvalid && s_axi_bready) begin
        foreach (responses[k]) begin
          if (responses[k].serial == response_current) begin
            responses.delete(k);
            break;
          end
        end
        response_current = -1;
      end

      if (!s_axi_bvalid || s_axi_bready) begin
        position = stopped() || !pass_draw() ? -1 : pick_response();
        if (position >= 0) begin
          response_current = responses[position].serial;
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= responses[position].id[`JK_AXI_ID_W-1:0];
          s_axi_bresp <= responses[position].response;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // A write draw holds AWREADY and WREADY low together, and takes no
      // random number while it is off, so other runs keep their sequence
      write_held = write_backpressure != 0 && int'($urandom_range(99, 0)) < write_backpressure;
      s_axi_awready <= !stopped() && !write_held && write_addresses.size() < QUEUE_LIMIT &&
          pass_draw();
      s_axi_wready <= !stopped() && !write_held && write_data.size() < 2 * QUEUE_LIMIT &&
          pass_draw();
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

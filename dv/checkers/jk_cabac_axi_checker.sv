// =============================================================================
// jk_cabac_axi_checker.sv
// AXI4 and AXI4-Lite rules at the ports of jk_cabac
// =============================================================================

`include "jk_defs.vh"

module jk_cabac_axi_checker #(
    parameter NUM_ENGINES  = 8,
    parameter NUM_CHANNELS = 16
) (
    input wire                        clk,
    input wire                        unit_rst_n,
    input wire                        s_axil_awvalid,
    input wire                        s_axil_awready,
    input wire [  `JK_REG_ADDR_W-1:0] s_axil_awaddr,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_wready,
    input wire [                31:0] s_axil_wdata,
    input wire                        s_axil_bvalid,
    input wire                        s_axil_bready,
    input wire [                 1:0] s_axil_bresp,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_arready,
    input wire [  `JK_REG_ADDR_W-1:0] s_axil_araddr,
    input wire                        s_axil_rvalid,
    input wire                        s_axil_rready,
    input wire [                31:0] s_axil_rdata,
    input wire [                 1:0] s_axil_rresp,
    input wire                        m_axi_arvalid,
    input wire                        m_axi_arready,
    input wire [    `JK_AXI_ID_W-1:0] m_axi_arid,
    input wire [      `JK_ADDR_W-1:0] m_axi_araddr,
    input wire [                 7:0] m_axi_arlen,
    input wire [                 2:0] m_axi_arsize,
    input wire [                 1:0] m_axi_arburst,
    input wire [                 3:0] m_axi_arcache,
    input wire [                 2:0] m_axi_arprot,
    input wire                        m_axi_rvalid,
    input wire                        m_axi_rready,
    input wire [    `JK_AXI_ID_W-1:0] m_axi_rid,
    input wire [  `JK_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [                 1:0] m_axi_rresp,
    input wire                        m_axi_rlast,
    input wire                        m_axi_awvalid,
    input wire                        m_axi_awready,
    input wire [    `JK_AXI_ID_W-1:0] m_axi_awid,
    input wire [      `JK_ADDR_W-1:0] m_axi_awaddr,
    input wire [                 7:0] m_axi_awlen,
    input wire [                 2:0] m_axi_awsize,
    input wire [                 1:0] m_axi_awburst,
    input wire [                 3:0] m_axi_awcache,
    input wire [                 2:0] m_axi_awprot,
    input wire                        m_axi_wvalid,
    input wire                        m_axi_wready,
    input wire [  `JK_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`JK_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input wire                        m_axi_wlast,
    input wire                        m_axi_bvalid,
    input wire                        m_axi_bready,
    input wire [    `JK_AXI_ID_W-1:0] m_axi_bid,
    input wire [                 1:0] m_axi_bresp,
    input wire                        irq
);

  // Checks run once the reset input has been seen low, as in every checker
  reg reset_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!unit_rst_n) reset_seen_reg <= 1'b1;
  end

  // Disables read this reset as sampled at the edge. A simulator that
  // reads the live net there already sees the unit's reset copy released
  // while the unit's outputs still hold their values from before the reset.
  wire rst_n = unit_rst_n && reset_seen_reg;

  // The ports are closed in the two cycles after each edge that samples
  // rst_n low, while the units' reset copies follow
  reg  low_at_last_edge = 1'b0;
  reg  low_two_edges_ago = 1'b0;
  always @(posedge clk) begin
    low_at_last_edge  <= !unit_rst_n;
    low_two_edges_ago <= low_at_last_edge;
  end

  wire ports_closing = low_at_last_edge || low_two_edges_ago;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  localparam int READ_LIMIT = 32;
  localparam int READ_ID_LIMIT = 2;
  localparam int IDS = 1 << `JK_AXI_ID_W;
  localparam [`JK_AXI_DATA_W/8-1:0] ALL_STROBES = '1;
  localparam int PAGE_BASE = int'(`JK_CHANNEL_PAGE_BASE);
  localparam int PAGE_BYTES = int'(`JK_CHANNEL_PAGE_BYTES);
  localparam int CH_CONTROL = int'(`JK_CH_CONTROL);
  localparam int CH_WINDOW_BASE = int'(`JK_CH_WINDOW_BASE);
  localparam int CH_WINDOW_LIMIT = int'(`JK_CH_WINDOW_LIMIT);

  // ===========================================================================
  // Known outputs
  // ===========================================================================
  // Reported where an unknown value appears, not in every cycle it stays
  wire [10:0] control_outputs = {
    m_axi_arvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_rready,
    m_axi_bready,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    irq
  };

  outputs_known :
  assert property (!$isunknown(control_outputs) || $isunknown($past(control_outputs)))
  else
    $error(
        "jk_cabac: unknown output: arvalid %b awvalid %b wvalid %b rready %b bready %b awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
        m_axi_arvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_rready,
        m_axi_bready,
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        irq
    );

  // ===========================================================================
  // AXI4 read address and data
  // ===========================================================================
  read_address_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
  else $error("jk_cabac: ARVALID withdrawn before ARREADY");

  read_address_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> $stable(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else $error("jk_cabac: read address changed while waiting for ARREADY");

  read_address_fields :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd1 && m_axi_arsize == 3'd5 &&
                   m_axi_arburst == 2'd1 && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000)
  else
    $error(
        "jk_cabac: read of length %0d size %0d burst %0d cache %b prot %b",
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
    );

  read_address_aligned :
  assert property (m_axi_arvalid |-> m_axi_araddr[4:0] == 5'd0 &&
                   (m_axi_arlen == 8'd0 || m_axi_araddr[5] == 1'b0))
  else $error("jk_cabac: read at %h of %0d beats is not aligned", m_axi_araddr, m_axi_arlen + 1);

  read_data_held :
  assert property (m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid)
  else $error("memory: RVALID withdrawn before RREADY");

  read_data_stable :
  assert property (m_axi_rvalid && !m_axi_rready |=> $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else $error("memory: read beat changed while waiting for RREADY");

  read_ready_high :
  assert property (ports_closing || m_axi_rready)
  else $error("jk_cabac: RREADY low outside reset");

  // ===========================================================================
  // AXI4 write address, data and response
  // ===========================================================================
  write_address_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
  else $error("jk_cabac: AWVALID withdrawn before AWREADY");

  write_address_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else $error("jk_cabac: write address changed while waiting for AWREADY");

  write_address_fields :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd1 && m_axi_awsize == 3'd5 &&
                   m_axi_awburst == 2'd1 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else
    $error(
        "jk_cabac: write of length %0d size %0d burst %0d cache %b prot %b",
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
    );

  write_address_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[4:0] == 5'd0 &&
                   (m_axi_awlen == 8'd0 || m_axi_awaddr[5] == 1'b0))
  else $error("jk_cabac: write at %h of %0d beats is not aligned", m_axi_awaddr, m_axi_awlen + 1);

  write_id_range :
  assert property (m_axi_awvalid |-> m_axi_awid <= NUM_ENGINES)
  else $error("jk_cabac: write ID %0d above NUM_ENGINES %0d", m_axi_awid, NUM_ENGINES);

  write_data_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
  else $error("jk_cabac: WVALID withdrawn before WREADY");

  write_data_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("jk_cabac: write beat changed while waiting for WREADY");

  write_strobes_set :
  assert property (m_axi_wvalid |-> m_axi_wstrb != '0)
  else $error("jk_cabac: write beat without a strobe");

  write_response_held :
  assert property (m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid)
  else $error("memory: BVALID withdrawn before BREADY");

  write_response_stable :
  assert property (m_axi_bvalid && !m_axi_bready |=> $stable({m_axi_bid, m_axi_bresp}))
  else $error("memory: write response changed while waiting for BREADY");

  // ===========================================================================
  // AXI4-Lite
  // ===========================================================================
  lite_write_address_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid)
  else $error("host: AWVALID withdrawn before AWREADY");

  lite_write_address_stable :
  assert property (s_axil_awvalid && !s_axil_awready |=> $stable(s_axil_awaddr))
  else $error("host: register write address changed while waiting");

  lite_write_data_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid)
  else $error("host: WVALID withdrawn before WREADY");

  lite_write_data_stable :
  assert property (s_axil_wvalid && !s_axil_wready |=> $stable(s_axil_wdata))
  else $error("host: register write data changed while waiting");

  lite_write_response_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("jk_cabac: register BVALID withdrawn before BREADY");

  lite_write_response_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> $stable(s_axil_bresp))
  else $error("jk_cabac: register write response changed while waiting");

  lite_read_address_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid)
  else $error("host: ARVALID withdrawn before ARREADY");

  lite_read_address_stable :
  assert property (s_axil_arvalid && !s_axil_arready |=> $stable(s_axil_araddr))
  else $error("host: register read address changed while waiting");

  lite_read_data_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid)
  else $error("jk_cabac: register RVALID withdrawn before RREADY");

  lite_read_data_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> $stable({s_axil_rdata, s_axil_rresp}))
  else $error("jk_cabac: register read data changed while waiting");

  // ===========================================================================
  // Quiet ports in reset
  // ===========================================================================
  // Every handshake output is low while the ports are closed
  always @(posedge clk) begin
    if (ports_closing) begin
      reset_quiet :
      assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
              !m_axi_bready && !s_axil_awready && !s_axil_wready && !s_axil_arready &&
              !s_axil_bvalid && !s_axil_rvalid)
      else
        $error(
            "jk_cabac: port open in reset with ARVALID %b AWVALID %b WVALID %b RREADY %b BREADY %b AWREADY %b WREADY %b ARREADY %b BVALID %b RVALID %b",
            m_axi_arvalid,
            m_axi_awvalid,
            m_axi_wvalid,
            m_axi_rready,
            m_axi_bready,
            s_axil_awready,
            s_axil_wready,
            s_axil_arready,
            s_axil_bvalid,
            s_axil_rvalid
        );
    end
  end

  // ===========================================================================
  // Transfers in flight
  // ===========================================================================
  int                          reads_total;
  int                          reads_of_id             [         IDS];
  int                          read_lengths            [         IDS] [$];
  int                          read_beat               [         IDS];
  int                          writes_of_id            [         IDS];
  int                          address_lengths         [           $];
  int                          data_lengths            [           $];
  int                          write_beat;
  logic [`JK_AXI_DATA_W/8-1:0] first_strobes;
  int                          lite_writes_pending;
  int                          lite_write_data_pending;
  int                          lite_reads_pending;

  // Register shadow for the window check
  logic [                27:0] window_base             [NUM_CHANNELS];
  logic [                27:0] window_limit            [NUM_CHANNELS];
  bit                          enabled                 [NUM_CHANNELS];
  bit                          active                  [NUM_CHANNELS];
  bit                          lite_address_taken;
  bit                          lite_data_taken;
  logic [  `JK_REG_ADDR_W-1:0] lite_address;
  logic [                31:0] lite_data;

  function automatic bit inside_windows(logic [`JK_ADDR_W-1:0] address, int beats);
    longint first = longint'(address);
    longint last = first + 32 * beats - 1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      longint base = longint'(window_base[c]) << 12;
      longint limit = (longint'(window_limit[c]) << 12) + 4095;
      if (active[c] && first >= base && last <= limit) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A register write as the block takes it: configuration only while disabled
  /* verilator lint_off UNUSEDSIGNAL */  // only the window fields and ENABLE are shadowed
  function automatic void shadow_write(logic [`JK_REG_ADDR_W-1:0] address, logic [31:0] data);
    /* verilator lint_on UNUSEDSIGNAL */
    int offset = int'({address[`JK_REG_ADDR_W-1:2], 2'b00});
    int channel;
    int field_offset;
    if (offset < PAGE_BASE) return;
    channel = (offset - PAGE_BASE) / PAGE_BYTES;
    field_offset = (offset - PAGE_BASE) % PAGE_BYTES;
    if (channel >= NUM_CHANNELS) return;
    if (field_offset == CH_CONTROL) begin
      enabled[channel] = data[0];
      if (data[0]) active[channel] = 1'b1;
    end else if (!enabled[channel] && field_offset == CH_WINDOW_BASE) begin
      window_base[channel] = data[27:0];
    end else if (!enabled[channel] && field_offset == CH_WINDOW_LIMIT) begin
      window_limit[channel] = data[27:0];
    end
  endfunction

  /* verilator lint_off BLKSEQ */  // bookkeeping changes in order within a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_total = 0;
      foreach (reads_of_id[k]) begin
        reads_of_id[k] = 0;
        read_lengths[k].delete();
        read_beat[k] = 0;
        writes_of_id[k] = 0;
      end
      address_lengths.delete();
      data_lengths.delete();
      write_beat = 0;
      lite_writes_pending = 0;
      lite_write_data_pending = 0;
      lite_reads_pending = 0;
      lite_address_taken = 1'b0;
      lite_data_taken = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        window_base[c] = '0;
        window_limit[c] = '0;
        enabled[c] = 1'b0;
        active[c] = 1'b0;
      end
    end else begin
      // Register writes reach the shadow when address and data are both in
      if (s_axil_awvalid && s_axil_awready) begin
        lite_address_taken = 1'b1;
        lite_address = s_axil_awaddr;
        lite_writes_pending++;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        lite_data_taken = 1'b1;
        lite_data = s_axil_wdata;
        lite_write_data_pending++;
      end
      if (lite_address_taken && lite_data_taken) begin
        shadow_write(lite_address, lite_data);
        lite_address_taken = 1'b0;
        lite_data_taken = 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        lite_register_response :
        assert (lite_writes_pending > 0 && lite_write_data_pending > 0)
        else $error("jk_cabac: register write response without a write");
        lite_writes_pending--;
        lite_write_data_pending--;
      end
      if (s_axil_arvalid && s_axil_arready) lite_reads_pending++;
      if (s_axil_rvalid && s_axil_rready) begin
        lite_register_data :
        assert (lite_reads_pending > 0)
        else $error("jk_cabac: register read data without a read");
        lite_reads_pending--;
      end

      // Read issue: window, outstanding limits
      if (m_axi_arvalid && m_axi_arready) begin
        read_in_window :
        assert (inside_windows(m_axi_araddr, int'(m_axi_arlen) + 1))
        else
          $error(
              "jk_cabac: read at %h of %0d beats outside every enabled channel window",
              m_axi_araddr,
              m_axi_arlen + 1
          );
        reads_total++;
        reads_of_id[m_axi_arid]++;
        read_lengths[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
        read_outstanding_limit :
        assert (reads_total <= READ_LIMIT)
        else $error("jk_cabac: %0d reads outstanding, at most %0d", reads_total, READ_LIMIT);
        read_id_limit :
        assert (reads_of_id[m_axi_arid] <= READ_ID_LIMIT)
        else
          $error(
              "jk_cabac: %0d reads outstanding on ID %0d, at most %0d",
              reads_of_id[m_axi_arid],
              m_axi_arid,
              READ_ID_LIMIT
          );
      end

      // Read beats against their requests
      if (m_axi_rvalid && m_axi_rready) begin
        if (read_lengths[m_axi_rid].size() == 0) begin
          read_beat_requested :
          assert (1'b0)
          else $error("memory: read beat on ID %0d with no read outstanding", m_axi_rid);
        end else begin
          automatic int beats = read_lengths[m_axi_rid][0];
          read_last_placed :
          assert (m_axi_rlast == (read_beat[m_axi_rid] == beats - 1))
          else
            $error(
                "memory: RLAST %b on beat %0d of %0d on ID %0d",
                m_axi_rlast,
                read_beat[m_axi_rid],
                beats,
                m_axi_rid
            );
          read_beat[m_axi_rid]++;
          if (read_beat[m_axi_rid] == beats) begin
            void'(read_lengths[m_axi_rid].pop_front());
            read_beat[m_axi_rid] = 0;
            reads_of_id[m_axi_rid]--;
            reads_total--;
          end
        end
      end

      // Write addresses and data bursts, matched in order
      if (m_axi_awvalid && m_axi_awready) begin
        write_in_window :
        assert (inside_windows(m_axi_awaddr, int'(m_axi_awlen) + 1))
        else
          $error(
              "jk_cabac: write at %h of %0d beats outside every enabled channel window",
              m_axi_awaddr,
              m_axi_awlen + 1
          );
        writes_of_id[m_axi_awid]++;
        if (data_lengths.size() != 0) begin
          automatic int beats = data_lengths.pop_front();
          write_length_match :
          assert (beats == int'(m_axi_awlen) + 1)
          else
            $error(
                "jk_cabac: write of %0d beats at %h had %0d data beats",
                m_axi_awlen + 1,
                m_axi_awaddr,
                beats
            );
        end else begin
          address_lengths.push_back(int'(m_axi_awlen) + 1);
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (write_beat == 0) first_strobes = m_axi_wstrb;
        write_beat_limit :
        assert (write_beat < 2)
        else $error("jk_cabac: write burst of more than two beats");
        if (write_beat == 1) begin
          write_burst_strobes :
          assert (first_strobes == ALL_STROBES && m_axi_wstrb == ALL_STROBES)
          else $error("jk_cabac: two-beat write without every strobe set");
        end
        write_beat++;
        if (m_axi_wlast) begin
          if (address_lengths.size() != 0) begin
            automatic int beats = address_lengths.pop_front();
            write_last_placed :
            assert (beats == write_beat)
            else $error("jk_cabac: WLAST on beat %0d of a %0d-beat write", write_beat, beats);
          end else begin
            data_lengths.push_back(write_beat);
          end
          write_beat = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        write_response_requested :
        assert (writes_of_id[m_axi_bid] > 0)
        else $error("memory: write response on ID %0d with no write outstanding", m_axi_bid);
        writes_of_id[m_axi_bid]--;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind jk_cabac jk_cabac_axi_checker #(
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_jk_cabac_axi_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .irq           (irq)
);

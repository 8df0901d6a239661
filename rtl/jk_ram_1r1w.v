// =============================================================================
// jk_ram_1r1w.v
// One-read one-write RAM wrapper with write forwarding
// =============================================================================

// DEPTH must be at least 2. Arrays of more than 4,096 bits with at most 128
// words map to 128x64 register-file macros placed side by side; all others
// are flop arrays.

module jk_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 128
) (
    input  wire                     clk,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_address,
    output wire [        WIDTH-1:0] read_data,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data
);

  // ===========================================================================
  // Mapping
  // ===========================================================================
  localparam ADDRESS_W = $clog2(DEPTH);
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = 128;
  localparam USE_MACRO = (WIDTH * DEPTH > 4096) && (DEPTH <= MACRO_DEPTH);
  localparam MACROS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam FORWARD_GROUP_W = 16;
  localparam FORWARD_COPIES = (WIDTH + FORWARD_GROUP_W - 1) / FORWARD_GROUP_W;

  wire same_address = write_enable && (write_address == read_address);

  generate
    if (USE_MACRO) begin : g_macro
      // =======================================================================
      // Register-file macros
      // =======================================================================
      localparam PADDED_W = MACROS * MACRO_WIDTH;

      wire [         6:0] macro_read_address = {{7 - ADDRESS_W{1'b0}}, read_address};
      wire [         6:0] macro_write_address = {{7 - ADDRESS_W{1'b0}}, write_address};
      wire [PADDED_W-1:0] macro_write_data = {{PADDED_W - WIDTH{1'b0}}, write_data};
      wire [PADDED_W-1:0] macro_read_data;

      genvar slice;
      for (slice = 0; slice < MACROS; slice = slice + 1) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (macro_read_address),
            .rdata_out(macro_read_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (macro_write_address),
            .wdata_in (macro_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end

      // The macro's own read of a word being written is undefined, so the
      // write data is kept and selected after the macro. The select is held
      // in one copy per group of read bits, because the macro's data arrive
      // late and one register cannot reach all their multiplexers in time.
      // The attribute keeps synthesis from joining the equal copies.
      (* dont_touch = "true" *)
      reg [FORWARD_COPIES-1:0] forward_reg;
      always @(posedge clk) begin
        if (read_enable) begin
          forward_reg <= {FORWARD_COPIES{same_address}};
        end
      end

      // The data are taken at every read beside a write, whatever its
      // address, so that the late address compare drives only the selects.
      // The late read enable reaches each group through a gate of its own.
      (* keep = "true" *)
      wire read_enable_kept = read_enable;
      (* dont_touch = "true" *)
      wire [FORWARD_COPIES-1:0] forward_take = {FORWARD_COPIES{read_enable_kept && write_enable}};

      /* verilator lint_off UNUSEDSIGNAL */  // padding columns of the last macro
      wire [PADDED_W-1:0] macro_data = macro_read_data;
      /* verilator lint_on UNUSEDSIGNAL */

      genvar group;
      for (group = 0; group < FORWARD_COPIES; group = group + 1) begin : g_forward
        localparam LOW = group * FORWARD_GROUP_W;
        localparam GROUP_W = (WIDTH - LOW < FORWARD_GROUP_W) ? WIDTH - LOW : FORWARD_GROUP_W;

        reg [GROUP_W-1:0] forward_data_reg;
        always @(posedge clk) begin
          if (forward_take[group]) begin
            forward_data_reg <= write_data[LOW+:GROUP_W];
          end
        end

        assign read_data[LOW+:GROUP_W] = forward_reg[group] ? forward_data_reg :
            macro_data[LOW+:GROUP_W];
      end

    end else begin : g_flops
      // =======================================================================
      // Flop array
      // =======================================================================
      // Rounded up to a power of two so that every address is inside; the
      // words past DEPTH are never written and synthesis drops them
      reg [WIDTH-1:0] memory[0:(1<<ADDRESS_W)-1];
      reg [WIDTH-1:0] read_data_reg;

      always @(posedge clk) begin
        if (write_enable) begin
          memory[write_address] <= write_data;
        end
      end

      always @(posedge clk) begin
        if (read_enable) begin
          read_data_reg <= same_address ? write_data : memory[read_address];
        end
      end

      assign read_data = read_data_reg;
    end
  endgenerate

endmodule

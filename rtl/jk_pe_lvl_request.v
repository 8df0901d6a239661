// =============================================================================
// jk_pe_lvl_request.v
// Bin cap, held request and tags of partition 4
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl_request #(
    parameter TAG_W = 7
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     slice_start,
    input  wire                     ctu_advance,
    input  wire [`JK_BIN_CAP_W-1:0] bin_cap,
    // Candidate request of the group decoder
    input  wire                     candidate_valid,
    input  wire [              1:0] candidate_kind,
    input  wire [              6:0] candidate_context,
    input  wire [              2:0] candidate_count,
    input  wire                     candidate_uncapped,
    input  wire [        TAG_W-1:0] candidate_tag,
    input  wire                     candidate_block,
    output wire                     commit,
    output wire [              2:0] commit_grant,
    output wire                     cap_cut,
    output wire                     hold_valid,
    // Tags of outstanding requests, oldest first
    output wire [        TAG_W-1:0] tag_head,
    input  wire                     results_dropped,
    output wire                     outstanding_zero,
    output wire                     tags_empty,
    // Arithmetic decoder
    output wire                     s_bin_valid,
    input  wire                     s_bin_ready,
    output wire [              1:0] s_bin_kind,
    output wire [              6:0] s_bin_context,
    output wire [              2:0] s_bin_count,
    input  wire                     m_bin_valid
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam TAG_DEPTH = 4;
  localparam [2:0] BINS_MAX = 3'd4;

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Bins left under the cap, low bits apart for a short borrow path
  reg [2:0] cap_low_reg;
  reg [16:0] cap_high_reg;
  reg cap_small_reg;

  // Request held while the decoder is not ready
  reg hold_valid_reg;
  reg [1:0] hold_kind_reg;
  reg [6:0] hold_context_reg;
  reg [2:0] hold_count_reg;

  reg [2:0] outstanding_reg;
  reg tag_stage_valid_reg;
  reg [TAG_W-1:0] tag_stage_reg;

  // ===========================================================================
  // Commit under the bin cap
  // ===========================================================================
  // A request that would pass the cap is cut to the bins below it, so the
  // cap is raised on the exact bin after the cut part has decoded.
  wire [2:0] cap_grant_limit = cap_small_reg ? {1'b0, cap_low_reg[1:0]} : BINS_MAX;
  wire [      2:0] grant = (candidate_uncapped || (candidate_count <= cap_grant_limit)) ?
      candidate_count : cap_grant_limit;
  wire issue_free = !hold_valid_reg && !candidate_block;

  assign commit  = candidate_valid && issue_free && (grant != 3'd0);
  assign cap_cut = candidate_valid && issue_free && (grant != candidate_count);

  // The count left and its small flag are prepared for every take from
  // registers, so the commit only selects one
  wire [2:0] cap_taken = (commit && !candidate_uncapped) ? grant : 3'd0;
  wire cap_high_zero = cap_high_reg == 17'd0;
  wire cap_high_one = cap_high_reg == 17'd1;
  wire [16:0] cap_high_decremented = cap_high_reg - 17'd1;

  reg [3:0] cap_low_difference;
  always @(*) begin
    case (cap_taken)
      3'd0: cap_low_difference = {1'b0, cap_low_reg};
      3'd1: cap_low_difference = {1'b0, cap_low_reg} - 4'd1;
      3'd2: cap_low_difference = {1'b0, cap_low_reg} - 4'd2;
      3'd3: cap_low_difference = {1'b0, cap_low_reg} - 4'd3;
      default: cap_low_difference = {1'b0, cap_low_reg} - 4'd4;
    endcase
  end

  wire cap_borrow = cap_low_difference[3];
  wire cap_small_next = (cap_borrow ? cap_high_one : cap_high_zero) && !cap_low_difference[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_low_reg   <= 3'd0;
      cap_high_reg  <= 17'd0;
      cap_small_reg <= 1'b1;
    end else if (slice_start || ctu_advance) begin
      cap_low_reg   <= bin_cap[2:0];
      cap_high_reg  <= bin_cap[19:3];
      cap_small_reg <= (bin_cap < 20'd4);
    end else begin
      cap_low_reg   <= cap_low_difference[2:0];
      cap_high_reg  <= cap_borrow ? cap_high_decremented : cap_high_reg;
      cap_small_reg <= cap_small_next;
    end
  end

  // ===========================================================================
  // Held request
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_valid_reg) begin
      if (s_bin_ready) begin
        hold_valid_reg <= 1'b0;
      end
    end else if (commit && !s_bin_ready) begin
      hold_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (commit && !hold_valid_reg) begin
      hold_kind_reg    <= candidate_kind;
      hold_context_reg <= candidate_context;
      hold_count_reg   <= grant;
    end
  end

  // ===========================================================================
  // Tags
  // ===========================================================================
  // Tags enter the queue a cycle after their commit, off the commit path;
  // a result comes two cycles after its commit at the earliest.
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_stage_valid_reg <= 1'b0;
    end else begin
      tag_stage_valid_reg <= commit;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      tag_stage_reg <= candidate_tag;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // never low: at most three requests are outstanding
  wire       tag_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] tag_count;

  // After a decoder error its dropped requests never answer, so their tags
  // are discarded here
  wire       tag_valid;
  wire       tag_pop = tag_valid && (m_bin_valid || results_dropped);

  jk_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tag_stage_valid_reg),
      .s_ready(tag_ready),
      .s_data (tag_stage_reg),
      .m_valid(tag_valid),
      .m_ready(tag_pop),
      .m_data (tag_head),
      .count  (tag_count)
  );

  always @(posedge clk) begin
    if (!rst_n || slice_start) begin
      outstanding_reg <= 3'd0;
    end else begin
      outstanding_reg <= outstanding_reg + (commit ? 3'd1 : 3'd0) - (m_bin_valid ? 3'd1 : 3'd0);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign commit_grant = grant;
  assign hold_valid = hold_valid_reg;
  assign outstanding_zero = (outstanding_reg == 3'd0);
  assign tags_empty = (tag_count == 3'd0) && !tag_stage_valid_reg;

  assign s_bin_valid = hold_valid_reg || commit;
  assign s_bin_kind = hold_valid_reg ? hold_kind_reg : candidate_kind;
  assign s_bin_context = hold_valid_reg ? hold_context_reg : candidate_context;
  assign s_bin_count = hold_valid_reg ? hold_count_reg : grant;

endmodule

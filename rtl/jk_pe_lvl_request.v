// =============================================================================
// jk_pe_lvl_request.v
// Bin cap grant and held request of partition 4
// =============================================================================

`include "jk_defs.vh"

module jk_pe_lvl_request #(
    parameter TAG_W = 7
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      2:0] cap_headroom,
    // Candidate request of the group decoder
    input  wire             candidate_valid,
    input  wire [      1:0] candidate_kind,
    input  wire [      6:0] candidate_context,
    input  wire [      2:0] candidate_count,
    input  wire             candidate_uncapped,
    input  wire [TAG_W-1:0] candidate_tag,
    input  wire             candidate_block,
    output wire             commit,
    output wire [      2:0] commit_grant,
    output wire             cap_cut,
    output wire             hold_valid,
    // Front end
    output wire             s_bin_valid,
    input  wire             s_bin_ready,
    output wire [      1:0] s_bin_kind,
    output wire [      6:0] s_bin_context,
    output wire [      2:0] s_bin_count,
    output wire [TAG_W-1:0] s_bin_tag
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [2:0] BINS_MAX = 3'd4;

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Request held while the decoder is not ready
  reg hold_valid_reg;
  reg [1:0] hold_kind_reg;
  reg [6:0] hold_context_reg;
  reg [2:0] hold_count_reg;
  reg [TAG_W-1:0] hold_tag_reg;

  // ===========================================================================
  // Commit under the bin cap
  // ===========================================================================
  // A request that would pass the cap is cut to the bins below it, so the
  // cap is raised on the exact bin after the cut part has decoded. The
  // headroom counts every request sent before this cycle, and a request
  // waits in the hold register only while nothing else commits.
  wire [2:0] cap_grant_limit = cap_headroom[2] ? BINS_MAX : {1'b0, cap_headroom[1:0]};
  wire [2:0] grant = (candidate_uncapped || (candidate_count <= cap_grant_limit)) ?
      candidate_count : cap_grant_limit;
  wire issue_free = !hold_valid_reg && !candidate_block;

  assign commit  = candidate_valid && issue_free && (grant != 3'd0);
  assign cap_cut = candidate_valid && issue_free && (grant != candidate_count);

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
      hold_tag_reg     <= candidate_tag;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign commit_grant  = grant;
  assign hold_valid    = hold_valid_reg;

  assign s_bin_valid   = hold_valid_reg || commit;
  assign s_bin_kind    = hold_valid_reg ? hold_kind_reg : candidate_kind;
  assign s_bin_context = hold_valid_reg ? hold_context_reg : candidate_context;
  assign s_bin_count   = hold_valid_reg ? hold_count_reg : grant;
  assign s_bin_tag     = hold_valid_reg ? hold_tag_reg : candidate_tag;

endmodule

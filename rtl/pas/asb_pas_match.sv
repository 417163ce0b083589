// =============================================================================
// asb_pas_match.sv : CCDM unranking pipeline, L lanes
// =============================================================================

module asb_pas_match
  import asb_pas_pkg::*;
#(
  parameter int N     = asb_pas_pkg::N,
  parameter int LANES = asb_pas_pkg::L,
  parameter int TAG_W = 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // indices, one group a cycle
  input logic                       i_valid,
  input logic                       i_bypass,
  input logic [W_W-1:0]             i_weight,
  input logic [LANES-1:0][   N-1:0] i_index,
  input logic [TAG_W-1:0]           i_tag,

  // blocks, match_latency(N) cycles later
  output logic                       o_valid,
  output logic [LANES-1:0][   N-1:0] o_block,
  output logic [TAG_W-1:0]           o_tag
);

endmodule

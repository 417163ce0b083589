// =============================================================================
// asb_pas_dematch.sv : CCDM ranking pipeline with block checks, L lanes
// =============================================================================

module asb_pas_dematch
  import asb_pas_pkg::*;
#(
  parameter int N     = asb_pas_pkg::N,
  parameter int LANES = asb_pas_pkg::L,
  parameter int TAG_W = 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // blocks, one group a cycle
  input logic                       i_valid,
  input logic                       i_bypass,
  input logic [W_W-1:0]             i_weight,
  input logic [K_W-1:0]             i_k,
  input logic [LANES-1:0][   N-1:0] i_block,
  input logic [TAG_W-1:0]           i_tag,

  // ranks, dematch_latency(N) cycles later
  output logic                       o_valid,
  output logic [LANES-1:0][   N-1:0] o_bits,
  output logic [LANES-1:0]           o_invalid,
  output logic [LANES-1:0]           o_range,
  output logic [TAG_W-1:0]           o_tag
);

endmodule

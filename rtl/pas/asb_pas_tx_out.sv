// =============================================================================
// asb_pas_tx_out.sv : transmit group FIFO and amplitude stream
// =============================================================================

module asb_pas_tx_out
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N
) (
  input logic i_clk,
  input logic i_rst_n,

  // from the matcher
  input logic                       i_valid,
  input logic [LANES-1:0][   N-1:0] i_block,
  input pas_tx_tag_t                i_tag,

  // amplitude stream
  output logic                  o_tvalid,
  input  logic                  i_tready,
  output logic [GROUP_BITS-1:0] o_tdata,
  output logic                  o_tlast,
  output logic                  o_tuser,

  // one FIFO place freed per pulse
  output logic o_credit
);

endmodule

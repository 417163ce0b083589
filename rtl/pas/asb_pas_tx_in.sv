// =============================================================================
// asb_pas_tx_in.sv : transmit client intake, frame check and gearbox
// =============================================================================

module asb_pas_tx_in
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N,
  parameter int BYTES      = GROUP_BITS / 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // configuration and status
  input  pas_cfg_t    i_cfg,
  output pas_tx_evt_t o_evt,
  output logic        o_cleared,

  // client stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [GROUP_BITS-1:0] i_tdata,
  input  logic [     BYTES-1:0] i_tkeep,
  input  logic                  i_tlast,

  // to the matcher
  output logic                       o_valid,
  output logic                       o_bypass,
  output logic [W_W-1:0]             o_weight,
  output logic [LANES-1:0][   N-1:0] o_index,
  output pas_tx_tag_t                o_tag,

  // one FIFO place freed per pulse
  input logic i_credit
);

endmodule

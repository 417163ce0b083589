// =============================================================================
// asb_pas_rx_in.sv : receive amplitude intake and frame check
// =============================================================================

module asb_pas_rx_in
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N
) (
  input logic i_clk,
  input logic i_rst_n,

  // configuration and status
  input  pas_cfg_t       i_cfg,
  output pas_rx_in_evt_t o_evt,
  output logic           o_cleared,

  // amplitude stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [GROUP_BITS-1:0] i_tdata,
  input  logic                  i_tuser,
  input  logic                  i_tlast,

  // to the dematcher
  output logic                       o_valid,
  output logic                       o_bypass,
  output logic [W_W-1:0]             o_weight,
  output logic [K_W-1:0]             o_k,
  output logic [LANES-1:0][   N-1:0] o_block,
  output pas_rx_tag_t                o_tag,

  // one FIFO place freed per pulse, and the output holds no bits
  input logic i_credit,
  input logic i_out_idle
);

endmodule

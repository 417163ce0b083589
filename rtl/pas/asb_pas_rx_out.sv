// =============================================================================
// asb_pas_rx_out.sv : receive group FIFO, gearbox and client stream
// =============================================================================

module asb_pas_rx_out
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

  // from the dematcher
  input logic                       i_valid,
  input logic [LANES-1:0][   N-1:0] i_bits,
  input logic [LANES-1:0]           i_invalid,
  input logic [LANES-1:0]           i_range,
  input pas_rx_tag_t                i_tag,

  // client stream
  output logic                  o_tvalid,
  input  logic                  i_tready,
  output logic [GROUP_BITS-1:0] o_tdata,
  output logic [     BYTES-1:0] o_tkeep,
  output logic [           1:0] o_tuser,
  output logic                  o_tlast,

  // credits, idle and block counts
  output logic                 o_credit,
  output logic                 o_idle,
  output logic [BLK_CNT_W-1:0] o_invalid_count,
  output logic [BLK_CNT_W-1:0] o_range_count
);

endmodule

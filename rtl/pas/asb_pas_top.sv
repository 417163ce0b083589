// =============================================================================
// asb_pas_top.sv : Assabet-PAS top level
// =============================================================================

module asb_pas_top
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int BYTES      = GROUP_BITS / 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_pclk,
  input logic i_presetn,

  // transmit client stream
  input  logic                  i_tx_client_tvalid,
  output logic                  o_tx_client_tready,
  input  logic [GROUP_BITS-1:0] i_tx_client_tdata,
  input  logic [     BYTES-1:0] i_tx_client_tkeep,
  input  logic                  i_tx_client_tlast,

  // transmit amplitude stream
  output logic                  o_tx_line_tvalid,
  input  logic                  i_tx_line_tready,
  output logic [GROUP_BITS-1:0] o_tx_line_tdata,
  output logic                  o_tx_line_tlast,
  output logic                  o_tx_line_tuser,

  // receive amplitude stream
  input  logic                  i_rx_line_tvalid,
  output logic                  o_rx_line_tready,
  input  logic [GROUP_BITS-1:0] i_rx_line_tdata,
  input  logic                  i_rx_line_tuser,
  input  logic                  i_rx_line_tlast,

  // receive client stream
  output logic                  o_rx_client_tvalid,
  input  logic                  i_rx_client_tready,
  output logic [GROUP_BITS-1:0] o_rx_client_tdata,
  output logic [     BYTES-1:0] o_rx_client_tkeep,
  output logic [           1:0] o_rx_client_tuser,
  output logic                  o_rx_client_tlast,

  // APB4
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  input  logic [APB_PROT_W-1:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq
);

endmodule

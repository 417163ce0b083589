// =============================================================================
// asb_pas_csr.sv : Assabet-PAS registers, counters and interrupts
// =============================================================================

module asb_pas_csr
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_pclk,
  input logic i_presetn,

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

  // paths
  output pas_cfg_t               o_tx_cfg,
  output pas_cfg_t               o_rx_cfg,
  input  pas_tx_evt_t            i_tx_evt,
  input  logic                   i_tx_cleared,
  input  pas_rx_in_evt_t         i_rx_evt,
  input  logic                   i_rx_cleared,
  input  logic [BLK_CNT_W-1:0]   i_rx_invalid_count,
  input  logic [BLK_CNT_W-1:0]   i_rx_range_count,
  output logic                   o_irq
);

endmodule

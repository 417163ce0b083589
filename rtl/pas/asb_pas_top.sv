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

  localparam int LANES = GROUP_BITS / N;
  localparam int FIFO_DEPTH = fifo_depth(N);
  localparam int TX_TAG_W = $bits(pas_tx_tag_t);
  localparam int RX_TAG_W = $bits(pas_rx_tag_t);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  pas_cfg_t                       tx_cfg;
  pas_cfg_t                       rx_cfg;
  pas_tx_evt_t                    tx_evt;
  pas_rx_in_evt_t                 rx_evt;
  logic                           tx_cleared;
  logic                           rx_cleared;
  logic           [BLK_CNT_W-1:0] rx_invalid_count;
  logic           [BLK_CNT_W-1:0] rx_range_count;

  asb_pas_csr #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_csr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_pclk            (i_pclk),
    .i_presetn         (i_presetn),
    .i_psel            (i_psel),
    .i_penable         (i_penable),
    .i_pwrite          (i_pwrite),
    .i_paddr           (i_paddr),
    .i_pwdata          (i_pwdata),
    .i_pstrb           (i_pstrb),
    .i_pprot           (i_pprot),
    .o_prdata          (o_prdata),
    .o_pready          (o_pready),
    .o_pslverr         (o_pslverr),
    .o_tx_cfg          (tx_cfg),
    .o_rx_cfg          (rx_cfg),
    .i_tx_evt          (tx_evt),
    .i_tx_cleared      (tx_cleared),
    .i_rx_evt          (rx_evt),
    .i_rx_cleared      (rx_cleared),
    .i_rx_invalid_count(rx_invalid_count),
    .i_rx_range_count  (rx_range_count),
    .o_irq             (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------------
  logic                              tx_index_valid;
  logic                              tx_index_bypass;
  logic        [     W_W-1:0]        tx_index_weight;
  logic        [   LANES-1:0][N-1:0] tx_index;
  pas_tx_tag_t                       tx_index_tag;
  logic                              tx_block_valid;
  logic        [   LANES-1:0][N-1:0] tx_block;
  logic        [TX_TAG_W-1:0]        tx_block_tag;
  logic                              tx_credit;

  asb_pas_tx_in #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_tx_in (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_cfg    (tx_cfg),
    .o_evt    (tx_evt),
    .o_cleared(tx_cleared),
    .i_tvalid (i_tx_client_tvalid),
    .o_tready (o_tx_client_tready),
    .i_tdata  (i_tx_client_tdata),
    .i_tkeep  (i_tx_client_tkeep),
    .i_tlast  (i_tx_client_tlast),
    .o_valid  (tx_index_valid),
    .o_bypass (tx_index_bypass),
    .o_weight (tx_index_weight),
    .o_index  (tx_index),
    .o_tag    (tx_index_tag),
    .i_credit (tx_credit)
  );

  asb_pas_match #(
    .N    (N),
    .LANES(LANES),
    .TAG_W(TX_TAG_W)
  ) u_match (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (tx_index_valid),
    .i_bypass(tx_index_bypass),
    .i_weight(tx_index_weight),
    .i_index (tx_index),
    .i_tag   (tx_index_tag),
    .o_valid (tx_block_valid),
    .o_block (tx_block),
    .o_tag   (tx_block_tag)
  );

  asb_pas_tx_out #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_tx_out (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (tx_block_valid),
    .i_block (tx_block),
    .i_tag   (pas_tx_tag_t'(tx_block_tag)),
    .o_tvalid(o_tx_line_tvalid),
    .i_tready(i_tx_line_tready),
    .o_tdata (o_tx_line_tdata),
    .o_tlast (o_tx_line_tlast),
    .o_tuser (o_tx_line_tuser),
    .o_credit(tx_credit)
  );

  // ---------------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------------
  logic                              rx_block_valid;
  logic                              rx_block_bypass;
  logic        [     W_W-1:0]        rx_block_weight;
  logic        [     K_W-1:0]        rx_block_k;
  logic        [   LANES-1:0][N-1:0] rx_block;
  pas_rx_tag_t                       rx_block_tag;
  logic                              rx_bits_valid;
  logic        [   LANES-1:0][N-1:0] rx_bits;
  logic        [   LANES-1:0]        rx_invalid;
  logic        [   LANES-1:0]        rx_range;
  logic        [RX_TAG_W-1:0]        rx_bits_tag;
  logic                              rx_credit;
  logic                              rx_out_idle;

  asb_pas_rx_in #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_rx_in (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_cfg     (rx_cfg),
    .o_evt     (rx_evt),
    .o_cleared (rx_cleared),
    .i_tvalid  (i_rx_line_tvalid),
    .o_tready  (o_rx_line_tready),
    .i_tdata   (i_rx_line_tdata),
    .i_tuser   (i_rx_line_tuser),
    .i_tlast   (i_rx_line_tlast),
    .o_valid   (rx_block_valid),
    .o_bypass  (rx_block_bypass),
    .o_weight  (rx_block_weight),
    .o_k       (rx_block_k),
    .o_block   (rx_block),
    .o_tag     (rx_block_tag),
    .i_credit  (rx_credit),
    .i_out_idle(rx_out_idle)
  );

  asb_pas_dematch #(
    .N    (N),
    .LANES(LANES),
    .TAG_W(RX_TAG_W)
  ) u_dematch (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (rx_block_valid),
    .i_bypass (rx_block_bypass),
    .i_weight (rx_block_weight),
    .i_k      (rx_block_k),
    .i_block  (rx_block),
    .i_tag    (rx_block_tag),
    .o_valid  (rx_bits_valid),
    .o_bits   (rx_bits),
    .o_invalid(rx_invalid),
    .o_range  (rx_range),
    .o_tag    (rx_bits_tag)
  );

  asb_pas_rx_out #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_rx_out (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (rx_bits_valid),
    .i_bits         (rx_bits),
    .i_invalid      (rx_invalid),
    .i_range        (rx_range),
    .i_tag          (pas_rx_tag_t'(rx_bits_tag)),
    .o_tvalid       (o_rx_client_tvalid),
    .i_tready       (i_rx_client_tready),
    .o_tdata        (o_rx_client_tdata),
    .o_tkeep        (o_rx_client_tkeep),
    .o_tuser        (o_rx_client_tuser),
    .o_tlast        (o_rx_client_tlast),
    .o_credit       (rx_credit),
    .o_idle         (rx_out_idle),
    .o_invalid_count(rx_invalid_count),
    .o_range_count  (rx_range_count)
  );

endmodule

// =============================================================================
// asb_pas_top_sva.sv : handshake rules on the ports of asb_pas_top
// =============================================================================

module asb_pas_top_sva #(
  parameter int GROUP_BITS = 640,
  parameter int BYTES      = GROUP_BITS / 8
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_pclk,
  input logic                  i_presetn,
  input logic                  i_tx_client_tvalid,
  input logic                  o_tx_client_tready,
  input logic [GROUP_BITS-1:0] i_tx_client_tdata,
  input logic [     BYTES-1:0] i_tx_client_tkeep,
  input logic                  i_tx_client_tlast,
  input logic                  o_tx_line_tvalid,
  input logic                  i_tx_line_tready,
  input logic [GROUP_BITS-1:0] o_tx_line_tdata,
  input logic                  o_tx_line_tlast,
  input logic                  o_tx_line_tuser,
  input logic                  i_rx_line_tvalid,
  input logic                  o_rx_line_tready,
  input logic [GROUP_BITS-1:0] i_rx_line_tdata,
  input logic                  i_rx_line_tuser,
  input logic                  i_rx_line_tlast,
  input logic                  o_rx_client_tvalid,
  input logic                  i_rx_client_tready,
  input logic [GROUP_BITS-1:0] o_rx_client_tdata,
  input logic [     BYTES-1:0] o_rx_client_tkeep,
  input logic [           1:0] o_rx_client_tuser,
  input logic                  o_rx_client_tlast,
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [          11:0] i_paddr,
  input logic [          31:0] i_pwdata,
  input logic [           3:0] i_pstrb,
  input logic                  o_pready
);

  // ---------------------------------------------------------------------------
  // Payloads held with TVALID
  // ---------------------------------------------------------------------------
  logic [GROUP_BITS+BYTES:0] tx_client_beat;
  logic [GROUP_BITS+1:0]     tx_line_beat;
  logic [GROUP_BITS+1:0]     rx_line_beat;
  logic [GROUP_BITS+BYTES+2:0] rx_client_beat;

  assign tx_client_beat = {i_tx_client_tlast, i_tx_client_tkeep, i_tx_client_tdata};
  assign tx_line_beat   = {o_tx_line_tlast, o_tx_line_tuser, o_tx_line_tdata};
  assign rx_line_beat   = {i_rx_line_tlast, i_rx_line_tuser, i_rx_line_tdata};
  assign rx_client_beat = {o_rx_client_tlast, o_rx_client_tuser, o_rx_client_tkeep, o_rx_client_tdata};

  // TKEEP of a TLAST beat: bytes 0 to n - 1, at least byte 0
  function automatic logic keep_ok(input logic [BYTES-1:0] keep);
    return keep[0] && ((keep & (keep + 1'b1)) == '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit client stream, driven by the testbench
  // ---------------------------------------------------------------------------
  a_tx_client_hold  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_client_tvalid && !o_tx_client_tready |=> i_tx_client_tvalid && $stable(tx_client_beat));
  a_tx_client_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !i_tx_client_tvalid && !o_tx_client_tready);

  // ---------------------------------------------------------------------------
  // Transmit amplitude stream
  // ---------------------------------------------------------------------------
  a_tx_line_hold    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_line_tvalid && !i_tx_line_tready |=> o_tx_line_tvalid && $stable(tx_line_beat));
  a_tx_line_reset   : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_tx_line_tvalid);
  a_tx_line_user    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_line_tvalid && o_tx_line_tuser |-> o_tx_line_tlast);

  // ---------------------------------------------------------------------------
  // Receive amplitude stream, driven by the testbench
  // ---------------------------------------------------------------------------
  a_rx_line_hold    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_line_tvalid && !o_rx_line_tready |=> i_rx_line_tvalid && $stable(rx_line_beat));
  a_rx_line_reset   : assert property (@(posedge i_clk)
    !i_rst_n |-> !i_rx_line_tvalid && !o_rx_line_tready);

  // ---------------------------------------------------------------------------
  // Receive client stream
  // ---------------------------------------------------------------------------
  a_rx_client_hold  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_client_tvalid && !i_rx_client_tready |=> o_rx_client_tvalid && $stable(rx_client_beat));
  a_rx_client_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_rx_client_tvalid);
  a_rx_client_keep  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_client_tvalid |-> (o_rx_client_tlast ? keep_ok(o_rx_client_tkeep) : &o_rx_client_tkeep));
  a_rx_client_user  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_client_tvalid && o_rx_client_tuser[1] |-> o_rx_client_tlast);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_pready_access   : assert property (@(posedge i_pclk)
    o_pready |-> i_psel && i_penable);
  a_pready_reset    : assert property (@(posedge i_pclk)
    !i_presetn |-> !o_pready);
  a_apb_setup       : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    i_psel && !i_penable |=> i_psel && i_penable);
  a_apb_access      : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable
      && $stable({i_pwrite, i_paddr, i_pwdata, i_pstrb}));

endmodule

bind asb_pas_top asb_pas_top_sva #(
  .GROUP_BITS (GROUP_BITS),
  .BYTES      (BYTES)
) u_sva (.*);

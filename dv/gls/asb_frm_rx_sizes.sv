// =============================================================================
// asb_frm_rx_sizes.sv : aligner netlist of either size under the RTL name
// =============================================================================

// The netlists of the four-channel and the one-channel aligner are renamed
// asb_frm_rx_four and asb_frm_rx_one, so that one testbench can hold both.
module asb_frm_rx
  import asb_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic              i_valid,
  input  llr_bus_t          i_llr,

  input  map_e              i_map,
  input  logic [NUM_CH-1:0] i_rx_rst,
  input  logic [3:0]        i_sync_thr,
  input  logic [3:0]        i_lock_cnt,
  input  logic [3:0]        i_unlock_cnt,

  output logic              o_valid,
  output llr_bus_t          o_llr,
  output rx_tag_t           o_tag,
  output logic [NUM_CH-1:0] o_locked,
  output logic [NUM_CH-1:0] o_lof,
  output logic [NUM_CH-1:0] o_lock
);

  if (NUM_CH == 1) begin : g_one
    asb_frm_rx_one u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_llr        (i_llr),
      .i_map        (i_map),
      .i_rx_rst     (i_rx_rst),
      .i_sync_thr   (i_sync_thr),
      .i_lock_cnt   (i_lock_cnt),
      .i_unlock_cnt (i_unlock_cnt),
      .o_valid      (o_valid),
      .o_llr        (o_llr),
      .o_tag        (o_tag),
      .o_locked     (o_locked),
      .o_lof        (o_lof),
      .o_lock       (o_lock)
    );
  end else begin : g_four
    asb_frm_rx_four u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_llr        (i_llr),
      .i_map        (i_map),
      .i_rx_rst     (i_rx_rst),
      .i_sync_thr   (i_sync_thr),
      .i_lock_cnt   (i_lock_cnt),
      .i_unlock_cnt (i_unlock_cnt),
      .o_valid      (o_valid),
      .o_llr        (o_llr),
      .o_tag        (o_tag),
      .o_locked     (o_locked),
      .o_lof        (o_lof),
      .o_lock       (o_lock)
    );
  end

endmodule

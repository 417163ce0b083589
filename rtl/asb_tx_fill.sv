// =============================================================================
// asb_tx_fill.sv : line fill for slots without a superframe
// =============================================================================

module asb_tx_fill
  import asb_pkg::*;
  import asb_tx_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_step,
  output logic [INFO_BITS-1:0] o_bits
);

  logic [SCR_W-1:0] state_r;
  logic [SCR_W-1:0] state_nxt;

  always_comb begin
    for (int i = 0; i < SCR_W; i++) state_nxt[i] = ^(state_r & FILL_STEP[i]);
    for (int k = 0; k < INFO_BITS; k++) o_bits[k] = ^(state_r & FILL_OUT[k]);
  end

  // one step of 1,190 outputs for every line cycle built
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FILL_INIT;
    end else if (i_step) begin
      state_r <= state_nxt;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_state_live: assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
`endif
  // verilog_format: on

endmodule

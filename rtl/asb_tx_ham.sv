// =============================================================================
// asb_tx_ham.sv : extended Hamming (128,119) encoder, one word
// =============================================================================

module asb_tx_ham
  import asb_pkg::*;
  import asb_tx_pkg::*;
(
  input  logic [HAM_K-1:0] i_info,
  output logic [HAM_N-1:0] o_word
);

  logic [HAM_R-1:0] parity;

  always_comb begin
    for (int i = 0; i < HAM_R; i++) parity[i] = ^(i_info & HAM_MASK[i]);
  end

  assign o_word = {^(i_info & HAM_ALL_MASK), parity, i_info};

endmodule

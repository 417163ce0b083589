// =============================================================================
// asb_clk_gate.sv : latch-based clock gate
// =============================================================================

module asb_clk_gate (
  input  logic i_clk,
  input  logic i_en,
  input  logic i_test_en,
  output logic o_clk
);

  logic en_latch;

  // transparent while the clock is low
  always_latch begin
    if (!i_clk) en_latch = i_en || i_test_en;
  end

  assign o_clk = i_clk && en_latch;

endmodule

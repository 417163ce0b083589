// =============================================================================
// asb_syn_calc.sv : row syndromes of the emitted rows
// =============================================================================

module asb_syn_calc
  import asb_pkg::*;
  import asb_syn_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // emitted rows
  input syn_tick_t                                   i_tick,
  input logic      [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_rows,

  // row syndromes of the emitted rows, and the tick one cycle later
  output logic      [MAX_ROWS_TICK-1:0][SYN_W-1:0] o_syn,
  output syn_tick_t                                o_tick
);

  // ---------------------------------------------------------------------------
  // Row syndromes
  // ---------------------------------------------------------------------------
  // The syndromes are registered in the store, one copy for each bank, which
  // selects the lane of its bank ahead of its register.
  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      for (int j = 0; j < SYN_W; j++) o_syn[k][j] = ^(i_rows[k] & ROW_MASK[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Tick of the syndrome stage
  // ---------------------------------------------------------------------------
  syn_tick_t tick_r;

  always_ff @(posedge i_clk) begin
    tick_r <= i_tick;
    if (!i_rst_n) tick_r.valid <= 1'b0;
  end

  assign o_tick = tick_r;

endmodule

// =============================================================================
// asb_inv_taps.sv : delayed nonzero flags for the invariant checkers
// =============================================================================

module asb_inv_taps #(
  parameter int NZ_W = 1
) (
  input  logic            i_clk,
  input  logic [NZ_W-1:0] i_nz
);

  // The checkers read the flags of two and three cycles back only at the
  // start of a group decode and at a program verdict, so the history is kept
  // here rather than read into Python on every cycle.
  logic [NZ_W-1:0] nz_d1;
  logic [NZ_W-1:0] nz_d2;
  logic [NZ_W-1:0] nz_d3;

  always_ff @(posedge i_clk) begin
    nz_d1 <= i_nz;
    nz_d2 <= nz_d1;
    nz_d3 <= nz_d2;
  end

endmodule

bind asb_top asb_inv_taps #(
  .NZ_W ($bits(u_syn.o_nz))
) u_inv_taps (
  .i_clk (i_clk),
  .i_nz  (u_syn.o_nz)
);

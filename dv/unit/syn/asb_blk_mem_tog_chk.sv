// =============================================================================
// asb_blk_mem_tog_chk.sv : toggle array address range check
// =============================================================================

// The toggle arrays of 44 and 33 rows sit on 64-row macros, which store and
// return any 6-bit address. An access past an array's own rows would pass
// unnoticed in simulation, so it is flagged here.
module asb_blk_mem_tog_chk (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic [1:0] i_en,
  input  logic [5:0] i_addr_lo,
  input  logic [5:0] i_addr_hi
);

  // rows of the arrays of slots 0 to 3 and of slots 4 to 6
  localparam int LO_ROWS = 44;
  localparam int HI_ROWS = 33;

  a_lo_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en[0] |-> (int'(i_addr_lo) < LO_ROWS));

  a_hi_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en[1] |-> (int'(i_addr_hi) < HI_ROWS));

endmodule

bind asb_blk_mem_tog asb_blk_mem_tog_chk u_chk (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_en      ({g_half[1].en, g_half[0].en}),
  .i_addr_lo (g_half[0].addr),
  .i_addr_hi (g_half[1].addr)
);

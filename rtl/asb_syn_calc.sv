// =============================================================================
// asb_syn_calc.sv : row syndromes of the emitted rows
// =============================================================================

module asb_syn_calc
  import asb_pkg::*;
  import asb_syn_pkg::*;
(
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,

  // emitted rows
  input  syn_tick_t                                i_tick,
  input  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0]   i_rows,

  // row syndromes, one cycle later
  output syn_tick_t                                o_tick,
  output logic [MAX_ROWS_TICK-1:0][SYN_W-1:0]      o_syn
);

  // ---------------------------------------------------------------------------
  // Row syndromes, partial sums then final sum
  // ---------------------------------------------------------------------------
  logic [MAX_ROWS_TICK-1:0][SYN_W-1:0][SYN_CHUNKS-1:0] part;
  logic [MAX_ROWS_TICK-1:0][SYN_W-1:0][SYN_CHUNKS-1:0] part_r;
  syn_tick_t                                           tick_r;

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      for (int j = 0; j < SYN_W; j++) begin
        for (int h = 0; h < SYN_CHUNKS; h++) begin
          part[k][j][h] = ^(i_rows[k][CHUNK_BITS*h +: CHUNK_BITS] & ROW_MASK[j][CHUNK_BITS*h +: CHUNK_BITS]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_r <= part;
    tick_r <= i_tick;
    if (!i_rst_n) tick_r.valid <= 1'b0;
  end

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      for (int j = 0; j < SYN_W; j++) o_syn[k][j] = ^part_r[k][j];
    end
  end

  assign o_tick = tick_r;

endmodule

// =============================================================================
// asb_syn_calc.sv : row syndromes and column accumulator terms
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
  input  logic [MAX_ROWS_TICK-1:0][SYN_W-1:0]      i_pos,

  // accumulator terms of the same cycle: rows of set columns and their P(r)
  output logic                                     o_acc_valid,
  output ch_t                                      o_acc_ch,
  output logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0]   o_acc_rows,
  output logic [MAX_ROWS_TICK-1:0][SYN_W-1:0]      o_acc_pos,

  // row syndromes, one cycle later
  output syn_tick_t                                o_tick,
  output logic [MAX_ROWS_TICK-1:0][SYN_W-1:0]      o_syn
);

  logic [MAX_ROWS_TICK-1:0] row_en;

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) row_en[k] = i_tick.valid && i_tick.row_valid[k] && i_tick.wr;
  end

  // ---------------------------------------------------------------------------
  // Column terms, summed per codeword inside the store banks
  // ---------------------------------------------------------------------------
  assign o_acc_valid = i_tick.valid && (|row_en);
  assign o_acc_ch    = i_tick.ch;
  assign o_acc_pos   = i_pos;

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) o_acc_rows[k] = i_rows[k] & {ROW_BITS{row_en[k]}};
  end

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

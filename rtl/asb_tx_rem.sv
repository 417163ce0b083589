// =============================================================================
// asb_tx_rem.sv : staircase column remainders, one slice of columns
// =============================================================================

module asb_tx_rem
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int COLS  = 30,
  parameter int LANES = 3
) (
  input  logic                         i_clk,
  input  logic                         i_en,
  input  logic                         i_first,
  input  logic                         i_last,
  input  logic [CHUNK_W-1:0]           i_chunk,
  input  logic [  LANES-1:0]           i_lane_valid,
  input  logic [  LANES-1:0][COLS-1:0] i_bits,
  input  rem_t [  LANES-1:0]           i_term,
  input  rem_t [  LANES-1:0]           i_next_head,
  output rem_t [  LANES-1:0]           o_head
);

  // The current block accumulates its column terms here. At the end of a
  // block the sums move to the previous-block register, which then shifts
  // one column per encoded row so its head always matches the next row.
  rem_t acc_r   [      COLS];
  rem_t prev_r  [      COLS];
  rem_t prev_ext[COLS+LANES];
  rem_t acc_nxt [      COLS];
  rem_t shifted [      COLS];

  always_comb begin
    for (int c = 0; c < COLS; c++) prev_ext[c] = prev_r[c];
    for (int l = 0; l < LANES; l++) prev_ext[COLS+l] = i_next_head[l];
  end

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      acc_nxt[c] = i_first ? '0 : acc_r[c];
      for (int l = 0; l < LANES; l++) begin
        if (i_lane_valid[l] && i_bits[l][c]) acc_nxt[c] = acc_nxt[c] ^ i_term[l];
      end
      shifted[c] = prev_ext[c+1];
      for (int k = 2; k <= LANES; k++) begin
        if (i_chunk == CHUNK_W'(k)) shifted[c] = prev_ext[c+k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int c = 0; c < COLS; c++) begin
        acc_r[c]  <= acc_nxt[c];
        prev_r[c] <= i_last ? acc_nxt[c] : shifted[c];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) o_head[l] = prev_r[l];
  end

endmodule

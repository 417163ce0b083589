// =============================================================================
// asb_egress_popcnt.sv : toggle count of one readout tick
// =============================================================================

module asb_egress_popcnt
  import asb_pkg::*;
(
  input  logic                                   i_clk,
  input  logic [MAX_ROWS_TICK-1:0]               i_valid,
  input  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_tog,
  output logic [       CORR_W-1:0]               o_count
);

  localparam int CHUNK_W = 32;
  localparam int CHUNKS = (ROW_BITS + CHUNK_W - 1) / CHUNK_W;  // 16
  localparam int PAD_W = CHUNKS * CHUNK_W;

  typedef logic [$clog2(CHUNK_W+1)-1:0] chunk_cnt_t;
  typedef logic [$clog2(ROW_BITS+1)-1:0] row_cnt_t;

  chunk_cnt_t [MAX_ROWS_TICK-1:0][CHUNKS-1:0] chunk_r;
  row_cnt_t   [MAX_ROWS_TICK-1:0]             row_r;

  // chunk counts
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < MAX_ROWS_TICK; r++) begin
      logic [PAD_W-1:0] padded;
      padded = PAD_W'(i_tog[r]);
      for (int c = 0; c < CHUNKS; c++) begin
        chunk_r[r][c] <= i_valid[r] ? chunk_cnt_t'($countones(padded[c*CHUNK_W +: CHUNK_W])) : '0;
      end
    end
  end

  // row sums
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < MAX_ROWS_TICK; r++) begin
      row_cnt_t sum;
      sum = '0;
      for (int c = 0; c < CHUNKS; c++) sum += row_cnt_t'(chunk_r[r][c]);
      row_r[r] <= sum;
    end
  end

  // tick sum
  always_ff @(posedge i_clk) begin
    o_count <= CORR_W'(row_r[0]) + CORR_W'(row_r[1]) + CORR_W'(row_r[2]);
  end

endmodule

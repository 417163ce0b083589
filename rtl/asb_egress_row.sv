// =============================================================================
// asb_egress_row.sv : readout row correction and descrambling
// =============================================================================

module asb_egress_row
  import asb_pkg::*;
(
  input  logic                i_clk,
  input  logic [ROW_BITS-1:0] i_data,
  input  logic [ROW_BITS-1:0] i_tog,
  input  logic [   ROW_W-1:0] i_row,
  input  logic [   BLK_W-1:0] i_blk,
  output logic [ROW_INFO-1:0] o_bits
);

  // ---------------------------------------------------------------------------
  // Scrambler tables
  // ---------------------------------------------------------------------------
  // The generator is linear, so the sequence of row R is the sequence of the
  // fixed part of the start state XOR one basis sequence per set bit of R.
  function automatic logic [ROW_INFO-1:0] scr_seq(logic [30:0] init);
    logic [30:0] state;
    logic        out;
    state = init;
    for (int k = 0; k < ROW_INFO; k++) begin
      out        = state[30] ^ state[27];
      scr_seq[k] = out;
      state      = {state[29:0], out};
    end
  endfunction

  function automatic logic [SF_ROW_W-1:0][ROW_INFO-1:0] scr_basis();
    for (int i = 0; i < SF_ROW_W; i++) begin
      scr_basis[i] = scr_seq(31'(1) << (12 + i));
    end
  endfunction

  localparam logic [ROW_INFO-1:0] SCR_BASE = scr_seq({SCR_INIT_HI, 12'h000, SCR_INIT_LO});
  localparam logic [SF_ROW_W-1:0][ROW_INFO-1:0] SCR_BASIS = scr_basis();

  // ---------------------------------------------------------------------------
  // Superframe row and sequence
  // ---------------------------------------------------------------------------
  logic [SF_ROW_W-1:0] sf_row;
  logic [ROW_INFO-1:0] scr;

  // R = 510 blk + row
  assign sf_row = ({i_blk, 9'd0} - {8'd0, i_blk, 1'b0}) + SF_ROW_W'(i_row);

  always_comb begin
    scr = SCR_BASE;
    for (int i = 0; i < SF_ROW_W; i++) begin
      if (sf_row[i]) scr ^= SCR_BASIS[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected and descrambled information columns
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    o_bits <= i_data[ROW_INFO-1:0] ^ i_tog[ROW_INFO-1:0] ^ scr;
  end

  // parity columns are dropped here
  logic unused_parity;
  assign unused_parity = ^{i_data[ROW_BITS-1:ROW_INFO], i_tog[ROW_BITS-1:ROW_INFO]};

endmodule

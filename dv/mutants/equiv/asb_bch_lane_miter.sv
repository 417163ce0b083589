// =============================================================================
// asb_bch_lane_miter.sv : component decoder lane against its faulty copy
// =============================================================================

module asb_bch_lane_miter
  import asb_pkg::*;
  import asb_bch_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_valid,
  input  logic [CW_HI_W-1:0]  i_hi,
  input  logic [SYN_W-1:0]    i_syn,
  input  logic                i_snap_en,
  input  logic [BLK_ROWS-1:0] i_snap_zero
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, then free
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = i_rst_n && !init_r;

  // ---------------------------------------------------------------------------
  // Product and fault
  // ---------------------------------------------------------------------------
  logic                        valid    [2];
  logic [CW_HI_W-1:0]          hi       [2];
  logic                        accept   [2];
  logic                        fail     [2];
  logic                        reject   [2];
  logic [1:0]                  nerr     [2];
  logic [BCH_T-1:0][POS_W-1:0] pos      [2];

  asb_bch_lane u_gold (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_valid     (i_valid),
    .i_hi        (i_hi),
    .i_syn       (i_syn),
    .i_snap_en   (i_snap_en),
    .i_snap_zero (i_snap_zero),
    .o_valid     (valid[0]),
    .o_hi        (hi[0]),
    .o_accept    (accept[0]),
    .o_fail      (fail[0]),
    .o_reject    (reject[0]),
    .o_nerr      (nerr[0]),
    .o_pos       (pos[0])
  );

  asb_bch_lane_fault u_fault (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_valid     (i_valid),
    .i_hi        (i_hi),
    .i_syn       (i_syn),
    .i_snap_en   (i_snap_en),
    .i_snap_zero (i_snap_zero),
    .o_valid     (valid[1]),
    .o_hi        (hi[1]),
    .o_accept    (accept[1]),
    .o_fail      (fail[1]),
    .o_reject    (reject[1]),
    .o_nerr      (nerr[1]),
    .o_pos       (pos[1])
  );

  // ---------------------------------------------------------------------------
  // Equal ports, the positions as a set because their order is free
  // ---------------------------------------------------------------------------
  logic same_ctl;
  logic same_pos;

  assign same_ctl = (valid[0] == valid[1]) && (!valid[0] || (hi[0] == hi[1]))
                    && (accept[0] == accept[1]) && (fail[0] == fail[1])
                    && (reject[0] == reject[1]) && (nerr[0] == nerr[1]);

  always_comb begin
    same_pos = 1'b1;
    for (int i = 0; i < BCH_T; i++) begin
      logic in_fault;
      logic in_gold;
      in_fault = 1'b0;
      in_gold  = 1'b0;
      for (int j = 0; j < BCH_T; j++) begin
        if ((j < int'(nerr[1])) && (pos[1][j] == pos[0][i])) in_fault = 1'b1;
        if ((j < int'(nerr[0])) && (pos[0][j] == pos[1][i])) in_gold = 1'b1;
      end
      if ((i < int'(nerr[0])) && !in_fault) same_pos = 1'b0;
      if ((i < int'(nerr[1])) && !in_gold) same_pos = 1'b0;
      if ((i >= int'(nerr[0])) && (pos[0][i] != '0)) same_pos = 1'b0;
      if ((i >= int'(nerr[1])) && (pos[1][i] != '0)) same_pos = 1'b0;
    end
  end

  // Stage state of both copies: equal, except that the fault may hold the
  // third root of the cubic in place of the first, which swaps locators 0 and 2
  logic same_valid;
  logic same_st1;
  logic same_st2;
  logic same_st3;
  logic same_hi;

  assign same_valid = (u_gold.valid1_r == u_fault.valid1_r) && (u_gold.valid2_r == u_fault.valid2_r)
                      && (u_gold.valid3_r == u_fault.valid3_r) && (u_gold.valid4_r == u_fault.valid4_r);
  assign same_st1   = !u_gold.valid1_r || (u_gold.st1_r == u_fault.st1_r);
  assign same_hi    = !u_gold.valid4_r || (u_gold.o_hi == u_fault.o_hi);

  always_comb begin
    logic rest2;
    logic rest3;
    logic plain;
    logic swapped;
    rest2    = (u_gold.st2_r.hi == u_fault.st2_r.hi) && (u_gold.st2_r.idle == u_fault.st2_r.idle)
               && (u_gold.st2_r.deg1 == u_fault.st2_r.deg1) && (u_gold.st2_r.ok == u_fault.st2_r.ok)
               && (u_gold.st2_r.scale == u_fault.st2_r.scale) && (u_gold.st2_r.offset == u_fault.st2_r.offset)
               && (u_gold.st2_r.u1 == u_fault.st2_r.u1);
    same_st2 = !u_gold.valid2_r
               || (rest2 && ((u_fault.st2_r.u0 == u_gold.st2_r.u0)
                             || (!u_gold.st2_r.deg1
                                 && (u_fault.st2_r.u0 == (u_gold.st2_r.u0 ^ u_gold.st2_r.u1)))));

    rest3    = (u_gold.st3_r.hi == u_fault.st3_r.hi) && (u_gold.st3_r.idle == u_fault.st3_r.idle)
               && (u_gold.st3_r.deg1 == u_fault.st3_r.deg1) && (u_gold.st3_r.ok == u_fault.st3_r.ok);
    plain    = (u_gold.st3_r.found == u_fault.st3_r.found) && (u_gold.st3_r.zero == u_fault.st3_r.zero)
               && (u_gold.st3_r.hit == u_fault.st3_r.hit) && (u_gold.st3_r.idx == u_fault.st3_r.idx);
    swapped  = !u_gold.st3_r.deg1
               && (u_gold.st3_r.found == {u_fault.st3_r.found[0], u_fault.st3_r.found[1], u_fault.st3_r.found[2]})
               && (u_gold.st3_r.zero == {u_fault.st3_r.zero[0], u_fault.st3_r.zero[1], u_fault.st3_r.zero[2]})
               && (u_gold.st3_r.hit == {u_fault.st3_r.hit[0], u_fault.st3_r.hit[1], u_fault.st3_r.hit[2]})
               && (u_gold.st3_r.idx[0] == u_fault.st3_r.idx[2]) && (u_gold.st3_r.idx[1] == u_fault.st3_r.idx[1])
               && (u_gold.st3_r.idx[2] == u_fault.st3_r.idx[0]);
    same_st3 = !u_gold.valid3_r || (rest3 && (plain || swapped));
  end

  // The roots of an accepted cubic are distinct and nonzero and the scale is
  // nonzero, so at most one locator is zero (the lane's own assertions).
  logic roots_distinct;
  logic one_zero;

  assign roots_distinct = !(u_gold.valid2_r && u_gold.st2_r.ok && !u_gold.st2_r.deg1)
                          || ((u_gold.st2_r.u0 != '0) && (u_gold.st2_r.u1 != '0)
                              && (u_gold.st2_r.u0 != u_gold.st2_r.u1) && (u_gold.st2_r.scale != '0));
  assign one_zero       = !(u_gold.valid3_r && u_gold.st3_r.ok && !u_gold.st3_r.deg1)
                          || ((u_gold.st3_r.zero & (u_gold.st3_r.zero - 1'b1)) == '0);

  f_roots : assert property (@(posedge i_clk) !rst_n || (roots_distinct && one_zero));
  f_same  : assert property (@(posedge i_clk) !rst_n || (same_ctl && same_pos));
  f_state : assert property (@(posedge i_clk) !rst_n || (same_valid && same_st1 && same_st2 && same_st3
                                                         && same_hi));

endmodule

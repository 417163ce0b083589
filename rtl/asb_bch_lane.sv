// =============================================================================
// asb_bch_lane.sv : one pipelined t=3 BCH component decoder
// =============================================================================

module asb_bch_lane
  import asb_pkg::*;
  import asb_bch_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic               i_valid,
  input logic [CW_HI_W-1:0] i_hi,
  input logic [  SYN_W-1:0] i_syn,

  // zero flags of the crossing group, aligned with stage 3
  input logic                i_snap_en,
  input logic [BLK_ROWS-1:0] i_snap_zero,

  output logic                          o_valid,
  output logic [CW_HI_W-1:0]            o_hi,
  output logic                          o_accept,
  output logic                          o_fail,
  output logic                          o_reject,
  output logic [ NERR_W-1:0]            o_nerr,
  output logic [  BCH_T-1:0][POS_W-1:0] o_pos
);

  localparam int SNAP_W = 1 << (POS_W - 1);

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CW_HI_W-1:0] hi;
    gf_t                s1;
    gf_t                d;   // S1^3 + S3
    gf_t                e;   // S1^5 + S5
    gf_t                de;
  } st1_t;

  // locators z = scale * u + offset, the third u being u0 + u1
  typedef struct packed {
    logic [CW_HI_W-1:0] hi;
    logic               idle;    // zero syndrome
    logic               deg1;
    logic               ok;
    gf_t                scale;
    gf_t                offset;
    gf_t                u0;
    gf_t                u1;
  } st2_t;

  typedef struct packed {
    logic [CW_HI_W-1:0]          hi;
    logic                        idle;
    logic                        deg1;
    logic                        ok;
    logic [BCH_T-1:0]            found;
    logic [BCH_T-1:0]            zero;
    logic [BCH_T-1:0]            hit;
    logic [BCH_T-1:0][POS_W-1:0] idx;
  } st3_t;

  logic valid1_r;
  logic valid2_r;
  logic valid3_r;
  logic valid4_r;
  st1_t st1_nxt;
  st1_t st1_r;
  st2_t st2_nxt;
  st2_t st2_r;
  st3_t st3_nxt;
  st3_t st3_r;

  // ---------------------------------------------------------------------------
  // Stage 1: D and E of the projective solution
  // ---------------------------------------------------------------------------
  gf_t  syn1;
  gf_t  syn3;
  gf_t  syn5;
  gf_t  syn1_p3;
  gf_t  syn1_p5;

  assign syn1    = i_syn[GF_M-1:0];
  assign syn3    = i_syn[2*GF_M-1:GF_M];
  assign syn5    = i_syn[3*GF_M-1:2*GF_M];
  assign syn1_p3 = gf_mul(gf_lin(POW2, syn1), syn1);
  assign syn1_p5 = gf_mul(gf_lin(POW4, syn1), syn1);

  always_comb begin
    st1_nxt.hi = i_hi;
    st1_nxt.s1 = syn1;
    st1_nxt.d  = syn1_p3 ^ syn3;
    st1_nxt.e  = syn1_p5 ^ syn5;
    st1_nxt.de = gf_mul(st1_nxt.d, st1_nxt.e);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: one inversion, then the roots of the normalized cubic
  // ---------------------------------------------------------------------------
  // The locator z^3 + S1 z^2 + (N/D) z + sigma3 becomes y^3 + (E/D) y + D with
  // z = y + S1, and y = sqrt(E/D) u gives u^3 + u + k with k = D^4 Y^3, where
  // Y = (DE)^(-1/2). With E = 0 the roots are y = D^(1/3) times 1, w, w^2.
  gf_t      inv_sqrt_de;
  gf_t      k_num;
  gf_t      k;
  gf_ent_t  cube_root;
  cub_ent_t cubic_roots;

  assign inv_sqrt_de = INV_SQRT[st1_r.de];
  assign k_num       = gf_mul(gf_lin(POW4, st1_r.d), gf_lin(SQRT, st1_r.de));
  assign k           = gf_mul(k_num, gf_lin(POW4, inv_sqrt_de));
  assign cube_root   = CUBE_ROOT[st1_r.d];
  assign cubic_roots = CUBIC[k];

  always_comb begin
    st2_nxt.hi     = st1_r.hi;
    st2_nxt.idle   = 1'b0;
    st2_nxt.deg1   = 1'b0;
    st2_nxt.ok     = cubic_roots.ok;
    st2_nxt.scale  = gf_mul(st1_r.e, inv_sqrt_de);
    st2_nxt.offset = st1_r.s1;
    st2_nxt.u0     = cubic_roots.u0;
    st2_nxt.u1     = cubic_roots.u1;

    if (st1_r.d == '0) begin
      // S3 = S1^3: one error at S1 when S5 = S1^5, nothing when S1 = 0 too
      st2_nxt.idle   = (st1_r.s1 == '0) && (st1_r.e == '0);
      st2_nxt.deg1   = 1'b1;
      st2_nxt.ok     = (st1_r.s1 != '0) && (st1_r.e == '0);
      st2_nxt.scale  = st1_r.s1;
      st2_nxt.offset = '0;
      st2_nxt.u0     = gf_t'(1);
      st2_nxt.u1     = OMEGA;
    end else if (st1_r.e == '0) begin
      st2_nxt.ok    = cube_root.ok;
      st2_nxt.scale = cube_root.val;
      st2_nxt.u0    = gf_t'(1);
      st2_nxt.u1    = OMEGA;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: locators, bit indices and the snapshot test
  // ---------------------------------------------------------------------------
  gf_t                   p0;
  gf_t                   p1;
  gf_t      [ BCH_T-1:0] z;
  log_ent_t [ BCH_T-1:0] log_ent;
  logic     [SNAP_W-1:0] snap_zero;

  assign p0        = gf_mul(st2_r.scale, st2_r.u0);
  assign p1        = gf_mul(st2_r.scale, st2_r.u1);
  assign z[0]      = p0 ^ st2_r.offset;
  assign z[1]      = p1 ^ st2_r.offset;
  assign z[2]      = p0 ^ p1 ^ st2_r.offset;
  assign snap_zero = SNAP_W'(i_snap_zero);

  always_comb begin
    st3_nxt.hi   = st2_r.hi;
    st3_nxt.idle = st2_r.idle;
    st3_nxt.deg1 = st2_r.deg1;
    st3_nxt.ok   = st2_r.ok;
    for (int r = 0; r < BCH_T; r++) begin
      log_ent[r]       = LOG_INDEX[z[r]];
      st3_nxt.found[r] = log_ent[r].ok;
      st3_nxt.idx[r]   = log_ent[r].idx;
      st3_nxt.zero[r]  = (z[r] == '0);
      st3_nxt.hit[r]   = i_snap_en && log_ent[r].ok && !log_ent[r].idx[POS_W-1] && snap_zero[log_ent[r].idx[POS_W-2:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: decision and compaction
  // ---------------------------------------------------------------------------
  // A zero locator is the root of z (z^2 + S1 z + sigma2), sigma3 = 0, so the
  // locator has degree 2 and the other two roots are the errors.
  logic                         good;
  logic                         hit;
  logic                         accept;
  logic [NERR_W-1:0]            nerr;
  logic [ BCH_T-1:0][POS_W-1:0] pos;

  always_comb begin
    if (st3_r.deg1) begin
      good = st3_r.ok && st3_r.found[0];
      hit  = st3_r.hit[0];
      nerr = NERR_W'(1);
      pos  = {{(BCH_T - 1) * POS_W{1'b0}}, st3_r.idx[0]};
    end else begin
      good = st3_r.ok && &(st3_r.found | st3_r.zero);
      hit  = |st3_r.hit;
      nerr = (|st3_r.zero) ? NERR_W'(2) : NERR_W'(3);
      if (st3_r.zero[0]) begin
        pos = {{POS_W{1'b0}}, st3_r.idx[2], st3_r.idx[1]};
      end else if (st3_r.zero[1]) begin
        pos = {{POS_W{1'b0}}, st3_r.idx[2], st3_r.idx[0]};
      end else if (st3_r.zero[2]) begin
        pos = {{POS_W{1'b0}}, st3_r.idx[1], st3_r.idx[0]};
      end else begin
        pos = st3_r.idx;
      end
    end
  end

  assign accept = valid3_r && !st3_r.idle && good && !hit;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      o_accept <= 1'b0;
      o_fail   <= 1'b0;
      o_reject <= 1'b0;
      o_nerr   <= '0;
      o_pos    <= '0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      o_accept <= accept;
      o_fail   <= valid3_r && !st3_r.idle && !good;
      o_reject <= valid3_r && !st3_r.idle && good && hit;
      o_nerr   <= accept ? nerr : '0;
      o_pos    <= accept ? pos : '0;
    end
  end

  // data loads only behind a valid lane
  always_ff @(posedge i_clk) begin
    if (i_valid) st1_r <= st1_nxt;
    if (valid1_r) st2_r <= st2_nxt;
    if (valid2_r) st3_r <= st3_nxt;
    if (valid3_r) o_hi <= st3_r.hi;
  end

  assign o_valid = valid4_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // distinct roots, so at most one is zero
  a_roots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid2_r && st2_r.ok && !st2_r.deg1 |-> (z[0] != z[1]) && (z[0] != z[2]) && (z[1] != z[2]));

  // verilog_format: off
  a_one_zero_root : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid3_r && st3_r.ok && !st3_r.deg1 |-> $onehot0(st3_r.zero));
  // verilog_format: on

  a_idle_not_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid3_r && st3_r.idle |-> !st3_r.ok);
`endif

endmodule

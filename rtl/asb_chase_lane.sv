// =============================================================================
// asb_chase_lane.sv : Chase decoder of one Hamming word
// =============================================================================

module asb_chase_lane
  import asb_pkg::*;
  import asb_chase_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_valid,
  input  llr_t [     HAM_N-1:0] i_llr,
  output logic [     HAM_K-1:0] o_info,
  output logic [FLIP_CNT_W-1:0] o_flips
);

  // o_flips leaves one cycle ahead of o_info, so that the caller can add the
  // ten lanes in the last cycle. The data registers load in every cycle, and
  // i_rst_n and i_valid only qualify the assertions.

  // verilog_format: off
  localparam int REL_DLY  = 5;                           // cycles 1 to 5
  localparam int INFO_DLY = 8;                           // cycles 1 to 8
  localparam int SYN_DLY  = 4;                           // cycles 1 to 4
  localparam int IDX_DLY  = 5;                           // cycles 4 to 8
  // verilog_format: on

  typedef struct packed {
    logic                valid;
    logic [METRIC_W-1:0] metric;
    logic                fix;
    idx_t                pos;
    logic [LRP-1:0]      pattern;
  } cand_t;

  typedef struct packed {
    logic           valid;
    logic           fix;
    idx_t           pos;
    logic [LRP-1:0] pattern;
  } win_t;

  function automatic cand_t pick(cand_t lower, cand_t upper);
    if (lower.valid && (!upper.valid || lower.metric <= upper.metric)) begin
      pick = lower;
    end else begin
      pick = upper;
    end
  endfunction

  logic  [     HAM_N-1:0][REL_W-1:0]            rel;
  logic  [     HAM_N-1:0]                       hard;
  syn_t                                         hard_syn;
  logic                                         hard_par;

  logic  [   REL_DLY-1:0][HAM_N-1:0][REL_W-1:0] rel_r;
  logic  [  INFO_DLY-1:0][HAM_K-1:0]            info_r;
  syn_t  [   SYN_DLY-1:0]                       syn_r;
  logic  [   SYN_DLY-1:0]                       par_r;

  list_t                                        lrp_list;
  logic  [       LRP-1:0][REL_W-1:0]            q_rel_r;
  syn_t  [       LRP-1:0]                       q_col_r;
  idx_t  [   IDX_DLY-1:0][  LRP-1:0]            q_idx_r;

  syn_t  [  PATTERNS-1:0]                       pat_syn;
  logic  [  PATTERNS-1:0]                       pat_par;
  logic  [  PATTERNS-1:0][SUM_W-1:0]            pat_sum;
  syn_t  [  PATTERNS-1:0]                       pat_syn_r;
  logic  [  PATTERNS-1:0]                       pat_par_r;
  logic  [  PATTERNS-1:0][SUM_W-1:0]            pat_sum_r;

  logic  [  SYN_VALS-1:0][REL_W-1:0]            rel_by_syn;
  cand_t [  PATTERNS-1:0]                       cand;
  cand_t [  PATTERNS-1:0]                       cand_r;
  cand_t [PATTERNS/4-1:0]                       semi;
  cand_t [PATTERNS/4-1:0]                       semi_r;
  cand_t                                        low_half;
  cand_t                                        high_half;
  logic                                         low_first;
  win_t                                         best;
  win_t                                         best_r;
  logic  [FLIP_CNT_W-1:0]                       flips_r;

  logic  [     HAM_K-1:0]                       mask;

  // ---------------------------------------------------------------------------
  // Cycle 1: hard decisions, reliabilities, hard syndrome
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < HAM_N; t++) begin
      hard[t] = i_llr[t][LLR_W-1];
      rel[t]  = hard[t] ? REL_W'(-i_llr[t]) : REL_W'(i_llr[t]);
    end
  end

  always_comb begin
    hard_syn = '0;
    for (int t = 0; t < HAM_N; t++) begin
      if (hard[t]) hard_syn = hard_syn ^ COLUMN[t];
    end
    hard_par = ^hard;
  end

  asb_chase_lrp u_lrp (
    .i_clk (i_clk),
    .i_rel (rel),
    .o_list(lrp_list)
  );

  always_ff @(posedge i_clk) begin
    rel_r  <= {rel_r[REL_DLY-2:0], rel};
    info_r <= {info_r[INFO_DLY-2:0], hard[HAM_K-1:0]};
    syn_r  <= {syn_r[SYN_DLY-2:0], hard_syn};
    par_r  <= {par_r[SYN_DLY-2:0], hard_par};
  end

  // ---------------------------------------------------------------------------
  // Cycle 4: last merge level, columns of the four positions
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LRP; i++) begin
      q_rel_r[i]    <= lrp_list[i].rel;
      q_idx_r[0][i] <= lrp_list[i].idx;
      q_col_r[i]    <= COLUMN[lrp_list[i].idx];
    end
    q_idx_r[IDX_DLY-1:1] <= q_idx_r[IDX_DLY-2:0];
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: syndrome, parity and flipped reliability of each test pattern
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < PATTERNS; k++) begin
      pat_syn[k] = syn_r[SYN_DLY-1];
      pat_par[k] = par_r[SYN_DLY-1];
      pat_sum[k] = '0;
      for (int i = 0; i < LRP; i++) begin
        if (k[i]) begin
          pat_syn[k] = pat_syn[k] ^ q_col_r[i];
          pat_par[k] = !pat_par[k];
          pat_sum[k] = pat_sum[k] + SUM_W'(q_rel_r[i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pat_syn_r <= pat_syn;
    pat_par_r <= pat_par;
    pat_sum_r <= pat_sum;
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: SEC-DED decision and metric of each candidate
  // ---------------------------------------------------------------------------
  // A correction that undoes a flip of the same pattern is costed as if it
  // added a bit. That pattern then loses to the pattern without the flip,
  // which gives the same word at a lower metric or lower number.
  always_comb begin
    for (int s = 0; s < SYN_VALS; s++) begin
      rel_by_syn[s] = FIX[s].ok ? rel_r[REL_DLY-1][FIX[s].pos] : '0;
    end
  end

  always_comb begin
    for (int k = 0; k < PATTERNS; k++) begin
      cand[k].pattern = LRP'(k);
      cand[k].pos     = FIX[pat_syn_r[k]].pos;
      cand[k].fix     = pat_par_r[k];
      cand[k].valid   = pat_par_r[k] ? FIX[pat_syn_r[k]].ok : (pat_syn_r[k] == '0);
      cand[k].metric  = METRIC_W'(pat_sum_r[k]);
      if (pat_par_r[k]) begin
        cand[k].metric = cand[k].metric + METRIC_W'(rel_by_syn[pat_syn_r[k]]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r <= cand;
  end

  // ---------------------------------------------------------------------------
  // Cycles 7 and 8: least metric, ties to the lower pattern
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < PATTERNS / 4; g++) begin
      semi[g] = pick(pick(cand_r[4*g], cand_r[4*g+1]), pick(cand_r[4*g+2], cand_r[4*g+3]));
    end
  end

  always_comb begin
    low_half  = pick(semi_r[0], semi_r[1]);
    high_half = pick(semi_r[2], semi_r[3]);
    low_first = low_half.valid && (!high_half.valid || low_half.metric <= high_half.metric);
    if (low_first) begin
      best = '{valid: low_half.valid, fix: low_half.fix, pos: low_half.pos, pattern: low_half.pattern};
    end else begin
      best = '{valid: high_half.valid, fix: high_half.fix, pos: high_half.pos, pattern: high_half.pattern};
    end
  end

  always_ff @(posedge i_clk) begin
    semi_r  <= semi;
    best_r  <= best;
    flips_r <= best.valid ? FLIP_CNT_W'($countones(best.pattern)) + FLIP_CNT_W'(best.fix) : '0;
  end

  // ---------------------------------------------------------------------------
  // Cycle 9: chosen word
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < HAM_K; j++) begin
      mask[j] = best_r.fix && (best_r.pos == idx_t'(j));
      for (int i = 0; i < LRP; i++) begin
        mask[j] = mask[j] ^ (best_r.pattern[i] && (q_idx_r[IDX_DLY-1][i] == idx_t'(j)));
      end
      mask[j] = mask[j] && best_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_info <= info_r[INFO_DLY-1] ^ mask;
  end

  assign o_flips = flips_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [SOFT_LAT-2:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[SOFT_LAT-3:0], i_valid};
    end
  end

  for (genvar i = 0; i < LRP - 1; i++) begin : g_order
    a_lrp_order :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      check_r[3] |-> (q_rel_r[i] < q_rel_r[i+1])
                  || ((q_rel_r[i] == q_rel_r[i+1]) && (q_idx_r[0][i] < q_idx_r[0][i+1]))
    );
  end

  // the chosen correction never undoes a flip of its own pattern
  for (genvar i = 0; i < LRP; i++) begin : g_apart
    a_fix_apart :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (check_r[7] && best_r.valid && best_r.fix && best_r.pattern[i])
        |-> (best_r.pos != q_idx_r[IDX_DLY-1][i])
    );
  end
`endif

endmodule

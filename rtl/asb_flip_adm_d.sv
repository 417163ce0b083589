// =============================================================================
// asb_flip_adm_d.sv : admission stage D, decision and channel backlog
// =============================================================================

module asb_flip_adm_d
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input epoch_t [NUM_CH-1:0] i_epoch,
  input logic   [NUM_CH-1:0] i_flush,

  // record in stage A
  input logic              i_valid,
  input logic [NUM_CH-1:0][WIN_SLOTS-1:0] i_pend_a,
  /* verilator lint_off UNUSEDSIGNAL */
  input iss_t              i_iss,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic              i_ops,
  input logic [       1:0] i_share,
  input logic              i_has_col,
  input logic              i_has_row,
  input logic [STAT_W-1:0] i_cw,

  // bank checks and record terms of stage A
  input logic                   i_passed,
  input bank_chk_t [ BANKS-1:0] i_chk,
  input logic      [   K_W-1:0] i_m_k,
  input logic      [   K_W-1:0] i_m_x,
  input logic      [   K_W-1:0] i_g_k,
  input logic      [   K_W-1:0] i_g_x,
  input logic      [   K_W-1:0] i_u_k,
  input logic      [   K_W-1:0] i_u_x,
  input logic      [NKEY_W-1:0] i_u_n,
  input logic      [  TIME_W:0] i_g_m1,
  input logic      [  TIME_W:0] i_u_m1,
  input logic      [     K_W:0] i_g_c,
  input logic      [     K_W:0] i_g_cw,
  input logic      [     K_W:0] i_u_c,
  input logic      [     K_W:0] i_u_cw,
  input logic      [NKEY_W-1:0] i_nt_max,
  input logic      [ OPS_W-1:0] i_ops_n,

  // entries leaving the queues and freed column vectors
  input logic [ BANKS-1:0][NUM_CH-1:0] i_tog_pop,
  input logic [ BANKS-1:0][NUM_CH-1:0] i_syn_pop,
  input logic [NUM_CH-1:0]             i_cv_free,
  input logic [NUM_CH-1:0]             i_merged,

  // decision, registered
  output logic                          o_acc,
  output logic                          o_rej,
  output logic [NUM_CH-1:0][STAT_W-1:0] o_late_reject,

  // entries left at an epoch change
  output logic [NUM_CH-1:0][STALE_W-1:0] o_flush_ops,

  // records in the two stages
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0] o_pend,
  output logic [NUM_CH-1:0]                o_busy
);

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  function automatic logic [CHX_W-1:0] chx(logic [CHX_W-1:0] ch);
    chx = (NUM_CH == 1) ? '0 : ch;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage A to D registers
  // ---------------------------------------------------------------------------
  logic      [ CHX_W-1:0] a_ch;
  logic                   d_valid_r;
  logic      [ CHX_W-1:0] d_ch_r;
  logic      [NUM_CH-1:0] d_sel_r;  // the channel again, one-hot
  logic      [       1:0] d_share_r;
  epoch_t                 d_epoch_r;
  logic      [SLOT_W-1:0] d_slot_r;
  logic                   d_ops_r;
  logic                   d_has_col_r;
  logic                   d_has_row_r;
  logic                   d_passed_r;
  logic      [STAT_W-1:0] d_cw_r;
  bank_chk_t [ BANKS-1:0] d_chk_r;
  logic      [   K_W-1:0] d_m_k_r;  // merge turns of the record, in cycles
  logic      [   K_W-1:0] d_m_x_r;  // extra wait of an oversize record
  logic      [   K_W-1:0] d_g_k_r;
  logic      [   K_W-1:0] d_g_x_r;
  logic      [   K_W-1:0] d_u_k_r;
  logic      [   K_W-1:0] d_u_x_r;
  logic      [NKEY_W-1:0] d_u_n_r;
  logic      [  TIME_W:0] d_g_m1_r;  // g_t3 less one
  logic      [  TIME_W:0] d_u_m1_r;
  logic      [     K_W:0] d_g_c_r;  // bank maximum past first + c wins
  logic      [     K_W:0] d_g_cw_r;
  logic      [     K_W:0] d_u_c_r;
  logic      [     K_W:0] d_u_cw_r;
  logic      [NKEY_W-1:0] d_nt_max_r;
  logic      [ OPS_W-1:0] d_ops_n_r;

  assign a_ch = chx(CHX_W'(i_iss.ch));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= i_valid && !i_flush[chx(a_ch)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      d_ch_r      <= a_ch;
      d_sel_r     <= NUM_CH'(1) << chx(a_ch);
      d_share_r   <= i_share;
      d_epoch_r   <= i_iss.epoch;
      d_slot_r    <= i_iss.slot;
      d_ops_r     <= i_ops;
      d_has_col_r <= i_has_col;
      d_has_row_r <= i_has_row;
      d_passed_r  <= i_passed;
      d_cw_r      <= i_cw;
      d_chk_r     <= i_chk;
      d_m_k_r     <= i_m_k;
      d_m_x_r     <= i_m_x;
      d_g_k_r     <= i_g_k;
      d_g_x_r     <= i_g_x;
      d_u_k_r     <= i_u_k;
      d_u_x_r     <= i_u_x;
      d_u_n_r     <= i_u_n;
      d_g_m1_r    <= i_g_m1;
      d_u_m1_r    <= i_u_m1;
      d_g_c_r     <= i_g_c;
      d_g_cw_r    <= i_g_cw;
      d_u_c_r     <= i_u_c;
      d_u_cw_r    <= i_u_cw;
      d_nt_max_r  <= i_nt_max;
      d_ops_n_r   <= i_ops_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Backlog horizons
  // ---------------------------------------------------------------------------
  // Horizons are kept as cycles from the present and count down by one a
  // cycle: toggle accept and update landing per bank (ht, hu), last merge turn
  // of the admitted records (mh), and bounds over all banks (gh, uh).
  logic [NUM_CH-1:0][ BANKS-1:0][TIME_W-1:0] ht_r;
  logic [NUM_CH-1:0][ BANKS-1:0][TIME_W-1:0] hu_r;
  logic [NUM_CH-1:0][ BANKS-1:0][  BL_W-1:0] blt_r;
  logic [NUM_CH-1:0][ BANKS-1:0][  BL_W-1:0] blu_r;
  logic [NUM_CH-1:0][TIME_W-1:0]             mh_r;
  logic [NUM_CH-1:0][TIME_W-1:0]             gh_r;
  logic [NUM_CH-1:0][TIME_W-1:0]             uh_r;
  logic [NUM_CH-1:0][    CV_W:0]             cvq_r;

  logic                                      d_live;
  logic                                      may_wait;
  logic                                      accept;
  logic [ BANKS-1:0][  TIME_W:0]             ht_new;
  logic [ BANKS-1:0][  TIME_W:0]             hu_new;
  logic [  TIME_W:0]                         mh_new;
  logic [  TIME_W:0]                         gh_new;
  logic [  TIME_W:0]                         uh_new;

  function automatic logic [TIME_W:0] tmax(logic [TIME_W:0] a, logic [TIME_W:0] b);
    tmax = (a > b) ? a : b;
  endfunction

  function automatic logic [TIME_W-1:0] dec_sat(logic [TIME_W-1:0] t);
    dec_sat = (t == '0) ? '0 : t - 1'b1;
  endfunction

  // The all-bank horizons are rebuilt every cycle from the largest bank
  // horizon. Summing each record's largest bank instead would charge a long
  // group decode as if all its entries sat in one bank, and a record held by
  // a full queue would then be rejected at the acceptance load.
  logic [NUM_CH-1:0][TIME_W-1:0] ht_max;
  logic [NUM_CH-1:0][TIME_W-1:0] hu_max;

  // The largest bank horizon is registered and so arrives one cycle late. A
  // record admitted in that cycle is charged by its own bound terms, kept
  // beside it, which are never below the horizons it set.
  logic [NUM_CH-1:0][TIME_W-1:0] ht_peak_r;
  logic [NUM_CH-1:0][TIME_W-1:0] hu_peak_r;
  logic [NUM_CH-1:0]             took_r;
  logic [  TIME_W:0]             took_g_cmp_r;
  logic [  TIME_W:0]             took_g_term_r;
  logic [  TIME_W:0]             took_g_m1_r;
  logic [  TIME_W:0]             took_u_cmp_r;
  logic [  TIME_W:0]             took_u_term_r;
  logic [  TIME_W:0]             took_u_m1_r;
  logic [NUM_CH-1:0][  TIME_W:0] ht_bound;
  logic [NUM_CH-1:0][  TIME_W:0] hu_bound;
  logic [  TIME_W:0]             g_cmp;
  logic [  TIME_W:0]             g_term;
  logic [  TIME_W:0]             u_cmp;
  logic [  TIME_W:0]             u_term;

  // Tournament over the banks padded to 64, three rounds of four. Each round
  // takes its six compares side by side and picks one-hot, which is about
  // half the depth of a tree of pairs.
  localparam int MAX_ROUNDS = 3;

  function automatic logic [TIME_W:0] max4(logic [3:0][TIME_W:0] v);
    logic [3:0] pick;
    logic       ge01;
    logic       ge02;
    logic       ge03;
    logic       ge12;
    logic       ge13;
    logic       ge23;
    ge01    = (v[0] >= v[1]);
    ge02    = (v[0] >= v[2]);
    ge03    = (v[0] >= v[3]);
    ge12    = (v[1] >= v[2]);
    ge13    = (v[1] >= v[3]);
    ge23    = (v[2] >= v[3]);
    pick[0] = ge01 && ge02 && ge03;
    pick[1] = !ge01 && ge12 && ge13;
    pick[2] = !ge02 && !ge12 && ge23;
    pick[3] = !ge03 && !ge13 && !ge23;
    max4 = '0;
    for (int i = 0; i < 4; i++) max4 |= {(TIME_W + 1) {pick[i]}} & v[i];
  endfunction

  function automatic logic [TIME_W-1:0] bank_max(logic [BANKS-1:0][TIME_W-1:0] h);
    logic [(1 << (2 * MAX_ROUNDS))-1:0][TIME_W:0] level;
    level = '0;
    for (int b = 0; b < BANKS; b++) level[b] = (TIME_W + 1)'(h[b]);
    for (int k = MAX_ROUNDS - 1; k >= 0; k--) begin
      for (int i = 0; i < (1 << (2 * k)); i++) begin
        level[i] = max4(level[4*i +: 4]);
      end
    end
    bank_max = level[0][TIME_W-1:0];
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ht_max[c] = bank_max(ht_r[c]);
      hu_max[c] = bank_max(hu_r[c]);
    end
  end

  // largest bank horizon bound
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (took_r[c]) begin
        ht_bound[c] = ((TIME_W+1)'(ht_peak_r[c]) > took_g_cmp_r)
                      ? (TIME_W+1)'(ht_peak_r[c]) + took_g_m1_r : took_g_term_r;
        hu_bound[c] = ((TIME_W+1)'(hu_peak_r[c]) > took_u_cmp_r)
                      ? (TIME_W+1)'(hu_peak_r[c]) + took_u_m1_r : took_u_term_r;
      end else begin
        ht_bound[c] = (TIME_W + 1)'(dec_sat(ht_peak_r[c]));
        hu_bound[c] = (TIME_W + 1)'(dec_sat(hu_peak_r[c]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  // Every bank check is a compare of the state against a slack of stage A. A
  // record that may wait starts after the latest of its candidate times, so
  // its check is one compare per candidate, and the waits only select among
  // checks already reduced over the banks.
  typedef logic signed [TIME_W+1:0] rel_t;

  // The bounds of a bank are picked here from registered slacks, away from
  // the state, whose selects arrive later.
  function automatic slack_t chk_bound(logic no, logic any, logic pick, slack_t st, slack_t su);
    if (no) chk_bound = SLACK_NO;
    else if (!any) chk_bound = SLACK_MAX;
    else chk_bound = pick ? st : su;
  endfunction

  logic [TIME_W-1:0] m;
  logic [TIME_W-1:0] g;
  logic [TIME_W-1:0] u;
  logic              wait_t;
  logic              wait_u;
  logic              wait_cv;
  rel_t              rel_tog;
  rel_t              rel_upd;
  logic [  TIME_W:0] rel_cv;
  logic [ BANKS-1:0] fit;
  logic [ BANKS-1:0] now_ok;
  logic [ BANKS-1:0] m_ok;
  logic [ BANKS-1:0] tog_ok;
  logic [ BANKS-1:0] upd_ok;
  logic [ BANKS-1:0] cv_ok;
  logic              ok_now;
  logic              ok_wait;

  // The start of a waiting record is the longest path of the loop. Its inputs
  // are selected by a one-hot copy of the channel, away from the wide bank
  // multiplexers, the shares of the record's channel come with the record
  // as its share class, and the waits are formed for every channel and then
  // picked.
  logic [NUM_CH-1:0] wait_t_ch;
  logic [NUM_CH-1:0] wait_u_ch;
  logic [QCNT_W-1:0] tq_sel;
  logic [QCNT_W-1:0] sq_sel;
  logic [    CV_W:0] cv_sel;
  logic [    CV_W:0] cvq_sel;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      wait_t_ch[c] = 1'b0;
      wait_u_ch[c] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        wait_t_ch[c] |= ($signed({2'b0, blt_r[c][b]}) > (BL_W + 2)'(d_chk_r[b].ft));
        wait_u_ch[c] |= ($signed({2'b0, blu_r[c][b]}) > (BL_W + 2)'(d_chk_r[b].fu));
      end
    end
  end

  always_comb begin
    m       = '0;
    g       = '0;
    u       = '0;
    tq_sel  = QCNT_W'(share_size(d_share_r, TQ_DEPTH));
    sq_sel  = QCNT_W'(share_size(d_share_r, SQ_DEPTH));
    cv_sel  = (CV_W + 1)'(share_size(d_share_r, CV_DEPTH));
    cvq_sel = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      m |= {TIME_W{d_sel_r[c]}} & mh_r[c];
      g |= {TIME_W{d_sel_r[c]}} & gh_r[c];
      u |= {TIME_W{d_sel_r[c]}} & uh_r[c];
      cvq_sel |= {(CV_W + 1) {d_sel_r[c]}} & cvq_r[c];
    end

    // A record in stage D carries the epoch of the last cycle (checked by
    // assertion), so only an epoch change in this cycle ends it.
    d_live   = d_valid_r && !(|(d_sel_r & i_flush));

    // A bank whose share cannot take the record behind what is admitted, or a
    // full column vector share, may hold the merge. The record is then timed
    // from the moment every earlier entry has left.
    wait_t   = |(wait_t_ch & d_sel_r);
    wait_u   = |(wait_u_ch & d_sel_r);
    wait_cv  = d_has_col_r && (cvq_sel >= cv_sel);
    may_wait = wait_t || wait_u || wait_cv;

    // A full toggle share frees room for the record once all but its last
    // (share - entries) admitted entries have left. Accepts of one engine are
    // at least two cycles apart and updates one, so that moment is the bound
    // on the last accept or landing less those spacings.
    rel_tog  = rel_t'(g) - rel_t'(2 * tq_sel) + rel_t'(2 * d_nt_max_r);
    rel_upd  = rel_t'(u) - rel_t'(sq_sel) + rel_t'(d_u_n_r);
    rel_cv   = (TIME_W + 1)'(g) + (TIME_W + 1)'(cv_sel);

    // Each candidate is compared with the slack of a waiting record, so the
    // record's counts stay off the slacks of stage A. A candidate below zero
    // needs no compare of its own: where the record could start at m, the
    // slack is at least 3.
    for (int b = 0; b < BANKS; b++) begin
      slack_t r;
      slack_t rw;
      r = chk_bound(d_chk_r[b].nr, d_chk_r[b].tv || d_chk_r[b].uv, d_chk_r[b].pt, d_chk_r[b].rt, d_chk_r[b].ru);
      rw = chk_bound(d_chk_r[b].nw, d_chk_r[b].tv || d_chk_r[b].uv, d_chk_r[b].pwt, d_chk_r[b].rwt, d_chk_r[b].rwu);
      fit[b] = ($signed({2'b0, ht_r[chx(d_ch_r)][b]}) <= d_chk_r[b].qt) &&
          ($signed({2'b0, hu_r[chx(d_ch_r)][b]}) <= d_chk_r[b].qu);
      now_ok[b] = ($signed({2'b0, m}) < r);
      m_ok[b] = ($signed({2'b0, m}) < rw);
      tog_ok[b] = (rel_tog < rw);
      upd_ok[b] = (rel_upd < rw);
      cv_ok[b] = ($signed({1'b0, rel_cv}) < rw);
    end
    ok_now  = &(fit & now_ok);
    ok_wait = (&(fit & m_ok)) && (!wait_t || (&tog_ok)) && (!wait_u || (&upd_ok)) && (!wait_cv || (&cv_ok));
    accept  = d_live && (!d_ops_r || (!d_passed_r && (may_wait ? ok_wait : ok_now)));
  end

  // ---------------------------------------------------------------------------
  // New horizons, one cycle on
  // ---------------------------------------------------------------------------
  // The record's first turn less one is 2, m or, for a waiting record, the
  // latest of 2, m and the included candidates. It is picked one-hot, ties to
  // the lower index, and every sum with it is formed for each candidate before
  // the pick, so that no add follows the waits.
  localparam int CANDS = 5;

  typedef logic [CANDS-1:0][TIME_W:0] cand_t;

  cand_t             cand;
  logic  [CANDS-1:0] incl;
  logic  [CANDS-1:0] pick_w;
  logic  [CANDS-1:0] pick_n;

  always_comb begin
    cand[0] = (TIME_W+1)'(2);
    cand[1] = (TIME_W+1)'(m);
    cand[2] = rel_tog[TIME_W:0];
    cand[3] = rel_upd[TIME_W:0];
    cand[4] = rel_cv;
    incl    = {wait_cv, wait_u && !rel_upd[TIME_W+1], wait_t && !rel_tog[TIME_W+1], 2'b11};
    for (int i = 0; i < CANDS; i++) begin
      pick_w[i] = incl[i];
      for (int j = 0; j < CANDS; j++) begin
        if (j < i) pick_w[i] &= !incl[j] || (cand[i] > cand[j]);
        if (j > i) pick_w[i] &= !incl[j] || (cand[i] >= cand[j]);
      end
    end
    pick_n    = '0;
    pick_n[1] = (cand[1] > cand[0]);
    pick_n[0] = !pick_n[1];
  end

  // first turn plus service
  function automatic logic [TIME_W:0] first_plus(logic mw, logic [CANDS-1:0] pw, logic [CANDS-1:0] pn, cand_t c,
                                                 logic [TIME_W:0] kn, logic [TIME_W:0] kw);
    logic [TIME_W:0] sum_w;
    logic [TIME_W:0] sum_n;
    sum_w = '0;
    sum_n = '0;
    for (int i = 0; i < CANDS; i++) sum_w |= {(TIME_W + 1) {pw[i]}} & (c[i] + kw);
    for (int i = 0; i < 2; i++) sum_n |= {(TIME_W + 1) {pn[i]}} & (c[i] + kn);
    first_plus = mw ? sum_w : sum_n;
  endfunction

  // The horizons take one off for the cycle that passes. It is taken off the
  // counts in stage A and off the first turn, so that nothing follows the
  // maximum. A taken bank has entries, and the first turn is at least 3.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      // verilog_format: off
      ht_new[b] = tmax((TIME_W+1)'(ht_r[chx(d_ch_r)][b]) + (TIME_W+1)'(d_chk_r[b].t3m),
                       first_plus(may_wait, pick_w, pick_n, cand,
                                  (TIME_W+1)'(d_chk_r[b].kt), (TIME_W+1)'(d_chk_r[b].kwt)));
      // verilog_format: on
      // verilog_format: off
      hu_new[b] = tmax((TIME_W+1)'(hu_r[chx(d_ch_r)][b]) + (TIME_W+1)'(d_chk_r[b].num),
                       first_plus(may_wait, pick_w, pick_n, cand,
                                  (TIME_W+1)'(d_chk_r[b].ku), (TIME_W+1)'(d_chk_r[b].kwu)));
      // verilog_format: on
    end
    mh_new = first_plus(
      may_wait,
      pick_w,
      pick_n,
      cand,
      (TIME_W + 1)'(d_m_k_r) - 1'b1,
      (TIME_W + 1)'(d_m_k_r) + (TIME_W + 1)'(d_m_x_r) - 1'b1
    );

    // The bounds over all banks take the bank bound where it exceeds the
    // record's own term. The test is a compare of the bound against the
    // first turn plus a constant of stage A, beside the add.
    g_cmp = first_plus(may_wait, pick_w, pick_n, cand, (TIME_W + 1)'(d_g_c_r), (TIME_W + 1)'(d_g_cw_r));
    g_term = first_plus(may_wait, pick_w, pick_n, cand, (TIME_W + 1)'(d_g_k_r),
                        (TIME_W + 1)'(d_g_k_r) + (TIME_W + 1)'(d_g_x_r));
    u_cmp = first_plus(may_wait, pick_w, pick_n, cand, (TIME_W + 1)'(d_u_c_r), (TIME_W + 1)'(d_u_cw_r));
    u_term = first_plus(may_wait, pick_w, pick_n, cand, (TIME_W + 1)'(d_u_k_r),
                        (TIME_W + 1)'(d_u_k_r) + (TIME_W + 1)'(d_u_x_r));
    gh_new = '0;
    uh_new = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      gh_new |= {(TIME_W + 1) {d_sel_r[c]}} & ((ht_bound[c] > g_cmp) ? ht_bound[c] + d_g_m1_r : g_term);
      uh_new |= {(TIME_W + 1) {d_sel_r[c]}} & ((hu_bound[c] > u_cmp) ? hu_bound[c] + d_u_m1_r : u_term);
    end
  end

  function automatic logic [TIME_W-1:0] clip(logic [TIME_W:0] t);
    clip = t[TIME_W] ? '1 : t[TIME_W-1:0];
  endfunction

  // The bounds over all banks only ever grow by a record's largest bank, so
  // they are pulled back whenever every admitted entry of the channel has left
  // its queues. A toggle taken from a queue is then accepted within one
  // service step, and an update is presented in the next cycle.
  localparam logic [TIME_W-1:0] GH_EMPTY = TIME_W'(3 + TOG_LAT);
  localparam logic [TIME_W-1:0] UH_EMPTY = TIME_W'(1);

  logic [NUM_CH-1:0] tog_empty;
  logic [NUM_CH-1:0] syn_empty;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      tog_empty[c] = (blt_r[c] == '0);
      syn_empty[c] = (blu_r[c] == '0);
    end
  end

  function automatic logic [TIME_W-1:0] tmin(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    tmin = (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank horizons capped by the queued entries
  // ---------------------------------------------------------------------------
  // Once every admitted record of a channel has been merged, its entries sit
  // in the queues, so a bank's horizons need be no later than the service of
  // what it holds plus the request or update already taken out. A bank with no
  // admitted entry has at most that one left, whether or not the merge is done.
  logic [NUM_CH-1:0]                        settled;
  logic [NUM_CH-1:0][BANKS-1:0]             cap_t;
  logic [NUM_CH-1:0][BANKS-1:0]             cap_u;
  logic [NUM_CH-1:0][BANKS-1:0][TIME_W-1:0] ht_cap;
  logic [NUM_CH-1:0][BANKS-1:0][TIME_W-1:0] hu_cap;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      settled[c] = i_merged[c] && !took_r[c];
      for (int b = 0; b < BANKS; b++) begin
        logic [TIME_W-1:0] n;
        n            = TIME_W'(blt_r[c][b]) + 1'b1;
        cap_t[c][b]  = settled[c] || (blt_r[c][b] == '0);
        cap_u[c][b]  = settled[c] || (blu_r[c][b] == '0);
        ht_cap[c][b] = TIME_W'(TOG_LAT) + (((n << 2) + n + 1'b1) >> 1);
        hu_cap[c][b] = TIME_W'(blu_r[c][b]) + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Backlog state
  // ---------------------------------------------------------------------------
  // The decision settles late, so the entry counts are formed with and
  // without the record and the decision picks one.
  logic [NUM_CH-1:0][BANKS-1:0][BL_W-1:0] blt_left;
  logic [NUM_CH-1:0][BANKS-1:0][BL_W-1:0] blu_left;
  logic [NUM_CH-1:0][BANKS-1:0][BL_W-1:0] blt_take;
  logic [NUM_CH-1:0][BANKS-1:0][BL_W-1:0] blu_take;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        blt_left[c][b] = blt_r[c][b] - BL_W'(i_tog_pop[b][c]);
        blu_left[c][b] = blu_r[c][b] - BL_W'(i_syn_pop[b][c]);
        blt_take[c][b] = blt_left[c][b] + BL_W'(d_chk_r[b].nt);
        blu_take[c][b] = blu_left[c][b] + BL_W'(d_chk_r[b].nu);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ht_r  <= '0;
      hu_r  <= '0;
      blt_r <= '0;
      blu_r <= '0;
      mh_r  <= '0;
      gh_r  <= '0;
      uh_r  <= '0;
      cvq_r <= '0;
      ht_peak_r <= '0;
      hu_peak_r <= '0;
      took_r    <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic take;
        take = accept && d_ops_r && (d_ch_r == CHX_W'(c));
        for (int b = 0; b < BANKS; b++) begin
          // verilog_format: off
          ht_r[c][b]  <= (take && d_chk_r[b].tv) ? clip(ht_new[b])
                         : cap_t[c][b] ? tmin(dec_sat(ht_r[c][b]), ht_cap[c][b]) : dec_sat(ht_r[c][b]);
          hu_r[c][b]  <= (take && d_chk_r[b].uv) ? clip(hu_new[b])
                         : cap_u[c][b] ? tmin(dec_sat(hu_r[c][b]), hu_cap[c][b]) : dec_sat(hu_r[c][b]);
          // verilog_format: on
          blt_r[c][b] <= take ? blt_take[c][b] : blt_left[c][b];
          blu_r[c][b] <= take ? blu_take[c][b] : blu_left[c][b];
        end
        mh_r[c] <= take ? clip(mh_new) : settled[c] ? '0 : dec_sat(mh_r[c]);
        // verilog_format: off
        gh_r[c]  <= take ? clip(gh_new) : tog_empty[c] ? tmin(dec_sat(clip(ht_bound[c])), GH_EMPTY)
                                                      : dec_sat(clip(ht_bound[c]));
        // verilog_format: on
        // verilog_format: off
        uh_r[c]  <= take ? clip(uh_new) : syn_empty[c] ? tmin(dec_sat(clip(hu_bound[c])), UH_EMPTY)
                                                      : dec_sat(clip(hu_bound[c]));
        // verilog_format: on
        ht_peak_r[c] <= ht_max[c];
        hu_peak_r[c] <= hu_max[c];
        took_r[c] <= take;
        cvq_r[c] <= cvq_r[c] + (CV_W + 1)'(take && d_has_col_r) - (CV_W + 1)'(i_cv_free[c]);

        // epoch change
        if (i_flush[c]) begin
          ht_r[c]  <= '0;
          hu_r[c]  <= '0;
          blt_r[c] <= '0;
          blu_r[c] <= '0;
          mh_r[c]  <= '0;
          gh_r[c]  <= '0;
          uh_r[c]  <= '0;
          cvq_r[c] <= '0;
          ht_peak_r[c] <= '0;
          hu_peak_r[c] <= '0;
          took_r[c]    <= 1'b0;
        end
      end
    end
  end

  // bound terms of the record admitted in this cycle
  always_ff @(posedge i_clk) begin
    if (accept && d_ops_r) begin
      took_g_cmp_r  <= g_cmp;
      took_g_term_r <= g_term;
      took_g_m1_r   <= d_g_m1_r;
      took_u_cmp_r  <= u_cmp;
      took_u_term_r <= u_term;
      took_u_m1_r   <= d_u_m1_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Admitted entries not yet taken
  // ---------------------------------------------------------------------------
  // The count is the sum of blt and blu over the banks. An epoch change
  // reports what is left as discarded.
  logic [NUM_CH-1:0][STALE_W-1:0] ops_r;
  logic [NUM_CH-1:0][STALE_W-1:0] ops_left;
  logic [NUM_CH-1:0][STALE_W-1:0] ops_take;

  // The decision settles late, so the count is formed with and without the
  // record and the decision picks one.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [BANK_OPS_W-1:0] pops;
      pops = '0;
      for (int b = 0; b < BANKS; b++) pops += BANK_OPS_W'(i_tog_pop[b][c]) + BANK_OPS_W'(i_syn_pop[b][c]);
      ops_left[c] = ops_r[c] - STALE_W'(pops);
      ops_take[c] = ops_left[c] + STALE_W'(d_ops_n_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ops_r       <= '0;
      o_flush_ops <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        ops_r[c]       <= i_flush[c] ? '0 : (accept && d_ops_r && (d_ch_r == CHX_W'(c))) ? ops_take[c] : ops_left[c];
        o_flush_ops[c] <= i_flush[c] ? ops_left[c] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision and late rejection count
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_acc         <= 1'b0;
      o_rej         <= 1'b0;
      o_late_reject <= '0;
    end else begin
      o_acc <= accept;
      o_rej <= d_live && !accept;
      for (int c = 0; c < NUM_CH; c++) begin
        o_late_reject[c] <= (d_live && !accept && (d_ch_r == CHX_W'(c))) ? d_cw_r : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending flags and occupancy of the two stages
  // ---------------------------------------------------------------------------
  // The flags reach the scheduler in the cycle. A record in either stage
  // carries the epoch of the last cycle, because intake drops other results
  // and stage D takes no record in an epoch change, so the flags are formed
  // from registers and gated last by the channel's epoch change. An assertion
  // checks them against the epoch compare of the record.
  always_comb begin
    o_pend = '0;
    o_busy = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      o_pend[c] = i_pend_a[c];
      if (i_valid && (a_ch == CHX_W'(c))) o_busy[c] = 1'b1;
      if (d_valid_r && d_sel_r[c]) begin
        o_busy[c] = 1'b1;
        if (d_has_row_r) o_pend[c][slot_add(d_slot_r, SLOT_W'(1))] = 1'b1;
        if (d_has_col_r) o_pend[c][slot_sub(d_slot_r, SLOT_W'(1))] = 1'b1;
      end
      if (i_flush[c]) begin
        o_busy[c] = 1'b0;
        o_pend[c] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // flags of the two stages by the epoch of each record
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] pend_epoch;
  logic [NUM_CH-1:0]                busy_epoch;

  always_comb begin
    pend_epoch = '0;
    busy_epoch = '0;
    if (i_valid && (i_iss.epoch == i_epoch[chx(a_ch)])) begin
      busy_epoch[a_ch] = 1'b1;
      if (i_has_row) pend_epoch[a_ch][slot_add(i_iss.slot, SLOT_W'(1))] = 1'b1;
      if (i_has_col) pend_epoch[a_ch][slot_sub(i_iss.slot, SLOT_W'(1))] = 1'b1;
    end
    if (d_valid_r && (d_epoch_r == i_epoch[chx(d_ch_r)]) && !i_flush[chx(d_ch_r)]) begin
      busy_epoch[chx(d_ch_r)] = 1'b1;
      if (d_has_row_r) pend_epoch[chx(d_ch_r)][slot_add(d_slot_r, SLOT_W'(1))] = 1'b1;
      if (d_has_col_r) pend_epoch[chx(d_ch_r)][slot_sub(d_slot_r, SLOT_W'(1))] = 1'b1;
    end
  end

  a_pend_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pend == pend_epoch) && (o_busy == busy_epoch));

  // verilog_format: off
  a_live_epoch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid_r |-> (d_epoch_r == i_epoch[chx(d_ch_r)]) || i_flush[chx(d_ch_r)]);
  // verilog_format: on

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    // no pop beyond the backlog
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_blt :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c]) i_tog_pop[b][c] |-> (blt_r[c][b] != '0));
      a_blu :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c]) i_syn_pop[b][c] |-> (blu_r[c][b] != '0));
    end

    a_cvq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c]) i_cv_free[c] |-> (cvq_r[c] != '0));
  end

  // entry count equals bank backlogs
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ops
    logic [STALE_W-1:0] backlog;

    always_comb begin
      backlog = '0;
      for (int b = 0; b < BANKS; b++) backlog += STALE_W'(blt_r[c][b]) + STALE_W'(blu_r[c][b]);
    end

    a_ops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ops_r[c] == backlog);
  end

  // all-bank bounds over bank horizons
  for (genvar c = 0; c < NUM_CH; c++) begin : g_bound
    a_gh_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !tog_empty[c] |-> (gh_r[c] >= ht_max[c]));
    a_uh_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !syn_empty[c] |-> (uh_r[c] >= hu_max[c]));
  end

  // horizons within the counter range
  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && d_ops_r |-> !mh_new[TIME_W] && !gh_new[TIME_W] && !uh_new[TIME_W]);
`endif

endmodule

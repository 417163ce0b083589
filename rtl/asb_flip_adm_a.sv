// =============================================================================
// asb_flip_adm_a.sv : admission stage A, bank counts and slacks
// =============================================================================

module asb_flip_adm_a
  import asb_pkg::*;
  import asb_flip_pkg::*;
(
  // record one cycle after the pool result, with the terms of its channel
  input logic       [      1:0] i_share,
  input logic       [      4:0] i_dist,
  input slack_t     [  E_MAX:1] i_dl,
  input logic                   i_has_col,
  input logic                   i_has_row,
  input bank_keys_t [BANKS-1:0] i_keys,

  // bank checks and record terms of stage D
  output logic                   o_passed,
  output bank_chk_t [ BANKS-1:0] o_chk,
  output logic      [   K_W-1:0] o_m_k,
  output logic      [   K_W-1:0] o_m_x,
  output logic      [   K_W-1:0] o_g_k,
  output logic      [   K_W-1:0] o_g_x,
  output logic      [   K_W-1:0] o_u_k,
  output logic      [   K_W-1:0] o_u_x,
  output logic      [NKEY_W-1:0] o_u_n,
  output logic      [  TIME_W:0] o_g_m1,
  output logic      [  TIME_W:0] o_u_m1,
  output logic      [     K_W:0] o_g_c,
  output logic      [     K_W:0] o_g_cw,
  output logic      [     K_W:0] o_u_c,
  output logic      [     K_W:0] o_u_cw,
  output logic      [NKEY_W-1:0] o_nt_max,
  output logic      [ OPS_W-1:0] o_ops_n
);

  // ---------------------------------------------------------------------------
  // Counts, deadline classes and slacks of every bank
  // ---------------------------------------------------------------------------
  logic              a_passed;
  logic [       1:0] sh;
  logic [QCNT_W-1:0] tq_size;
  logic [QCNT_W-1:0] sq_size;

  // The share class, the distance and the event deadlines are registered in
  // the result cycle, so the record's own work starts at registers. The shift
  // and the sizes are taken from the two bits of the class, which lets the
  // service figures of a bank become small tables of its counts.
  assign sh       = share_shift(i_share);
  assign tq_size  = QCNT_W'(share_size(i_share, TQ_DEPTH));
  assign sq_size  = QCNT_W'(share_size(i_share, SQ_DEPTH));

  assign a_passed = (i_has_col && (i_dist >= 5'(WIN_SLOTS - 1))) || (i_has_row && (i_dist >= 5'(WIN_SLOTS)));

  function automatic slack_t dl_of(slack_t [E_MAX:1] dl, logic signed [5:0] k);
    if (k <= 6'sd1) dl_of = dl[1];
    else if (k == 6'sd2) dl_of = dl[2];
    else dl_of = dl[3];
  endfunction

  slack_t a_dl_ct;
  slack_t a_dl_rt;
  slack_t a_dl_cu;
  slack_t a_dl_ru;

  // Toggles are due when their block exits, and updates when the flag of
  // their group is taken with the exiting block.
  always_comb begin
    logic signed [5:0] d;
    d       = $signed({1'b0, i_dist});
    a_dl_ct = dl_of(i_dl, 6'sd6 - d);
    a_dl_rt = dl_of(i_dl, 6'sd7 - d);
    a_dl_cu = dl_of(i_dl, 6'sd5 - d);
    a_dl_ru = dl_of(i_dl, 6'sd7 - d);
  end

  // A bank writes two keys a turn, except that its own row toggle and two
  // column keys need three toggle writes and hold one key back once.
  logic [BANKS-1:0][NKEY_W-1:0] a_ncol;
  logic [BANKS-1:0][NKEY_W-1:0] a_nt;
  logic [BANKS-1:0][NKEY_W-1:0] a_nu;
  logic [BANKS-1:0][TURN_W-1:0] a_turns;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      a_ncol[b]  = NKEY_W'($countones(i_keys[b].col));
      a_nt[b]    = a_ncol[b] + NKEY_W'(i_keys[b].tog);
      a_nu[b]    = a_ncol[b] + NKEY_W'($countones(i_keys[b].row));
      a_turns[b] = TURN_W'((a_nu[b] + NKEY_W'(i_keys[b].tog) + NKEY_W'(1)) >> 1);
    end
  end

  // record entries over all banks
  logic [OPS_W-1:0] a_ops_n;

  always_comb begin
    a_ops_n = '0;
    for (int b = 0; b < BANKS; b++) a_ops_n += OPS_W'(a_nt[b]) + OPS_W'(a_nu[b]);
  end

  // record maxima by thermometer
  localparam int TURN_MAX = (NKEY_MAX + 2) / 2;

  logic [TURN_W-1:0] a_turns_max;
  logic [NKEY_W-1:0] a_nt_max;
  logic [NKEY_W-1:0] a_nu_max;

  always_comb begin
    a_turns_max = '0;
    a_nt_max    = '0;
    a_nu_max    = '0;
    for (int k = 1; k <= NKEY_MAX; k++) begin
      logic ge_nt;
      logic ge_nu;
      ge_nt = 1'b0;
      ge_nu = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        ge_nt |= (a_nt[b] >= NKEY_W'(k));
        ge_nu |= (a_nu[b] >= NKEY_W'(k));
      end
      if (ge_nt) a_nt_max = NKEY_W'(k);
      if (ge_nu) a_nu_max = NKEY_W'(k);
    end

    // Turns are counted to TURN_MAX only, so that TURN_W'(k) never wraps.
    for (int k = 1; k <= TURN_MAX; k++) begin
      logic ge_turns;
      ge_turns = 1'b0;
      for (int b = 0; b < BANKS; b++) ge_turns |= (a_turns[b] >= TURN_W'(k));
      if (ge_turns) a_turns_max = TURN_W'(k);
    end
  end

  // bank service time and oversize wait
  function automatic logic [K_W-1:0] tog_base(logic [NKEY_W-1:0] nt);
    tog_base = K_W'(TOG_LAT) + K_W'(tog_cost(nt));
  endfunction

  function automatic logic [K_W-1:0] tog_x(logic [NKEY_W-1:0] nt, logic [QCNT_W-1:0] size, logic [1:0] s);
    tog_x = (K_W'(nt) > K_W'(size)) ? ((K_W'(1) << s) + K_W'(TOG_LAT) + K_W'(tog_cost(NKEY_W'(nt - NKEY_W'(size))))) :
        '0;
  endfunction

  function automatic logic [K_W-1:0] syn_x(logic [NKEY_W-1:0] nu, logic [QCNT_W-1:0] size, logic [1:0] s);
    syn_x = (K_W'(nu) > K_W'(size)) ? ((K_W'(1) << s) + K_W'(1) + (K_W'(nu) - K_W'(size))) : '0;
  endfunction

  // Deadline terms of the two deadline classes (column and row), shared by
  // every bank. Each bank picks one class and subtracts its own service
  // cycles, so every slack is one difference.
  localparam int CLS_COL = 1;
  localparam int CLS_ROW = 0;

  typedef logic [SLACK_W-K_W-1:0] hi_t;

  // Service cycles fit the low K_W bits of a deadline, so only those are
  // subtracted, and the borrow picks the high bits or the same less one,
  // which are formed once per record.
  function automatic slack_t dl_less(slack_t dl, hi_t dl_hi_dec, logic [K_W-1:0] k);
    logic [K_W:0] lo;
    lo      = {1'b0, dl[K_W-1:0]} - {1'b0, k};
    dl_less = slack_t'({lo[K_W] ? dl_hi_dec : dl[SLACK_W-1:K_W], lo[K_W-1:0]});
  endfunction

  slack_t [1:0] dlt_cls;
  slack_t [1:0] dlu_cls;
  slack_t [1:0] dlt_low;  // deadline less the least slack of 3
  slack_t [1:0] dlu_low;
  slack_t [1:0] dl_gap;  // update deadline less toggle deadline
  hi_t    [1:0] dlt_hi_dec;  // high bits of the deadline less one
  hi_t    [1:0] dlu_hi_dec;

  always_comb begin
    dlt_cls[CLS_COL] = a_dl_ct;
    dlt_cls[CLS_ROW] = a_dl_rt;
    dlu_cls[CLS_COL] = a_dl_cu;
    dlu_cls[CLS_ROW] = a_dl_ru;
    for (int i = 0; i < 2; i++) begin
      dlt_low[i] = dlt_cls[i] - slack_t'(3);
      dlu_low[i] = dlu_cls[i] - slack_t'(3);
      dl_gap[i] = dlu_cls[i] - dlt_cls[i];
      dlt_hi_dec[i] = dlt_cls[i][SLACK_W-1:K_W] - 1'b1;
      dlu_hi_dec[i] = dlu_cls[i][SLACK_W-1:K_W] - 1'b1;
    end
  end

  // Checks of every bank. Both slacks of a bound are registered with the
  // pick of the lower one, and stage D picks from the registers, so the
  // compares of the service cycles run beside the subtractions.
  bank_chk_t [BANKS-1:0] a_chk;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      int unsigned           cls;
      logic        [K_W-1:0] ts;
      logic        [K_W-1:0] kt_n;
      logic        [K_W-1:0] kwt_n;
      logic        [K_W-1:0] kwu_n;
      slack_t                dlt;
      slack_t                dlu;

      cls = (i_keys[b].col != '0) ? CLS_COL : CLS_ROW;
      dlt = dlt_cls[cls];
      dlu = dlu_cls[cls];
      ts = K_W'(a_turns[b]) << sh;
      kt_n = tog_base(a_nt[b]);
      kwt_n = kt_n + tog_x(a_nt[b], tq_size, sh);
      kwu_n = K_W'(a_nu[b]) + syn_x(a_nu[b], sq_size, sh);

      a_chk[b].tv = (i_keys[b].col != '0) || i_keys[b].tog;
      a_chk[b].uv = (i_keys[b].col != '0) || (i_keys[b].row != '0);
      a_chk[b].nt = a_nt[b];
      a_chk[b].nu = a_nu[b];
      a_chk[b].num = a_nu[b] - NKEY_W'(a_chk[b].uv);
      a_chk[b].t3 = 6'(tog_cost(a_nt[b]));
      a_chk[b].t3m = 6'(tog_cost(a_nt[b])) - 6'(a_chk[b].tv);
      a_chk[b].kt = ts + kt_n;
      a_chk[b].kwt = ts + kwt_n;
      a_chk[b].ku = ts + K_W'(a_nu[b]);
      a_chk[b].kwu = ts + kwu_n;

      // slacks of the bank
      a_chk[b].rt = dl_less(dlt, dlt_hi_dec[cls], a_chk[b].kt);
      a_chk[b].ru = dl_less(dlu, dlu_hi_dec[cls], a_chk[b].ku);
      a_chk[b].rwt = dl_less(dlt, dlt_hi_dec[cls], a_chk[b].kwt);
      a_chk[b].rwu = dl_less(dlu, dlu_hi_dec[cls], a_chk[b].kwu);

      // The first merge turn is never before cycle 3, so a slack below 3
      // cannot be met and is marked as such.
      a_chk[b].nr = (a_chk[b].tv && (slack_t'(a_chk[b].kt) > dlt_low[cls])) ||
          (a_chk[b].uv && (slack_t'(a_chk[b].ku) > dlu_low[cls]));
      a_chk[b].nw = (a_chk[b].tv && (slack_t'(a_chk[b].kwt) > dlt_low[cls])) ||
          (a_chk[b].uv && (slack_t'(a_chk[b].kwu) > dlu_low[cls]));
      a_chk[b].pt = !a_chk[b].uv || (a_chk[b].tv && ((slack_t'(a_nu[b]) - slack_t'(kt_n)) < dl_gap[cls]));
      a_chk[b].pwt = !a_chk[b].uv || (a_chk[b].tv && ((slack_t'(kwu_n) - slack_t'(kwt_n)) < dl_gap[cls]));

      a_chk[b].qt = a_chk[b].tv ? dl_less(dlt, dlt_hi_dec[cls], K_W'(a_chk[b].t3)) : SLACK_MAX;
      a_chk[b].qu = a_chk[b].uv ? dl_less(dlu, dlu_hi_dec[cls], K_W'(a_nu[b])) : SLACK_MAX;
      a_chk[b].ft = 7'(tq_size) - 7'(a_nt[b]);
      a_chk[b].fu = 7'(sq_size) - 7'(a_nu[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Record terms
  // ---------------------------------------------------------------------------
  logic [K_W-1:0] xt_max;
  logic [K_W-1:0] xu_max;

  assign xt_max   = tog_x(a_nt_max, tq_size, sh);
  assign xu_max   = syn_x(a_nu_max, sq_size, sh);

  assign o_passed = a_passed;
  assign o_chk    = a_chk;
  assign o_m_k    = K_W'(a_turns_max) << sh;
  assign o_m_x    = (xt_max > xu_max) ? xt_max : xu_max;
  assign o_g_k    = (K_W'(a_turns_max) << sh) + tog_base(a_nt_max);
  assign o_g_x    = xt_max;
  assign o_u_k    = (K_W'(a_turns_max) << sh) + K_W'(a_nu_max);
  assign o_u_x    = xu_max;
  assign o_u_n    = a_nu_max;
  assign o_g_m1   = (TIME_W + 1)'(tog_cost(a_nt_max)) - 1'b1;
  assign o_u_m1   = (TIME_W + 1)'(a_nu_max) - 1'b1;
  assign o_g_c    = ((K_W + 1)'(a_turns_max) << sh) + (K_W + 1)'(TOG_LAT + 1);
  assign o_g_cw   = ((K_W + 1)'(a_turns_max) << sh) + (K_W + 1)'(TOG_LAT + 1) + (K_W + 1)'(xt_max);
  assign o_u_c    = ((K_W + 1)'(a_turns_max) << sh) + (K_W + 1)'(1);
  assign o_u_cw   = ((K_W + 1)'(a_turns_max) << sh) + (K_W + 1)'(1) + (K_W + 1)'(xu_max);
  assign o_nt_max = a_nt_max;
  assign o_ops_n  = a_ops_n;

endmodule

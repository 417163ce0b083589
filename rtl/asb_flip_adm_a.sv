// =============================================================================
// asb_flip_adm_a.sv : admission stage A, bank counts and slacks
// =============================================================================

module asb_flip_adm_a
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input map_e                               i_map,
  input logic [NUM_CH-1:0][     SLOT_W-1:0] i_arr_blk,
  input logic [NUM_CH-1:0][            1:0] i_sf_cnt,
  input logic [NUM_CH-1:0][EVT_TICKS_W-1:0] i_evt_ticks,

  // record one cycle after the pool result
  /* verilator lint_off UNUSEDSIGNAL */
  input iss_t                   i_iss,
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  localparam slack_t SLACK_MAX = slack_t'((1 << (SLACK_W - 1)) - 1);
  localparam slack_t SLACK_NO = slack_t'(-1);

  function automatic logic [CHX_W-1:0] chx(logic [CHX_W-1:0] ch);
    chx = (NUM_CH == 1) ? '0 : ch;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel constants of the map
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][       1:0] sh;
  logic [NUM_CH-1:0][QCNT_W-1:0] tq_size;
  logic [NUM_CH-1:0][QCNT_W-1:0] sq_size;
  logic [NUM_CH-1:0][    CV_W:0] cv_size;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      sh[c]      = turn_shift(i_map, ch_t'(c), NUM_CH);
      tq_size[c] = QCNT_W'(part_size(i_map, c, NUM_CH, TQ_DEPTH));
      sq_size[c] = QCNT_W'(part_size(i_map, c, NUM_CH, SQ_DEPTH));
      cv_size[c] = (CV_W + 1)'(part_size(i_map, c, NUM_CH, CV_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Counts, deadline classes and slacks of every bank
  // ---------------------------------------------------------------------------
  logic   [CHX_W-1:0] a_ch;
  logic   [      1:0] a_sh;
  logic   [      4:0] a_dist;
  logic               a_passed;
  slack_t [  E_MAX:1] a_dl;

  assign a_ch = chx(CHX_W'(i_iss.ch));
  assign a_sh = sh[chx(a_ch)];

  // distance from the arriving block
  always_comb begin
    logic [4:0] now_pos;
    logic [4:0] iss_pos;
    logic [4:0] adv;
    now_pos  = sf_pos(i_sf_cnt[chx(a_ch)], i_arr_blk[chx(a_ch)]);
    iss_pos  = sf_pos(i_iss.sf_cnt, i_iss.arr_blk);
    adv      = (now_pos >= iss_pos) ? (now_pos - iss_pos) : (now_pos + 5'(SF_POS_N) - iss_pos);
    a_dist   = 5'(slot_sub(i_iss.arr_blk, i_iss.slot)) + adv;
    a_passed = (i_has_col && (a_dist >= 5'(WIN_SLOTS - 1))) || (i_has_row && (a_dist >= 5'(WIN_SLOTS)));
  end

  // deadline of each block event
  always_comb begin
    slack_t ticks_left;
    ticks_left = (i_evt_ticks[chx(a_ch)] == '0) ? slack_t'(-1) : slack_t'(i_evt_ticks[chx(a_ch)]) - slack_t'(1);
    for (int k = 1; k <= E_MAX; k++) begin
      a_dl[k] = ((ticks_left + slack_t'((k - 1) * BLK_TICKS_MIN)) <<< a_sh) - slack_t'(DL_MARGIN);
    end
  end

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
    d       = $signed({1'b0, a_dist});
    a_dl_ct = dl_of(a_dl, 6'sd6 - d);
    a_dl_rt = dl_of(a_dl, 6'sd7 - d);
    a_dl_cu = dl_of(a_dl, 6'sd5 - d);
    a_dl_ru = dl_of(a_dl, 6'sd7 - d);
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
  // cycles once, so the slacks and the wait offsets are one sum each.
  localparam int CLS_COL = 1;
  localparam int CLS_ROW = 0;

  thr_t c_tog;
  thr_t c_upd;
  thr_t c_cv;
  slack_t [1:0] dlt_cls;
  slack_t [1:0] dlu_cls;
  slack_t [1:0] dlt_low;  // deadline less the least slack of 3
  slack_t [1:0] dlu_low;
  slack_t [1:0] dl_gap;  // update deadline less toggle deadline
  thr_t [1:0] dlt_tog;
  thr_t [1:0] dlu_tog;
  thr_t [1:0] dlt_upd;
  thr_t [1:0] dlu_upd;
  thr_t [1:0] dlt_cv;
  thr_t [1:0] dlu_cv;

  always_comb begin
    c_tog            = thr_t'(2 * tq_size[chx(a_ch)]) - thr_t'(2 * a_nt_max);
    c_upd            = thr_t'(sq_size[chx(a_ch)]) - thr_t'(a_nu_max);
    c_cv             = -thr_t'(cv_size[chx(a_ch)]);

    dlt_cls[CLS_COL] = a_dl_ct;
    dlt_cls[CLS_ROW] = a_dl_rt;
    dlu_cls[CLS_COL] = a_dl_cu;
    dlu_cls[CLS_ROW] = a_dl_ru;
    for (int i = 0; i < 2; i++) begin
      dlt_low[i] = dlt_cls[i] - slack_t'(3);
      dlu_low[i] = dlu_cls[i] - slack_t'(3);
      dl_gap[i]  = dlu_cls[i] - dlt_cls[i];
      dlt_tog[i] = thr_t'(dlt_cls[i]) + thr_t'(2 * tq_size[chx(a_ch)]);
      dlu_tog[i] = thr_t'(dlu_cls[i]) + thr_t'(2 * tq_size[chx(a_ch)]);
      dlt_upd[i] = thr_t'(dlt_cls[i]) + thr_t'(sq_size[chx(a_ch)]);
      dlu_upd[i] = thr_t'(dlu_cls[i]) + thr_t'(sq_size[chx(a_ch)]);
      dlt_cv[i]  = thr_t'(dlt_cls[i]) + c_cv;
      dlu_cv[i]  = thr_t'(dlu_cls[i]) + c_cv;
    end
  end

  // Checks of every bank. The least of the toggle and update slacks is taken
  // by compares of the service cycles against the deadline terms, which need
  // no turn count, and the slacks under a wait are formed beside it for both
  // candidates and picked last. The values equal the least slack plus each
  // wait offset.
  bank_chk_t [BANKS-1:0] a_chk;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      int unsigned           cls;
      logic                  none;
      logic                  no_r;
      logic                  no_w;
      logic                  pick_t;
      logic                  pick_wt;
      logic        [K_W-1:0] ts;
      logic        [K_W-1:0] kt_n;
      logic        [K_W-1:0] kwt_n;
      logic        [K_W-1:0] kwu_n;
      slack_t                dlt;
      slack_t                dlu;
      slack_t                rt;
      slack_t                rwt;
      slack_t                ru;
      slack_t                rwu;

      cls = (a_ncol[b] != '0) ? CLS_COL : CLS_ROW;
      dlt = dlt_cls[cls];
      dlu = dlu_cls[cls];
      ts = K_W'(a_turns[b]) << a_sh;
      kt_n = tog_base(a_nt[b]);
      kwt_n = kt_n + tog_x(a_nt[b], tq_size[chx(a_ch)], a_sh);
      kwu_n = K_W'(a_nu[b]) + syn_x(a_nu[b], sq_size[chx(a_ch)], a_sh);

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
      rt = dlt - slack_t'(ts) - slack_t'(kt_n);
      rwt = dlt - slack_t'(ts) - slack_t'(kwt_n);
      ru = dlu - slack_t'(ts) - slack_t'(a_nu[b]);
      rwu = dlu - slack_t'(ts) - slack_t'(kwu_n);

      // The first merge turn is never before cycle 3, so a slack below 3
      // cannot be met and is marked as such.
      none = !a_chk[b].tv && !a_chk[b].uv;
      no_r    = (a_chk[b].tv && (slack_t'(a_chk[b].kt) > dlt_low[cls])) ||
          (a_chk[b].uv && (slack_t'(a_chk[b].ku) > dlu_low[cls]));
      no_w    = (a_chk[b].tv && (slack_t'(a_chk[b].kwt) > dlt_low[cls])) ||
          (a_chk[b].uv && (slack_t'(a_chk[b].kwu) > dlu_low[cls]));
      pick_t = !a_chk[b].uv || (a_chk[b].tv && ((slack_t'(a_nu[b]) - slack_t'(kt_n)) < dl_gap[cls]));
      pick_wt = !a_chk[b].uv || (a_chk[b].tv && ((slack_t'(kwu_n) - slack_t'(kwt_n)) < dl_gap[cls]));

      if (no_r) a_chk[b].r = SLACK_NO;
      else if (none) a_chk[b].r = SLACK_MAX;
      else a_chk[b].r = pick_t ? rt : ru;

      if (no_w) begin
        a_chk[b].rw     = SLACK_NO;
        a_chk[b].rw_tog = thr_t'(SLACK_NO) + c_tog;
        a_chk[b].rw_upd = thr_t'(SLACK_NO) + c_upd;
        a_chk[b].rw_cv  = thr_t'(SLACK_NO) + c_cv;
      end else if (none) begin
        a_chk[b].rw     = SLACK_MAX;
        a_chk[b].rw_tog = thr_t'(SLACK_MAX) + c_tog;
        a_chk[b].rw_upd = thr_t'(SLACK_MAX) + c_upd;
        a_chk[b].rw_cv  = thr_t'(SLACK_MAX) + c_cv;
      end else if (pick_wt) begin
        a_chk[b].rw     = rwt;
        a_chk[b].rw_tog = dlt_tog[cls] - thr_t'(2 * a_nt_max) - thr_t'(ts) - thr_t'(kwt_n);
        a_chk[b].rw_upd = dlt_upd[cls] - thr_t'(a_nu_max) - thr_t'(ts) - thr_t'(kwt_n);
        a_chk[b].rw_cv  = dlt_cv[cls] - thr_t'(ts) - thr_t'(kwt_n);
      end else begin
        a_chk[b].rw     = rwu;
        a_chk[b].rw_tog = dlu_tog[cls] - thr_t'(2 * a_nt_max) - thr_t'(ts) - thr_t'(kwu_n);
        a_chk[b].rw_upd = dlu_upd[cls] - thr_t'(a_nu_max) - thr_t'(ts) - thr_t'(kwu_n);
        a_chk[b].rw_cv  = dlu_cv[cls] - thr_t'(ts) - thr_t'(kwu_n);
      end

      a_chk[b].qt = a_chk[b].tv ? (dlt - slack_t'(a_chk[b].t3)) : SLACK_MAX;
      a_chk[b].qu = a_chk[b].uv ? (dlu - slack_t'(a_nu[b])) : SLACK_MAX;
      a_chk[b].ft = 7'(tq_size[chx(a_ch)]) - 7'(a_nt[b]);
      a_chk[b].fu = 7'(sq_size[chx(a_ch)]) - 7'(a_nu[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Record terms
  // ---------------------------------------------------------------------------
  logic [K_W-1:0] xt_max;
  logic [K_W-1:0] xu_max;

  assign xt_max   = tog_x(a_nt_max, tq_size[chx(a_ch)], a_sh);
  assign xu_max   = syn_x(a_nu_max, sq_size[chx(a_ch)], a_sh);

  assign o_passed = a_passed;
  assign o_chk    = a_chk;
  assign o_m_k    = K_W'(a_turns_max) << a_sh;
  assign o_m_x    = (xt_max > xu_max) ? xt_max : xu_max;
  assign o_g_k    = (K_W'(a_turns_max) << a_sh) + tog_base(a_nt_max);
  assign o_g_x    = xt_max;
  assign o_u_k    = (K_W'(a_turns_max) << a_sh) + K_W'(a_nu_max);
  assign o_u_x    = xu_max;
  assign o_u_n    = a_nu_max;
  assign o_g_m1   = (TIME_W + 1)'(tog_cost(a_nt_max)) - 1'b1;
  assign o_u_m1   = (TIME_W + 1)'(a_nu_max) - 1'b1;
  assign o_g_c    = ((K_W + 1)'(a_turns_max) << a_sh) + (K_W + 1)'(TOG_LAT + 1);
  assign o_g_cw   = ((K_W + 1)'(a_turns_max) << a_sh) + (K_W + 1)'(TOG_LAT + 1) + (K_W + 1)'(xt_max);
  assign o_u_c    = ((K_W + 1)'(a_turns_max) << a_sh) + (K_W + 1)'(1);
  assign o_u_cw   = ((K_W + 1)'(a_turns_max) << a_sh) + (K_W + 1)'(1) + (K_W + 1)'(xu_max);
  assign o_nt_max = a_nt_max;
  assign o_ops_n  = a_ops_n;

endmodule

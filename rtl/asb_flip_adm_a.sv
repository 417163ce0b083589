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
  logic [TURN_W-1:0] a_turns_max;
  logic [NKEY_W-1:0] a_nt_max;
  logic [NKEY_W-1:0] a_nu_max;

  always_comb begin
    a_turns_max = '0;
    a_nt_max    = '0;
    a_nu_max    = '0;
    for (int k = 1; k <= NKEY_MAX; k++) begin
      logic ge_turns;
      logic ge_nt;
      logic ge_nu;
      ge_turns = 1'b0;
      ge_nt    = 1'b0;
      ge_nu    = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        ge_turns |= (a_turns[b] >= TURN_W'(k));
        ge_nt |= (a_nt[b] >= NKEY_W'(k));
        ge_nu |= (a_nu[b] >= NKEY_W'(k));
      end
      if (ge_turns) a_turns_max = TURN_W'(k);
      if (ge_nt) a_nt_max = NKEY_W'(k);
      if (ge_nu) a_nu_max = NKEY_W'(k);
    end
  end

  // bank service time and oversize wait
  function automatic logic [K_W-1:0] tog_k(logic [TURN_W-1:0] turns, logic [NKEY_W-1:0] nt, logic [1:0] s);
    tog_k = (K_W'(turns) << s) + K_W'(TOG_LAT) + K_W'(tog_cost(nt));
  endfunction

  function automatic logic [K_W-1:0] tog_x(logic [NKEY_W-1:0] nt, logic [QCNT_W-1:0] size, logic [1:0] s);
    tog_x = (K_W'(nt) > K_W'(size)) ? ((K_W'(1) << s) + K_W'(TOG_LAT) + K_W'(tog_cost(NKEY_W'(nt - NKEY_W'(size))))) :
        '0;
  endfunction

  function automatic logic [K_W-1:0] syn_x(logic [NKEY_W-1:0] nu, logic [QCNT_W-1:0] size, logic [1:0] s);
    syn_x = (K_W'(nu) > K_W'(size)) ? ((K_W'(1) << s) + K_W'(1) + (K_W'(nu) - K_W'(size))) : '0;
  endfunction

  bank_chk_t [BANKS-1:0] a_chk;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      slack_t dlt;
      slack_t dlu;
      slack_t rt;
      slack_t rwt;
      slack_t ru;
      slack_t rwu;
      logic [K_W-1:0] xt;
      logic [K_W-1:0] xu;
      dlt = (a_ncol[b] != '0) ? a_dl_ct : a_dl_rt;
      dlu = (a_ncol[b] != '0) ? a_dl_cu : a_dl_ru;
      xt  = tog_x(a_nt[b], tq_size[chx(a_ch)], a_sh);
      xu  = syn_x(a_nu[b], sq_size[chx(a_ch)], a_sh);

      a_chk[b].tv  = (a_nt[b] != '0);
      a_chk[b].uv  = (a_nu[b] != '0);
      a_chk[b].nt  = a_nt[b];
      a_chk[b].nu  = a_nu[b];
      a_chk[b].num = a_nu[b] - NKEY_W'(a_chk[b].uv);
      a_chk[b].t3  = 6'(tog_cost(a_nt[b]));
      a_chk[b].t3m = 6'(tog_cost(a_nt[b])) - 6'(a_chk[b].tv);
      a_chk[b].kt  = tog_k(a_turns[b], a_nt[b], a_sh);
      a_chk[b].kwt = a_chk[b].kt + xt;
      a_chk[b].ku  = (K_W'(a_turns[b]) << a_sh) + K_W'(a_nu[b]);
      a_chk[b].kwu = a_chk[b].ku + xu;

      // The first merge turn is never before cycle 3, so a bound below 3
      // cannot be met and is marked as such.
      rt  = dlt - slack_t'(a_chk[b].kt);
      rwt = dlt - slack_t'(a_chk[b].kwt);
      ru  = dlu - slack_t'(a_chk[b].ku);
      rwu = dlu - slack_t'(a_chk[b].kwu);
      if (!a_chk[b].tv) begin
        rt  = SLACK_MAX;
        rwt = SLACK_MAX;
      end
      if (!a_chk[b].uv) begin
        ru  = SLACK_MAX;
        rwu = SLACK_MAX;
      end
      a_chk[b].qt = a_chk[b].tv ? (dlt - slack_t'(a_chk[b].t3)) : SLACK_MAX;
      a_chk[b].qu = a_chk[b].uv ? (dlu - slack_t'(a_nu[b])) : SLACK_MAX;
      a_chk[b].r  = (rt < ru) ? rt : ru;
      a_chk[b].rw = (rwt < rwu) ? rwt : rwu;
      if (a_chk[b].r < slack_t'(3)) a_chk[b].r = SLACK_NO;
      if (a_chk[b].rw < slack_t'(3)) a_chk[b].rw = SLACK_NO;
      a_chk[b].rw_tog = thr_t'(a_chk[b].rw) + thr_t'(2 * tq_size[chx(a_ch)]) - thr_t'(2 * a_nt_max);
      a_chk[b].rw_upd = thr_t'(a_chk[b].rw) + thr_t'(sq_size[chx(a_ch)]) - thr_t'(a_nu_max);
      a_chk[b].rw_cv = thr_t'(a_chk[b].rw) - thr_t'(cv_size[chx(a_ch)]);
      a_chk[b].ft = 7'(tq_size[chx(a_ch)]) - 7'(a_nt[b]);
      a_chk[b].fu = 7'(sq_size[chx(a_ch)]) - 7'(a_nu[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Record terms
  // ---------------------------------------------------------------------------
  logic [K_W-1:0] xt_max;
  logic [K_W-1:0] xu_max;

  assign xt_max = tog_x(a_nt_max, tq_size[chx(a_ch)], a_sh);
  assign xu_max = syn_x(a_nu_max, sq_size[chx(a_ch)], a_sh);

  assign o_passed = a_passed;
  assign o_chk    = a_chk;
  assign o_m_k    = K_W'(a_turns_max) << a_sh;
  assign o_m_x    = (xt_max > xu_max) ? xt_max : xu_max;
  assign o_g_k    = tog_k(a_turns_max, a_nt_max, a_sh);
  assign o_g_x    = xt_max;
  assign o_u_k    = (K_W'(a_turns_max) << a_sh) + K_W'(a_nu_max);
  assign o_u_x    = xu_max;
  assign o_u_n    = a_nu_max;
  assign o_g_m1   = (TIME_W+1)'(tog_cost(a_nt_max)) - 1'b1;
  assign o_u_m1   = (TIME_W+1)'(a_nu_max) - 1'b1;
  assign o_g_c    = ((K_W+1)'(a_turns_max) << a_sh) + (K_W+1)'(TOG_LAT + 1);
  assign o_g_cw   = ((K_W+1)'(a_turns_max) << a_sh) + (K_W+1)'(TOG_LAT + 1) + (K_W+1)'(xt_max);
  assign o_u_c    = ((K_W+1)'(a_turns_max) << a_sh) + (K_W+1)'(1);
  assign o_u_cw   = ((K_W+1)'(a_turns_max) << a_sh) + (K_W+1)'(1) + (K_W+1)'(xu_max);
  assign o_nt_max = a_nt_max;
  assign o_ops_n  = a_ops_n;

endmodule

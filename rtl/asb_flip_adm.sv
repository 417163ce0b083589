// =============================================================================
// asb_flip_adm.sv : landing-time admission of pool records
// =============================================================================

module asb_flip_adm
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  map_e                                  i_map,
  input  epoch_t [NUM_CH-1:0]                   i_epoch,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]         i_arr_blk,
  input  logic [NUM_CH-1:0][1:0]                i_sf_cnt,
  input  logic [NUM_CH-1:0][7:0]                i_evt_ticks,
  input  logic [NUM_CH-1:0]                     i_flush,

  // record one cycle after the pool result
  input  logic                                  i_valid,
  // the role is not used: distances come from the slots
  /* verilator lint_off UNUSEDSIGNAL */
  input  iss_t                                  i_iss,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                  i_ops,
  input  logic                                  i_has_col,
  input  logic                                  i_has_row,
  input  bank_keys_t [BANKS-1:0]                i_keys,
  input  logic [5:0]                            i_cw,

  // entries leaving the queues and freed column vectors
  input  logic [BANKS-1:0][NUM_CH-1:0]          i_tog_pop,
  input  logic [BANKS-1:0][NUM_CH-1:0]          i_syn_pop,
  input  logic [NUM_CH-1:0]                     i_cv_free,

  // decision, registered
  output logic                                  o_acc,
  output logic                                  o_rej,
  output logic [NUM_CH-1:0][5:0]                o_late_reject,

  // records in the two stages
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0]      o_pend,
  output logic [NUM_CH-1:0]                     o_busy
);

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int K_W   = 9;

  typedef logic signed [SLACK_W-1:0] slack_t;

  localparam slack_t SLACK_MAX = slack_t'((1 << (SLACK_W - 1)) - 1);
  localparam slack_t SLACK_NO  = slack_t'(-1);

  function automatic logic [CHX_W-1:0] chx(logic [CHX_W-1:0] ch);
    chx = (NUM_CH == 1) ? '0 : ch;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel constants of the map
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][1:0]        sh;
  logic [NUM_CH-1:0][QCNT_W-1:0] tq_size;
  logic [NUM_CH-1:0][QCNT_W-1:0] sq_size;
  logic [NUM_CH-1:0][CV_W:0]     cv_size;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      sh[c]      = turn_shift(i_map, ch_t'(c), NUM_CH);
      tq_size[c] = QCNT_W'(part_size(i_map, c, NUM_CH, TQ_DEPTH));
      sq_size[c] = QCNT_W'(part_size(i_map, c, NUM_CH, SQ_DEPTH));
      cv_size[c] = (CV_W+1)'(part_size(i_map, c, NUM_CH, CV_DEPTH));
    end
  end

  // ===========================================================================
  // Stage A: counts, deadline classes and slacks of every bank
  // ===========================================================================
  logic [CHX_W-1:0] a_ch;
  logic [1:0]       a_sh;
  logic [4:0]       a_dist;
  logic             a_passed;
  slack_t [E_MAX:1] a_dl;

  assign a_ch = chx(CHX_W'(i_iss.ch));
  assign a_sh = sh[chx(a_ch)];

  // distance of the issuing group slot from the arriving block now
  always_comb begin
    logic [4:0] now_pos;
    logic [4:0] iss_pos;
    logic [4:0] adv;
    now_pos = sf_pos(i_sf_cnt[chx(a_ch)], i_arr_blk[chx(a_ch)]);
    iss_pos = sf_pos(i_iss.sf_cnt, i_iss.arr_blk);
    adv     = (now_pos >= iss_pos) ? (now_pos - iss_pos) : (now_pos + 5'd28 - iss_pos);
    a_dist  = 5'(slot_sub(i_iss.arr_blk, i_iss.slot)) + adv;
    a_passed = (i_has_col && (a_dist >= 5'd6)) || (i_has_row && (a_dist >= 5'd7));
  end

  // last cycle, after the decision, at which an operation due at event k may land
  always_comb begin
    slack_t ticks_left;
    ticks_left = (i_evt_ticks[chx(a_ch)] == '0) ? slack_t'(-1) : slack_t'(i_evt_ticks[chx(a_ch)]) - slack_t'(1);
    for (int k = 1; k <= E_MAX; k++) begin
      a_dl[k] = ((ticks_left + slack_t'((k - 1) * BLK_TICKS_MIN)) <<< a_sh) - slack_t'(DL_MARGIN);
    end
  end

  function automatic slack_t dl_of(slack_t [E_MAX:1] dl, logic signed [5:0] k);
    if (k <= 6'sd1)      dl_of = dl[1];
    else if (k == 6'sd2) dl_of = dl[2];
    else                 dl_of = dl[3];
  endfunction

  slack_t a_dl_ct;
  slack_t a_dl_rt;
  slack_t a_dl_cu;
  slack_t a_dl_ru;

  // toggles are due when their block exits, updates when the flag of their
  // group is taken with the exiting block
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

  // record maxima by thermometer: level k is set when some bank reaches k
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
        ge_nt    |= (a_nt[b] >= NKEY_W'(k));
        ge_nu    |= (a_nu[b] >= NKEY_W'(k));
      end
      if (ge_turns) a_turns_max = TURN_W'(k);
      if (ge_nt)    a_nt_max    = NKEY_W'(k);
      if (ge_nu)    a_nu_max    = NKEY_W'(k);
    end
  end

  // service figures of one bank: time to land its entries after the record's
  // first merge turn, and the extra wait of a record larger than the share
  function automatic logic [K_W-1:0] tog_k(logic [TURN_W-1:0] turns, logic [NKEY_W-1:0] nt,
                                           logic [1:0] s);
    tog_k = (K_W'(turns) << s) + K_W'(TOG_LAT) + K_W'(tog_cost(nt));
  endfunction

  function automatic logic [K_W-1:0] tog_x(logic [NKEY_W-1:0] nt, logic [QCNT_W-1:0] size,
                                           logic [1:0] s);
    tog_x = (K_W'(nt) > K_W'(size))
            ? ((K_W'(1) << s) + K_W'(TOG_LAT) + K_W'(tog_cost(NKEY_W'(nt - NKEY_W'(size))))) : '0;
  endfunction

  function automatic logic [K_W-1:0] syn_x(logic [NKEY_W-1:0] nu, logic [QCNT_W-1:0] size,
                                           logic [1:0] s);
    syn_x = (K_W'(nu) > K_W'(size)) ? ((K_W'(1) << s) + K_W'(1) + (K_W'(nu) - K_W'(size))) : '0;
  endfunction

  typedef struct packed {
    logic              tv;                               // toggle entries present
    logic              uv;                               // update entries present
    logic [5:0]        t3;                               // toggle service of the entries
    logic [NKEY_W-1:0] nt;
    logic [NKEY_W-1:0] nu;
    logic [K_W-1:0]    kt;
    logic [K_W-1:0]    kwt;
    logic [K_W-1:0]    ku;
    logic [K_W-1:0]    kwu;
    slack_t            qt;                               // bound on the toggle horizon
    slack_t            qu;
    slack_t            r;                                // bound on the merge horizon
    slack_t            rw;                               // the same when the record may wait
    logic signed [6:0] ft;                               // queue space left after the record
    logic signed [6:0] fu;
  } bank_chk_t;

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
      a_chk[b].t3  = 6'(tog_cost(a_nt[b]));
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
      if (a_chk[b].r < slack_t'(3))  a_chk[b].r  = SLACK_NO;
      if (a_chk[b].rw < slack_t'(3)) a_chk[b].rw = SLACK_NO;
      a_chk[b].ft = 7'(tq_size[chx(a_ch)]) - 7'(a_nt[b]);
      a_chk[b].fu = 7'(sq_size[chx(a_ch)]) - 7'(a_nu[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A to D registers
  // ---------------------------------------------------------------------------
  logic                  d_valid_r;
  logic [CHX_W-1:0]      d_ch_r;
  epoch_t                d_epoch_r;
  logic [SLOT_W-1:0]     d_slot_r;
  logic                  d_ops_r;
  logic                  d_has_col_r;
  logic                  d_has_row_r;
  logic                  d_passed_r;
  logic [5:0]            d_cw_r;
  bank_chk_t [BANKS-1:0] d_chk_r;
  logic [K_W-1:0]        d_m_k_r;                        // merge turns of the record, in cycles
  logic [K_W-1:0]        d_m_x_r;                        // extra wait of an oversize record
  logic [K_W-1:0]        d_g_k_r;
  logic [K_W-1:0]        d_g_x_r;
  logic [5:0]            d_g_t3_r;
  logic [K_W-1:0]        d_u_k_r;
  logic [K_W-1:0]        d_u_x_r;
  logic [NKEY_W-1:0]     d_u_n_r;
  logic [NKEY_W-1:0]     d_nt_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= i_valid && !i_flush[chx(a_ch)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      logic [K_W-1:0] xt_max;
      logic [K_W-1:0] xu_max;
      xt_max       = tog_x(a_nt_max, tq_size[chx(a_ch)], a_sh);
      xu_max       = syn_x(a_nu_max, sq_size[chx(a_ch)], a_sh);
      d_ch_r      <= a_ch;
      d_epoch_r   <= i_iss.epoch;
      d_slot_r    <= i_iss.slot;
      d_ops_r     <= i_ops;
      d_has_col_r <= i_has_col;
      d_has_row_r <= i_has_row;
      d_passed_r  <= a_passed;
      d_cw_r      <= i_cw;
      d_chk_r     <= a_chk;
      d_m_k_r     <= K_W'(a_turns_max) << a_sh;
      d_m_x_r     <= (xt_max > xu_max) ? xt_max : xu_max;
      d_g_k_r     <= tog_k(a_turns_max, a_nt_max, a_sh);
      d_g_x_r     <= xt_max;
      d_g_t3_r    <= 6'(tog_cost(a_nt_max));
      d_u_k_r     <= (K_W'(a_turns_max) << a_sh) + K_W'(a_nu_max);
      d_u_x_r     <= xu_max;
      d_u_n_r     <= a_nu_max;
      d_nt_max_r  <= a_nt_max;
    end
  end

  // ===========================================================================
  // Stage D: decision against the channel's backlog
  // ===========================================================================
  // Horizons are kept as cycles from the present and count down by one a
  // cycle: toggle accept and update landing per bank (ht, hu), last merge turn
  // of the admitted records (mh), and bounds over all banks (gh, uh).
  logic [NUM_CH-1:0][BANKS-1:0][TIME_W-1:0] ht_r;
  logic [NUM_CH-1:0][BANKS-1:0][TIME_W-1:0] hu_r;
  logic [NUM_CH-1:0][BANKS-1:0][BL_W-1:0]   blt_r;
  logic [NUM_CH-1:0][BANKS-1:0][BL_W-1:0]   blu_r;
  logic [NUM_CH-1:0][TIME_W-1:0]            mh_r;
  logic [NUM_CH-1:0][TIME_W-1:0]            gh_r;
  logic [NUM_CH-1:0][TIME_W-1:0]            uh_r;
  logic [NUM_CH-1:0][CV_W:0]                cvq_r;

  logic                            d_live;
  logic                            may_wait;
  logic [BANKS-1:0]                bank_ok;
  logic                            accept;
  logic [TIME_W:0]                 base_w;
  logic [TIME_W:0]                 first;
  logic [BANKS-1:0][TIME_W:0]      ht_new;
  logic [BANKS-1:0][TIME_W:0]      hu_new;
  logic [TIME_W:0]                 mh_new;
  logic [TIME_W:0]                 gh_new;
  logic [TIME_W:0]                 uh_new;

  function automatic logic [TIME_W:0] tmax(logic [TIME_W:0] a, logic [TIME_W:0] b);
    tmax = (a > b) ? a : b;
  endfunction

  // The all-bank horizons are rebuilt every cycle from the largest bank
  // horizon. Summing each record's largest bank instead would charge a long
  // group decode as if all its entries sat in one bank, and a record held by
  // a full queue would then be rejected at the acceptance load.
  logic [NUM_CH-1:0][TIME_W-1:0] ht_max;
  logic [NUM_CH-1:0][TIME_W-1:0] hu_max;

  // balanced tree over the banks padded to 64, six levels
  localparam int MAX_LEVELS = 6;

  function automatic logic [TIME_W-1:0] bank_max(logic [BANKS-1:0][TIME_W-1:0] h);
    logic [(1 << MAX_LEVELS)-1:0][TIME_W-1:0] level;
    level = '0;
    for (int b = 0; b < BANKS; b++) level[b] = h[b];
    for (int k = MAX_LEVELS - 1; k >= 0; k--) begin
      for (int i = 0; i < (1 << k); i++) begin
        level[i] = (level[i] > level[i + (1 << k)]) ? level[i] : level[i + (1 << k)];
      end
    end
    bank_max = level[0];
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ht_max[c] = bank_max(ht_r[c]);
      hu_max[c] = bank_max(hu_r[c]);
    end
  end

  always_comb begin
    logic [TIME_W-1:0] m;
    logic [TIME_W-1:0] g;
    logic [TIME_W-1:0] u;
    logic              wait_t;
    logic              wait_u;
    logic              wait_cv;
    logic [TIME_W+1:0] rel_t;
    logic [TIME_W+1:0] rel_u;
    m = mh_r[chx(d_ch_r)];
    g = gh_r[chx(d_ch_r)];
    u = uh_r[chx(d_ch_r)];

    d_live = d_valid_r && (d_epoch_r == i_epoch[chx(d_ch_r)]) && !i_flush[chx(d_ch_r)];

    // A bank whose share cannot take the record behind what is admitted, or a
    // full column vector share, may hold the merge. The record is then timed
    // from the moment every earlier entry has left.
    wait_t = 1'b0;
    wait_u = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      wait_t |= ($signed({2'b0, blt_r[chx(d_ch_r)][b]}) > (BL_W+2)'(d_chk_r[b].ft));
      wait_u |= ($signed({2'b0, blu_r[chx(d_ch_r)][b]}) > (BL_W+2)'(d_chk_r[b].fu));
    end
    wait_cv  = d_has_col_r && (cvq_r[chx(d_ch_r)] >= cv_size[chx(d_ch_r)]);
    may_wait = wait_t || wait_u || wait_cv;

    // A full toggle share frees room for the record once all but its last
    // (share - entries) admitted entries have left. Accepts of one engine are
    // at least two cycles apart and updates one, so that moment is the bound
    // on the last accept or landing less those spacings.
    rel_t  = (TIME_W+2)'(g) - (TIME_W+2)'(2 * tq_size[chx(d_ch_r)]) + (TIME_W+2)'(2 * d_nt_max_r);
    rel_u  = (TIME_W+2)'(u) - (TIME_W+2)'(sq_size[chx(d_ch_r)]) + (TIME_W+2)'(d_u_n_r);
    base_w = (TIME_W+1)'(m);
    if (wait_t && !rel_t[TIME_W+1]) base_w = tmax(base_w, rel_t[TIME_W:0]);
    if (wait_u && !rel_u[TIME_W+1]) base_w = tmax(base_w, rel_u[TIME_W:0]);
    if (wait_cv) base_w = tmax(base_w, (TIME_W+1)'(g) + (TIME_W+1)'(cv_size[chx(d_ch_r)]));

    for (int b = 0; b < BANKS; b++) begin
      bank_ok[b] = ($signed({2'b0, ht_r[chx(d_ch_r)][b]}) <= d_chk_r[b].qt)
                   && ($signed({2'b0, hu_r[chx(d_ch_r)][b]}) <= d_chk_r[b].qu)
                   && (may_wait ? ($signed({1'b0, base_w}) < d_chk_r[b].rw)
                                : ($signed({2'b0, m}) < d_chk_r[b].r));
    end
    accept = d_live && (!d_ops_r || (!d_passed_r && (&bank_ok)));

    // new horizons, one cycle on
    first = tmax((may_wait ? base_w : (TIME_W+1)'(m)) + 1'b1, (TIME_W+1)'(3));
    for (int b = 0; b < BANKS; b++) begin
      ht_new[b] = tmax((TIME_W+1)'(ht_r[chx(d_ch_r)][b]) + (TIME_W+1)'(d_chk_r[b].t3),
                       first + (TIME_W+1)'(may_wait ? d_chk_r[b].kwt : d_chk_r[b].kt)) - 1'b1;
      hu_new[b] = tmax((TIME_W+1)'(hu_r[chx(d_ch_r)][b]) + (TIME_W+1)'(d_chk_r[b].nu),
                       first + (TIME_W+1)'(may_wait ? d_chk_r[b].kwu : d_chk_r[b].ku)) - 1'b1;
    end
    mh_new = first + (TIME_W+1)'(d_m_k_r) + (may_wait ? (TIME_W+1)'(d_m_x_r) : '0) - (TIME_W+1)'(2);
    gh_new = tmax((TIME_W+1)'(ht_max[chx(d_ch_r)]) + (TIME_W+1)'(d_g_t3_r),
                  first + (TIME_W+1)'(d_g_k_r) + (may_wait ? (TIME_W+1)'(d_g_x_r) : '0)) - 1'b1;
    uh_new = tmax((TIME_W+1)'(hu_max[chx(d_ch_r)]) + (TIME_W+1)'(d_u_n_r),
                  first + (TIME_W+1)'(d_u_k_r) + (may_wait ? (TIME_W+1)'(d_u_x_r) : '0)) - 1'b1;
  end

  function automatic logic [TIME_W-1:0] dec_sat(logic [TIME_W-1:0] t);
    dec_sat = (t == '0) ? '0 : t - 1'b1;
  endfunction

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
  // Backlog state
  // ---------------------------------------------------------------------------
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
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic take;
        take = accept && d_ops_r && (d_ch_r == CHX_W'(c));
        for (int b = 0; b < BANKS; b++) begin
          ht_r[c][b]  <= (take && d_chk_r[b].tv) ? clip(ht_new[b]) : dec_sat(ht_r[c][b]);
          hu_r[c][b]  <= (take && d_chk_r[b].uv) ? clip(hu_new[b]) : dec_sat(hu_r[c][b]);
          blt_r[c][b] <= blt_r[c][b] + (take ? BL_W'(d_chk_r[b].nt) : '0) - BL_W'(i_tog_pop[b][c]);
          blu_r[c][b] <= blu_r[c][b] + (take ? BL_W'(d_chk_r[b].nu) : '0) - BL_W'(i_syn_pop[b][c]);
        end
        mh_r[c]  <= take ? clip(mh_new) : dec_sat(mh_r[c]);
        gh_r[c]  <= take ? clip(gh_new) : tog_empty[c] ? tmin(dec_sat(ht_max[c]), GH_EMPTY)
                                                      : dec_sat(ht_max[c]);
        uh_r[c]  <= take ? clip(uh_new) : syn_empty[c] ? tmin(dec_sat(hu_max[c]), UH_EMPTY)
                                                      : dec_sat(hu_max[c]);
        cvq_r[c] <= cvq_r[c] + (CV_W+1)'(take && d_has_col_r) - (CV_W+1)'(i_cv_free[c]);

        // epoch change: the channel's backlog is gone with its partition
        if (i_flush[c]) begin
          ht_r[c]  <= '0;
          hu_r[c]  <= '0;
          blt_r[c] <= '0;
          blu_r[c] <= '0;
          mh_r[c]  <= '0;
          gh_r[c]  <= '0;
          uh_r[c]  <= '0;
          cvq_r[c] <= '0;
        end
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
  always_comb begin
    o_pend = '0;
    o_busy = '0;
    if (i_valid && (i_iss.epoch == i_epoch[chx(a_ch)])) begin
      o_busy[a_ch] = 1'b1;
      if (i_has_row) o_pend[a_ch][slot_add(i_iss.slot, SLOT_W'(1))] = 1'b1;
      if (i_has_col) o_pend[a_ch][slot_sub(i_iss.slot, SLOT_W'(1))] = 1'b1;
    end
    if (d_live) begin
      o_busy[chx(d_ch_r)] = 1'b1;
      if (d_has_row_r) o_pend[chx(d_ch_r)][slot_add(d_slot_r, SLOT_W'(1))] = 1'b1;
      if (d_has_col_r) o_pend[chx(d_ch_r)][slot_sub(d_slot_r, SLOT_W'(1))] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    // admitted entries never leave a queue faster than they were admitted
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_blt : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c])
        i_tog_pop[b][c] |-> (blt_r[c][b] != '0));
      a_blu : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c])
        i_syn_pop[b][c] |-> (blu_r[c][b] != '0));
    end

    a_cvq : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c])
      i_cv_free[c] |-> (cvq_r[c] != '0));
  end

  // an admitted record never asks a horizon past the counter range
  a_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && d_ops_r |-> !mh_new[TIME_W] && !gh_new[TIME_W] && !uh_new[TIME_W]);
`endif

endmodule

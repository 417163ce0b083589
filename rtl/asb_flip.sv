// =============================================================================
// asb_flip.sv : own clears, landing admission, merged updates and toggles
// =============================================================================

module asb_flip
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH      = MAX_CH,
  parameter int BUILT_BANKS = BANKS
) (
  input logic                                 i_clk,
  input logic                                 i_rst_n,
  input map_e                                 i_map,
  input epoch_t [NUM_CH-1:0]                  i_epoch,
  input logic   [NUM_CH-1:0][     SLOT_W-1:0] i_arr_blk,
  input logic   [NUM_CH-1:0][            1:0] i_sf_cnt,
  input logic   [NUM_CH-1:0][EVT_TICKS_W-1:0] i_evt_ticks,

  // issue bus at the scheduler output
  input logic i_iss_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input iss_t i_iss,
  /* verilator lint_on UNUSEDSIGNAL */

  // pool results
  input logic                                     i_res_valid,
  input iss_t                                     i_res_iss,
  input logic [BANKS-1:0]                         i_res_lane_valid,
  input logic [BANKS-1:0][CW_HI_W-1:0]            i_res_lane_hi,
  input logic [BANKS-1:0]                         i_res_accept,
  input logic [BANKS-1:0]                         i_res_fail,
  input logic [BANKS-1:0]                         i_res_reject,
  input logic [BANKS-1:0][        1:0]            i_res_nerr,
  input logic [BANKS-1:0][  BCH_T-1:0][POS_W-1:0] i_res_pos,

  // own clears
  output logic [ BANKS-1:0]              o_clr_valid,
  output ch_t                            o_clr_ch,
  output logic [SLOT_W-1:0]              o_clr_slot,
  output logic [ BANKS-1:0][CW_HI_W-1:0] o_clr_hi,

  // crossing updates, one port per channel and syndrome bank
  output logic [NUM_CH-1:0][BANKS-1:0]              o_upd_valid,
  output logic [NUM_CH-1:0][BANKS-1:0][ SLOT_W-1:0] o_upd_slot,
  output logic [NUM_CH-1:0][BANKS-1:0][CW_HI_W-1:0] o_upd_hi,
  output logic [NUM_CH-1:0][BANKS-1:0][  SYN_W-1:0] o_upd_val,

  // toggles, one request per channel and toggle bank
  output logic [NUM_CH-1:0][BANKS-1:0]               o_tog_valid,
  input  logic [NUM_CH-1:0][BANKS-1:0]               i_tog_ready,
  output logic [NUM_CH-1:0][BANKS-1:0][  SLOT_W-1:0] o_tog_slot,
  output logic [NUM_CH-1:0][BANKS-1:0][ CW_HI_W-1:0] o_tog_hi,
  output logic [NUM_CH-1:0][BANKS-1:0][ROW_BITS-1:0] o_tog_mask,

  // state towards the scheduler
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0] o_busy,
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0] o_pend,
  output logic [NUM_CH-1:0]                o_share_ok,
  output logic [NUM_CH-1:0]                o_idle,

  // statistics, per channel and cycle
  output logic [NUM_CH-1:0]             o_stall,
  output logic [NUM_CH-1:0][STAT_W-1:0] o_stale,
  output logic [NUM_CH-1:0][STAT_W-1:0] o_tail_reject,
  output logic [NUM_CH-1:0][STAT_W-1:0] o_late_reject,
  output logic [NUM_CH-1:0][STAT_W-1:0] o_dec_fail
);

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Every use of a channel index goes through chx. The single-channel build
  // keeps a one-bit index, which would otherwise reach past its one-entry arrays
  // where the netlist may return any value.
  function automatic logic [CHX_W-1:0] chx(logic [CHX_W-1:0] ch);
    chx = (NUM_CH == 1) ? '0 : ch;
  endfunction

  // ---------------------------------------------------------------------------
  // Calendar and epoch changes
  // ---------------------------------------------------------------------------
  logic   [       1:0] cal_r;
  epoch_t [NUM_CH-1:0] epoch_r;
  logic   [NUM_CH-1:0] epoch_chg;
  map_e                map_r;

  // The map is registered because it fans out to every bank and to the
  // address pins of the record RAM tiles. It changes only while the flip
  // path is idle, so the extra cycle is never seen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_r   <= '0;
      epoch_r <= '0;
      map_r   <= MAP_1X400;
    end else begin
      cal_r   <= cal_r + 1'b1;
      epoch_r <= i_epoch;
      map_r   <= i_map;
    end
  end

  // epoch change per channel
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) epoch_chg[c] = (i_epoch[c] != epoch_r[c]);
  end

  // ---------------------------------------------------------------------------
  // Result intake and bank keys
  // ---------------------------------------------------------------------------
  logic       [ CHX_W-1:0] res_ch;
  logic       [NUM_CH-1:0] cur_at;
  logic       [NUM_CH-1:0] live_at;
  logic                    res_cur;
  logic                    res_live;
  logic       [ BANKS-1:0] act_raw;
  logic       [ BANKS-1:0] act;
  logic       [ FLIPS-1:0] fv_raw;
  logic       [ BANKS-1:0] tv_raw;
  logic                    col_raw;
  rec_t                    rec;
  logic                    rec_store;
  bank_keys_t [ BANKS-1:0] keys;

  // A layout build drops the flips whose update or toggle falls in a bank
  // that it leaves out.
  function automatic logic built(int lane, logic [BANK_W-1:0] bank, logic row);
    built = (BUILT_BANKS >= BANKS) || ((int'(bank) < BUILT_BANKS) && (!row || (lane < BUILT_BANKS)));
  endfunction

  assign res_ch = CHX_W'(i_res_iss.ch);

  // The epoch and generation checks are formed against every channel and the
  // result's channel picks one last, to keep its select off the front of
  // these late paths.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      cur_at[c] = (i_res_iss.epoch == i_epoch[c]);
      live_at[c] = cur_at[c] &&
          !gen_stale(i_res_iss.sf_cnt, i_res_iss.arr_blk, i_res_iss.slot, i_sf_cnt[c], i_arr_blk[c]);
    end
  end

  always_comb begin
    flip_t flip;
    res_cur = i_res_valid && cur_at[chx(res_ch)];
    res_live = i_res_valid && live_at[chx(res_ch)];
    act_raw = i_res_lane_valid & i_res_accept & ~i_res_fail & ~i_res_reject;
    act = act_raw & {BANKS{res_live}};

    // The generation check comes from the block counters at the input and
    // settles late, so the flips are formed without it and gated last.
    rec = '0;
    rec.iss = i_res_iss;
    rec.lane_hi = i_res_lane_hi;
    fv_raw = '0;
    tv_raw = '0;
    col_raw = 1'b0;
    for (int l = 0; l < BANKS; l++) begin
      for (int k = 0; k < BCH_T; k++) begin
        flip                  = flip_decode(i_res_pos[l][k]);
        rec.flip[l*BCH_T + k] = flip;
        fv_raw[l*BCH_T + k]   = act_raw[l] && (2'(k) < i_res_nerr[l]) && built(l, flip.bank, flip.row);
        if (fv_raw[l*BCH_T + k] && flip.row) tv_raw[l] = 1'b1;
        if (fv_raw[l*BCH_T + k] && !flip.row) col_raw = 1'b1;
      end
    end
    rec.fv      = fv_raw & {FLIPS{res_live}};
    rec.tv      = tv_raw & {BANKS{res_live}};
    rec.has_col = col_raw && res_live;
    rec.has_row = (|tv_raw) && res_live;
    rec_store   = (|fv_raw) && res_live;
  end

  // A column key {0, hi} of bank b toggles row b + 48 hi and updates that
  // codeword, a row key {1, hi} updates codeword b + 48 hi. Every key bit is
  // a flat OR over the flips, because a chain of conditional ORs per bank
  // does not finish synthesis.
  logic [ HI_N-1:0][FLIPS-1:0] col_at;
  logic [ HI_N-1:0][FLIPS-1:0] row_at;
  logic [BANKS-1:0][FLIPS-1:0] in_bank;

  always_comb begin
    for (int f = 0; f < FLIPS; f++) begin
      for (int h = 0; h < HI_N; h++) begin
        col_at[h][f] = fv_raw[f] && !rec.flip[f].row && (rec.flip[f].hi == CW_HI_W'(h));
        row_at[h][f] = fv_raw[f] && rec.flip[f].row && (rec.flip[f].hi == CW_HI_W'(h));
      end
      for (int b = 0; b < BANKS; b++) in_bank[b][f] = (rec.flip[f].bank == BANK_W'(b));
    end
  end

  for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_keys
    always_comb begin
      keys[b].tog = rec.tv[b];
      for (int h = 0; h < HI_N; h++) begin
        keys[b].col[h] = res_live && (|(in_bank[b] & col_at[h]));
        keys[b].row[h] = res_live && (|(in_bank[b] & row_at[h]));
      end
    end
  end

  for (genvar b = BUILT_BANKS; b < BANKS; b++) begin : g_no_keys
    assign keys[b] = '0;
  end

  // ---------------------------------------------------------------------------
  // Record pipeline
  // ---------------------------------------------------------------------------
  logic                    a_valid_r;
  logic                    a_ops_r;
  rec_t                    a_rec_r;
  bank_keys_t [ BANKS-1:0] a_keys_r;
  pkeys_t     [ BANKS-1:0] d_keys_r;
  pkeys_t     [ BANKS-1:0] m_keys_r;
  logic       [ BANKS-1:0] a_act_r;
  logic       [STAT_W-1:0] a_cw_r;
  logic                    a_live_r;
  logic       [STAT_W-1:0] a_cw;
  logic                    d_ops_r;
  rec_t                    d_rec_r;
  logic       [ BANKS-1:0] d_act_r;
  logic                    m_take;
  logic                    m_valid;
  rec_t                    m_rec_r;
  logic                    adm_acc;
  logic                    adm_rej;
  logic                    m_ops_r;

  // The pending flags of the record in stage A are formed as it enters, so
  // that the flags reach the scheduler from registers and not from the
  // decode of the record.
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] a_pend_nxt;
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] a_pend_r;

  always_comb begin
    a_pend_nxt = '0;
    if (res_cur) begin
      if (rec.has_row) a_pend_nxt[chx(CHX_W'(rec.iss.ch))][slot_add(rec.iss.slot, SLOT_W'(1))] = 1'b1;
      if (rec.has_col) a_pend_nxt[chx(CHX_W'(rec.iss.ch))][slot_sub(rec.iss.slot, SLOT_W'(1))] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_pend_r  <= '0;
    end else begin
      a_valid_r <= res_cur;
      a_pend_r  <= a_pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_cur) begin
      a_ops_r  <= rec_store;
      a_rec_r  <= rec;
      a_keys_r <= keys;
      a_act_r  <= act;
      a_cw_r   <= STAT_W'($countones(act_raw));
      a_live_r <= res_live;
    end
    if (a_valid_r) begin
      d_ops_r <= a_ops_r;
      d_rec_r <= a_rec_r;
      d_act_r <= a_act_r;
      for (int b = 0; b < BANKS; b++) d_keys_r[b] <= '{col: a_keys_r[b].col, row: a_keys_r[b].row};
    end
    m_rec_r  <= d_rec_r;
    m_keys_r <= d_keys_r;
  end

  // The codeword count is taken before the generation check and gated behind
  // the register, because the check settles late in the result cycle.
  assign a_cw = a_live_r ? a_cw_r : '0;

  // The share class of the channel, the distance of the target slot and the
  // deadlines of the block events are formed in the result cycle from the
  // ports and the registered map and are registered with the record, so that
  // stage A starts at registers. The deadline margin counts the cycle of age.
  logic   [NUM_CH-1:0][1:0] ch_share;
  logic   [NUM_CH-1:0][1:0] ch_sh;
  logic   [       4:0]      res_dist;
  slack_t [   E_MAX:1]      res_dl;
  logic   [       1:0]      a_share_r;
  logic   [       4:0]      a_dist_r;
  slack_t [   E_MAX:1]      a_dl_r;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ch_share[c] = share_class(map_r, ch_t'(c), NUM_CH);
      ch_sh[c]    = turn_shift(map_r, ch_t'(c), NUM_CH);
    end
  end

  // distance of the target slot from the arriving block
  always_comb begin
    logic [4:0] now_pos;
    logic [4:0] iss_pos;
    logic [4:0] adv;
    now_pos  = sf_pos(i_sf_cnt[chx(res_ch)], i_arr_blk[chx(res_ch)]);
    iss_pos  = sf_pos(i_res_iss.sf_cnt, i_res_iss.arr_blk);
    adv      = (now_pos >= iss_pos) ? (now_pos - iss_pos) : (now_pos + 5'(SF_POS_N) - iss_pos);
    res_dist = 5'(slot_sub(i_res_iss.arr_blk, i_res_iss.slot)) + adv;
  end

  // deadline of each block event
  always_comb begin
    slack_t ticks_left;
    ticks_left = (i_evt_ticks[chx(res_ch)] == '0) ? slack_t'(-1) : slack_t'(i_evt_ticks[chx(res_ch)]) - slack_t'(1);
    for (int k = 1; k <= E_MAX; k++) begin
      res_dl[k] = ((ticks_left + slack_t'((k - 1) * BLK_TICKS_MIN)) <<< ch_sh[chx(res_ch)]) - slack_t'(DL_MARGIN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_cur) begin
      a_share_r <= ch_share[chx(res_ch)];
      a_dist_r  <= res_dist;
      a_dl_r    <= res_dl;
    end
  end

  logic [NUM_CH-1:0][WIN_SLOTS-1:0] adm_pend;
  logic [NUM_CH-1:0]                adm_busy;
  logic [ BANKS-1:0][   NUM_CH-1:0] tog_pop;
  logic [ BANKS-1:0][   NUM_CH-1:0] syn_pop;
  logic [NUM_CH-1:0]                cv_free;
  logic [NUM_CH-1:0]                merged;
  logic [NUM_CH-1:0][  STALE_W-1:0] flush_ops;

  asb_flip_adm #(
    .NUM_CH(NUM_CH)
  ) u_adm (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_epoch      (i_epoch),
    .i_flush      (epoch_chg),
    .i_valid      (a_valid_r),
    .i_pend_a     (a_pend_r),
    .i_iss        (a_rec_r.iss),
    .i_ops        (a_ops_r),
    .i_share      (a_share_r),
    .i_dist       (a_dist_r),
    .i_dl         (a_dl_r),
    .i_has_col    (a_rec_r.has_col),
    .i_has_row    (a_rec_r.has_row),
    .i_keys       (a_keys_r),
    .i_cw         (a_cw),
    .i_tog_pop    (tog_pop),
    .i_syn_pop    (syn_pop),
    .i_cv_free    (cv_free),
    .i_merged     (merged),
    .o_acc        (adm_acc),
    .o_rej        (adm_rej),
    .o_late_reject(o_late_reject),
    .o_flush_ops  (flush_ops),
    .o_pend       (adm_pend),
    .o_busy       (adm_busy)
  );

  // record beside the registered decision
  always_ff @(posedge i_clk) begin
    m_ops_r <= d_ops_r;
  end

  always_comb begin
    m_take  = adm_acc && m_ops_r;
    m_valid = m_take && !epoch_chg[chx(CHX_W'(m_rec_r.iss.ch))];
  end

  // ---------------------------------------------------------------------------
  // Own clears
  // ---------------------------------------------------------------------------
  // The store applies the clears at the end of the cycle. Busy drops at the
  // same edge for every result of the epoch.
  logic   [ BANKS-1:0] m_act_r;
  logic                a_cnt_r;
  logic                d_cnt_r;
  logic                a_lv_r;
  logic                d_lv_r;
  logic                cnt_valid_r;
  logic   [ CHX_W-1:0] cnt_ch_r;
  logic   [SLOT_W-1:0] cnt_slot_r;
  epoch_t              cnt_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_cnt_r     <= 1'b0;
      d_cnt_r     <= 1'b0;
      a_lv_r      <= 1'b0;
      d_lv_r      <= 1'b0;
      cnt_valid_r <= 1'b0;
    end else begin
      a_cnt_r     <= res_cur;
      d_cnt_r     <= a_cnt_r;
      a_lv_r      <= res_live;
      d_lv_r      <= a_lv_r;
      cnt_valid_r <= d_cnt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m_act_r     <= d_act_r;
    cnt_ch_r    <= CHX_W'(d_rec_r.iss.ch);
    cnt_slot_r  <= d_rec_r.iss.slot;
    cnt_epoch_r <= d_rec_r.iss.epoch;
  end

  assign o_clr_valid = m_act_r & {BANKS{adm_acc && !epoch_chg[chx(cnt_ch_r)]}};
  assign o_clr_ch    = ch_t'(cnt_ch_r);
  assign o_clr_slot  = cnt_slot_r;
  assign o_clr_hi    = m_rec_r.lane_hi;

  // ---------------------------------------------------------------------------
  // Merge stage and bank queues
  // ---------------------------------------------------------------------------
  logic     [  NUM_CH-1:0]                              rec_free;
  logic     [  NUM_CH-1:0]                              rec_stale;
  logic     [  NUM_CH-1:0][ WIN_SLOTS-1:0]              merge_pend;
  logic     [  NUM_CH-1:0]                              merge_busy;
  logic     [   BANKS-1:0][    NUM_CH-1:0][        1:0] tog_room;
  logic     [   BANKS-1:0][    NUM_CH-1:0][        1:0] syn_room;
  ch_t                                                  rsv_ch;
  logic     [   BANKS-1:0][           1:0]              tog_rsv;
  logic     [   BANKS-1:0][           1:0]              syn_rsv;
  ch_t                                                  wr_ch;
  logic     [   BANKS-1:0][  WR_PORTS-1:0]              tog_wr;
  tog_ent_t [   BANKS-1:0][  WR_PORTS-1:0]              tog_ent;
  logic     [   BANKS-1:0][  WR_PORTS-1:0]              syn_wr;
  syn_ent_t [   BANKS-1:0][  WR_PORTS-1:0]              syn_ent;
  logic                                                 wr_cur;
  logic     [  SLOT_W-1:0]                              wr_slot;
  logic     [  PUSH_W-1:0]                              wr_row_cnt;
  logic     [  PUSH_W-1:0]                              wr_col_cnt;
  logic     [CV_DEPTH-1:0][POOL_LANES-1:0][CW_HI_W-1:0] cv;
  logic     [   BANKS-1:0][    NUM_CH-1:0]              cv_pop;
  logic     [   BANKS-1:0][    NUM_CH-1:0][   CV_W-1:0] cv_pop_idx;

  asb_flip_merge #(
    .NUM_CH     (NUM_CH),
    .BUILT_BANKS(BUILT_BANKS)
  ) u_merge (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_map       (map_r),
    .i_cal       (cal_r),
    .i_epoch     (i_epoch),
    .i_arr_blk   (i_arr_blk),
    .i_flush     (epoch_chg),
    .i_rec_take  (m_take),
    .i_rec_valid (m_valid),
    .i_rec       (m_rec_r),
    .i_rec_keys  (m_keys_r),
    .o_rec_free  (rec_free),
    .o_rec_stale (rec_stale),
    .o_pend      (merge_pend),
    .i_tog_room  (tog_room),
    .i_syn_room  (syn_room),
    .o_rsv_ch    (rsv_ch),
    .o_tog_rsv   (tog_rsv),
    .o_syn_rsv   (syn_rsv),
    .o_wr_ch     (wr_ch),
    .o_tog_wr    (tog_wr),
    .o_tog_ent   (tog_ent),
    .o_syn_wr    (syn_wr),
    .o_syn_ent   (syn_ent),
    .o_wr_cur    (wr_cur),
    .o_wr_slot   (wr_slot),
    .o_wr_row_cnt(wr_row_cnt),
    .o_wr_col_cnt(wr_col_cnt),
    .o_cv        (cv),
    .i_cv_pop    (cv_pop),
    .i_cv_pop_idx(cv_pop_idx),
    .o_cv_free   (cv_free),
    .o_busy      (merge_busy),
    .o_merged    (merged)
  );

  logic [BANKS-1:0][NUM_CH-1:0]               dec_valid;
  logic [BANKS-1:0][NUM_CH-1:0][  SLOT_W-1:0] dec_slot;
  logic [BANKS-1:0][NUM_CH-1:0][         1:0] syn_stale;
  logic [BANKS-1:0][NUM_CH-1:0][         1:0] tog_stale;
  logic [BANKS-1:0][NUM_CH-1:0]               syn_busy;
  logic [BANKS-1:0][NUM_CH-1:0]               tog_busy;
  logic [BANKS-1:0][NUM_CH-1:0]               syn_held;
  logic [BANKS-1:0][NUM_CH-1:0]               tog_held;

  // per-bank views of the channel-major ports
  logic [BANKS-1:0][NUM_CH-1:0]               upd_valid;
  logic [BANKS-1:0][NUM_CH-1:0][  SLOT_W-1:0] upd_slot;
  logic [BANKS-1:0][NUM_CH-1:0][ CW_HI_W-1:0] upd_hi;
  logic [BANKS-1:0][NUM_CH-1:0][   SYN_W-1:0] upd_val;
  logic [BANKS-1:0][NUM_CH-1:0]               tog_valid;
  logic [BANKS-1:0][NUM_CH-1:0]               tog_ready;
  logic [BANKS-1:0][NUM_CH-1:0][  SLOT_W-1:0] tog_slot;
  logic [BANKS-1:0][NUM_CH-1:0][ CW_HI_W-1:0] tog_hi;
  logic [BANKS-1:0][NUM_CH-1:0][ROW_BITS-1:0] tog_bits;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        o_upd_valid[c][b] = upd_valid[b][c];
        o_upd_slot[c][b]  = upd_slot[b][c];
        o_upd_hi[c][b]    = upd_hi[b][c];
        o_upd_val[c][b]   = upd_val[b][c];
        o_tog_valid[c][b] = tog_valid[b][c];
        tog_ready[b][c]   = i_tog_ready[c][b];
        o_tog_slot[c][b]  = tog_slot[b][c];
        o_tog_hi[c][b]    = tog_hi[b][c];
        o_tog_mask[c][b]  = tog_bits[b][c];
      end
    end
  end

  for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_bank
    asb_flip_syn_bank #(
      .NUM_CH(NUM_CH)
    ) u_syn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_map      (map_r),
      .i_epoch    (i_epoch),
      .i_sf_cnt   (i_sf_cnt),
      .i_arr_blk  (i_arr_blk),
      .i_flush    (epoch_chg),
      .i_rsv_ch   (rsv_ch),
      .i_rsv      (syn_rsv[b]),
      .o_room     (syn_room[b]),
      .i_wr_ch    (wr_ch),
      .i_wr       (syn_wr[b]),
      .i_wr_ent   (syn_ent[b]),
      .o_upd_valid(upd_valid[b]),
      .o_upd_slot (upd_slot[b]),
      .o_upd_hi   (upd_hi[b]),
      .o_upd_val  (upd_val[b]),
      .o_pop      (syn_pop[b]),
      .o_dec_valid(dec_valid[b]),
      .o_dec_slot (dec_slot[b]),
      .o_stale    (syn_stale[b]),
      .o_held     (syn_held[b]),
      .o_busy     (syn_busy[b])
    );

    asb_flip_tog_bank #(
      .NUM_CH(NUM_CH)
    ) u_tog (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_map       (map_r),
      .i_epoch     (i_epoch),
      .i_sf_cnt    (i_sf_cnt),
      .i_arr_blk   (i_arr_blk),
      .i_flush     (epoch_chg),
      .i_rsv_ch    (rsv_ch),
      .i_rsv       (tog_rsv[b]),
      .o_room      (tog_room[b]),
      .i_wr_ch     (wr_ch),
      .i_wr        (tog_wr[b]),
      .i_wr_ent    (tog_ent[b]),
      .i_cv        (cv),
      .o_cv_pop    (cv_pop[b]),
      .o_cv_pop_idx(cv_pop_idx[b]),
      .o_tog_valid (tog_valid[b]),
      .i_tog_ready (tog_ready[b]),
      .o_tog_slot  (tog_slot[b]),
      .o_tog_hi    (tog_hi[b]),
      .o_tog_mask  (tog_bits[b]),
      .o_pop       (tog_pop[b]),
      .o_stale     (tog_stale[b]),
      .o_held      (tog_held[b]),
      .o_busy      (tog_busy[b])
    );
  end

  // Banks left out of a layout build show no room, so the merge never
  // selects a key for them and their entry logic drops out.
  for (genvar b = BUILT_BANKS; b < BANKS; b++) begin : g_absent
    assign syn_room[b]   = '0;
    assign upd_valid[b]  = '0;
    assign upd_slot[b]   = '0;
    assign upd_hi[b]     = '0;
    assign upd_val[b]    = '0;
    assign syn_pop[b]    = '0;
    assign dec_valid[b]  = '0;
    assign dec_slot[b]   = '0;
    assign syn_stale[b]  = '0;
    assign syn_held[b]   = '0;
    assign syn_busy[b]   = '0;
    assign tog_room[b]   = '0;
    assign cv_pop[b]     = '0;
    assign cv_pop_idx[b] = '0;
    assign tog_valid[b]  = '0;
    assign tog_slot[b]   = '0;
    assign tog_hi[b]     = '0;
    assign tog_bits[b]   = '0;
    assign tog_pop[b]    = '0;
    assign tog_stale[b]  = '0;
    assign tog_held[b]   = '0;
    assign tog_busy[b]   = '0;
  end

  // ---------------------------------------------------------------------------
  // Busy and pending counts
  // ---------------------------------------------------------------------------
  // Busy counts the issue cycles of a group slot whose own clears have not been
  // applied, and pending the crossing updates into a slot not yet applied. Both
  // restart at an epoch change, and operations of an older epoch never touch them.
  logic [NUM_CH-1:0][WIN_SLOTS-1:0][BUSY_W-1:0] busy_r;
  logic [NUM_CH-1:0][WIN_SLOTS-1:0][PEND_W-1:0] pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      pend_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int s = 0; s < WIN_SLOTS; s++) begin
          logic              inc;
          logic              dec;
          logic [PEND_W-1:0] p_inc;
          logic [PEND_W-1:0] p_dec;
          logic [ BANKS-1:0] dec_at;

          inc = i_iss_valid && (chx(CHX_W'(i_iss.ch)) == CHX_W'(c)) && (i_iss.slot == SLOT_W'(s)) &&
              (i_iss.epoch == i_epoch[c]);
          dec = cnt_valid_r && (chx(cnt_ch_r) == CHX_W'(c)) && (cnt_slot_r == SLOT_W'(s)) &&
              (cnt_epoch_r == i_epoch[c]);

          p_inc = '0;
          if (wr_cur && (chx(CHX_W'(wr_ch)) == CHX_W'(c))) begin
            if (slot_add(wr_slot, SLOT_W'(1)) == SLOT_W'(s)) p_inc += PEND_W'(wr_row_cnt);
            if (slot_sub(wr_slot, SLOT_W'(1)) == SLOT_W'(s)) p_inc += PEND_W'(wr_col_cnt);
          end
          for (int b = 0; b < BANKS; b++) begin
            dec_at[b] = dec_valid[b][c] && (dec_slot[b][c] == SLOT_W'(s));
          end
          p_dec = PEND_W'($countones(dec_at));

          if (epoch_chg[c]) begin
            busy_r[c][s] <= BUSY_W'(inc);
            pend_r[c][s] <= '0;
          end else begin
            busy_r[c][s] <= busy_r[c][s] + BUSY_W'(inc) - BUSY_W'(dec);
            pend_r[c][s] <= pend_r[c][s] + p_inc - p_dec;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < WIN_SLOTS; s++) begin
        o_busy[c][s] = (busy_r[c][s] != '0);
        o_pend[c][s] = (pend_r[c][s] != '0) || merge_pend[c][s] || adm_pend[c][s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result space reservation
  // ---------------------------------------------------------------------------
  // An issue holds a record until its result is dropped or rejected, or its
  // record has been merged. The merge frees a record late in its cycle, so the
  // free is registered and released one cycle later, which keeps the
  // reservation one cycle conservative.
  logic [NUM_CH-1:0]         rec_free_r;
  logic [NUM_CH-1:0][RS_W:0] resv_r;
  logic [ CHX_W-1:0]         rej_ch_r;

  always_ff @(posedge i_clk) begin
    rej_ch_r <= CHX_W'(d_rec_r.iss.ch);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_free_r <= '0;
      resv_r     <= '0;
      o_share_ok <= '0;
      o_stall    <= '0;
    end else begin
      rec_free_r <= rec_free;
      for (int c = 0; c < NUM_CH; c++) begin
        logic [RS_W:0] n_keep;
        logic [RS_W:0] n_drop;
        logic [RS_W:0] size;
        logic          take;
        logic          drop;
        logic          ok_keep;
        logic          ok_drop;

        // A result with nothing to merge is known late, after the
        // generation check, so both counts and their checks are formed
        // ahead and it picks between them.
        take = i_iss_valid && (chx(CHX_W'(i_iss.ch)) == CHX_W'(c)) && (i_iss.epoch == i_epoch[c]);
        size = (RS_W + 1)'(part_size(map_r, c, NUM_CH, RS_DEPTH));
        drop = res_cur && (chx(res_ch) == CHX_W'(c)) && !rec_store;
        n_keep = resv_r[c]
                 + (RS_W+1)'(take)
                 - (RS_W+1)'(m_ops_r && adm_rej && (rej_ch_r == CHX_W'(c)))
                 - (RS_W+1)'(rec_free_r[c]);
        n_drop = n_keep - 1'b1;
        if (epoch_chg[c]) begin
          n_keep = (RS_W + 1)'(take);
          n_drop = (RS_W + 1)'(take);
        end
        ok_keep = ((RS_W + 2)'(n_keep) + (RS_W + 2)'(2) <= (RS_W + 2)'(size));
        ok_drop = ((RS_W + 2)'(n_drop) + (RS_W + 2)'(2) <= (RS_W + 2)'(size));

        resv_r[c]     <= drop ? n_drop : n_keep;
        o_share_ok[c] <= drop ? ok_drop : ok_keep;
        o_stall[c]    <= (size != '0) && !(drop ? ok_drop : ok_keep);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle channels
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= '1;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic queued;
        queued = 1'b0;
        for (int b = 0; b < BANKS; b++) queued |= syn_busy[b][c] || tog_busy[b][c];
        // verilog_format: off
        o_idle[c] <= epoch_chg[c]
                     || ((resv_r[c] == '0) && !adm_busy[c] && !merge_busy[c] && !queued
                         && !(m_valid && (chx(CHX_W'(m_rec_r.iss.ch)) == CHX_W'(c))));
        // verilog_format: on
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // Stale discards can exceed the 6-bit increment in one cycle, so they are
  // held in a backlog and reported 63 at a time.
  logic [NUM_CH-1:0][   STALE_W-1:0] stale_acc_r;
  logic [NUM_CH-1:0]                 rec_stale_r;
  logic [NUM_CH-1:0][BANK_OPS_W-1:0] flush_held_r;
  logic [NUM_CH-1:0][           1:0] flush_res_r;

  // Epoch change discards in the admission stages and bank outputs. The
  // entries still in the records and queues are counted by the admission.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_held_r <= '0;
      flush_res_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [BANK_OPS_W-1:0] held;
        logic [     BANKS-1:0] tog_ch;
        logic [     BANKS-1:0] syn_ch;
        logic                  a_res;
        logic                  d_res;
        for (int b = 0; b < BANKS; b++) begin
          tog_ch[b] = tog_held[b][c];
          syn_ch[b] = syn_held[b][c];
        end
        held  = BANK_OPS_W'($countones(tog_ch)) + BANK_OPS_W'($countones(syn_ch));
        a_res = a_cnt_r && a_lv_r && (chx(CHX_W'(a_rec_r.iss.ch)) == CHX_W'(c)) && (a_rec_r.iss.epoch == epoch_r[c]);
        d_res = d_cnt_r && d_lv_r && (chx(CHX_W'(d_rec_r.iss.ch)) == CHX_W'(c)) && (d_rec_r.iss.epoch == epoch_r[c]);
        flush_held_r[c] <= epoch_chg[c] ? held : '0;
        flush_res_r[c]  <= epoch_chg[c] ? 2'(a_res) + 2'(d_res) : '0;
      end
    end
  end

  // late record discards
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_stale_r   <= '0;
      stale_acc_r   <= '0;
      o_stale       <= '0;
      o_tail_reject <= '0;
      o_dec_fail    <= '0;
    end else begin
      rec_stale_r <= rec_stale;
      for (int c = 0; c < NUM_CH; c++) begin
        logic               res_drop;
        logic [STALE_W-1:0] add;
        logic [STALE_W-1:0] acc_keep;
        logic [STALE_W-1:0] acc_drop;
        logic [ STAT_W-1:0] rej;
        logic [ STAT_W-1:0] fail;
        logic [2*BANKS-1:0] stale_lo;
        logic [2*BANKS-1:0] stale_hi;

        // bank discards, 0 to 2 each
        for (int b = 0; b < BANKS; b++) begin
          stale_lo[2*b]   = syn_stale[b][c][0];
          stale_lo[2*b+1] = tog_stale[b][c][0];
          stale_hi[2*b]   = syn_stale[b][c][1];
          stale_hi[2*b+1] = tog_stale[b][c][1];
        end
        // The discard of a result at intake settles late, so the count is
        // formed with and without it and the discard picks one.
        res_drop = i_res_valid && (chx(res_ch) == CHX_W'(c)) && !live_at[c];
        add = STALE_W'(rec_stale_r[c]) + flush_ops[c] + STALE_W'(flush_held_r[c]) + STALE_W'(flush_res_r[c]) +
            STALE_W'($countones(stale_lo)) + (STALE_W'($countones(stale_hi)) << 1);
        acc_keep = stale_acc_r[c] - STALE_W'(o_stale[c]) + add;
        acc_drop = acc_keep + 1'b1;
        stale_acc_r[c] <= res_drop ? acc_drop : acc_keep;
        if (res_drop) o_stale[c] <= (acc_drop > STALE_W'(STAT_MAX)) ? STAT_W'(STAT_MAX) : acc_drop[STAT_W-1:0];
        else o_stale[c] <= (acc_keep > STALE_W'(STAT_MAX)) ? STAT_W'(STAT_MAX) : acc_keep[STAT_W-1:0];

        rej  = STAT_W'($countones(i_res_lane_valid & i_res_reject));
        fail = STAT_W'($countones(i_res_lane_valid & i_res_fail));
        o_tail_reject[c] <= (res_cur && (chx(res_ch) == CHX_W'(c))) ? rej : '0;
        o_dec_fail[c]    <= (res_cur && (chx(res_ch) == CHX_W'(c))) ? fail : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // recycled slots allowed by plusarg
  logic stale_ok;

  initial stale_ok = $test$plusargs("asb_flip_stale_ok");

  logic [NUM_CH-1:0][SLOT_W-1:0] arr_seen_r;
  logic [NUM_CH-1:0]             evt;
  logic [NUM_CH-1:0]             late_stage;

  always_ff @(posedge i_clk) arr_seen_r <= i_arr_blk;

  // record late for a block event
  function automatic logic late_rec(logic [SLOT_W-1:0] slot, logic has_col, logic has_row, logic [SLOT_W-1:0] a_now);
    logic [SLOT_W-1:0] below;
    logic [SLOT_W-1:0] above;
    logic [SLOT_W-1:0] old_g1;
    below = slot_sub(slot, SLOT_W'(1));
    above = slot_add(slot, SLOT_W'(1));
    old_g1 = slot_sub(a_now, SLOT_W'(ROLE_FROZEN));
    late_rec = (has_col && ((below == a_now) || (below == old_g1)))
               || (has_row && ((above == a_now) || (above == old_g1)));
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      evt[c] = (i_arr_blk[c] != arr_seen_r[c]);
      late_stage[c] = m_valid && (chx(CHX_W'(m_rec_r.iss.ch)) == CHX_W'(c)) &&
          late_rec(m_rec_r.iss.slot, m_rec_r.has_col, m_rec_r.has_row, i_arr_blk[c]);
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    for (genvar s = 0; s < WIN_SLOTS; s++) begin : g_slot
      // no count below zero
      a_busy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !epoch_chg[c] && (busy_r[c][s] == '0) |=> (busy_r[c][s] != '1));
      a_pend :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !epoch_chg[c] && (pend_r[c][s] == '0) |=> (pend_r[c][s] != '1));
    end

    // issues within the share
    // verilog_format: off
    a_share : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_r[c] <= (RS_W+1)'(part_size(map_r, c, NUM_CH, RS_DEPTH)));
    // verilog_format: on

    // no recycled target slot
    // verilog_format: off
    a_gen_stale : assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok)
      !(i_res_valid && res_cur && !res_live && (chx(res_ch) == CHX_W'(c))));
    // verilog_format: on

    // the share class gives the turn shift and the partition sizes
    // verilog_format: off
    a_share_class : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (share_shift(ch_share[c]) == ch_sh[c])
      && (share_size(ch_share[c], TQ_DEPTH) == part_size(map_r, c, NUM_CH, TQ_DEPTH))
      && (share_size(ch_share[c], SQ_DEPTH) == part_size(map_r, c, NUM_CH, SQ_DEPTH))
      && (share_size(ch_share[c], CV_DEPTH) == part_size(map_r, c, NUM_CH, CV_DEPTH)));
    // verilog_format: on

    // At a block event no admitted record may still target the exiting block
    // or the FROZEN and G1 groups whose flag is taken.
    a_evt_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok) evt[c] |-> !late_stage[c]);
  end

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> (int'(i_res_iss.ch) < NUM_CH));

  // decision two cycles after intake
  a_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (adm_acc || adm_rej) |-> cnt_valid_r);
`endif

endmodule

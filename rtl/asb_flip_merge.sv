// =============================================================================
// asb_flip_merge.sv : result space and per-bank merge of flips
// =============================================================================

module asb_flip_merge
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH      = MAX_CH,
  parameter int BUILT_BANKS = BANKS
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input map_e                            i_map,
  input logic   [       1:0]             i_cal,
  input epoch_t [NUM_CH-1:0]             i_epoch,
  input logic   [NUM_CH-1:0][SLOT_W-1:0] i_arr_blk,
  input logic   [NUM_CH-1:0]             i_flush,

  // accepted records, before and after the epoch check of their channel
  input logic               i_rec_take,
  input logic               i_rec_valid,
  input rec_t               i_rec,
  input pkeys_t [BANKS-1:0] i_rec_keys,

  // result space
  output logic [NUM_CH-1:0]                o_rec_free,
  output logic [NUM_CH-1:0]                o_rec_stale,
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0] o_pend,

  // queue space and reservations
  input  logic [BANKS-1:0][NUM_CH-1:0][1:0] i_tog_room,
  input  logic [BANKS-1:0][NUM_CH-1:0][1:0] i_syn_room,
  output ch_t                               o_rsv_ch,
  output logic [BANKS-1:0][       1:0]      o_tog_rsv,
  output logic [BANKS-1:0][       1:0]      o_syn_rsv,

  // queue writes
  output ch_t                                 o_wr_ch,
  output logic     [ BANKS-1:0][WR_PORTS-1:0] o_tog_wr,
  output tog_ent_t [ BANKS-1:0][WR_PORTS-1:0] o_tog_ent,
  output logic     [ BANKS-1:0][WR_PORTS-1:0] o_syn_wr,
  output syn_ent_t [ BANKS-1:0][WR_PORTS-1:0] o_syn_ent,
  output logic                                o_wr_cur,
  output logic     [SLOT_W-1:0]               o_wr_slot,
  output logic     [PUSH_W-1:0]               o_wr_row_cnt,
  output logic     [PUSH_W-1:0]               o_wr_col_cnt,

  // column vectors
  output logic [CV_DEPTH-1:0][POOL_LANES-1:0][CW_HI_W-1:0] o_cv,
  input  logic [   BANKS-1:0][    NUM_CH-1:0]              i_cv_pop,
  input  logic [   BANKS-1:0][    NUM_CH-1:0][   CV_W-1:0] i_cv_pop_idx,
  output logic [  NUM_CH-1:0]                              o_cv_free,
  output logic [  NUM_CH-1:0]                              o_busy,
  output logic [  NUM_CH-1:0]                              o_merged
);

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int REC_W = $bits(rec_t);
  localparam int KEYS_W = BUILT_BANKS * $bits(pkeys_t);

  // Every use of a channel index goes through chx. The single-channel build
  // keeps a one-bit index, which would otherwise reach past its one-entry arrays
  // where the netlist may return any value.
  function automatic logic [CHX_W-1:0] chx(logic [CHX_W-1:0] ch);
    chx = (NUM_CH == 1) ? '0 : ch;
  endfunction

  // index inside a partition
  function automatic logic in_part(int i, logic [RS_W-1:0] base, logic [RS_W:0] size);
    in_part = (i >= int'(base)) && (i < int'(base) + int'(size));
  endfunction

  // ---------------------------------------------------------------------------
  // Channel shares of the result space and of the column vectors
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][  RS_W:0] rs_size;
  logic [NUM_CH-1:0][RS_W-1:0] rs_base;
  logic [NUM_CH-1:0][  CV_W:0] cv_size;
  logic [NUM_CH-1:0][CV_W-1:0] cv_base;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      rs_size[c] = (RS_W + 1)'(part_size(i_map, c, NUM_CH, RS_DEPTH));
      rs_base[c] = RS_W'(part_base(i_map, c, NUM_CH, RS_DEPTH));
      cv_size[c] = (CV_W + 1)'(part_size(i_map, c, NUM_CH, CV_DEPTH));
      cv_base[c] = CV_W'(part_base(i_map, c, NUM_CH, CV_DEPTH));
    end
  end

  function automatic logic [RS_W-1:0] rs_inc(logic [RS_W-1:0] idx, logic [RS_W:0] sz);
    rs_inc = ((RS_W + 1)'(idx) + 1'b1 >= sz) ? '0 : idx + 1'b1;
  endfunction

  function automatic logic [CV_W-1:0] cv_inc(logic [CV_W-1:0] idx, logic [CV_W:0] sz);
    cv_inc = ((CV_W + 1)'(idx) + 1'b1 >= sz) ? '0 : idx + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Result space
  // ---------------------------------------------------------------------------
  // Each channel has one ring of records in a two-port RAM. The fields that
  // the pending flags need are kept in flops beside it.
  logic   [  NUM_CH-1:0][  RS_W-1:0] rs_head_r;
  logic   [  NUM_CH-1:0][  RS_W-1:0] rs_tail_r;
  logic   [  NUM_CH-1:0][    RS_W:0] rs_cnt_r;  // a record ending in end_r still counted
  logic   [  NUM_CH-1:0][       2:0] rs_ge_r;  // rs_cnt_r at least 1, 2, 3

  logic   [RS_DEPTH-1:0]             st_valid_r;
  logic   [RS_DEPTH-1:0][SLOT_W-1:0] st_slot_r;
  epoch_t [RS_DEPTH-1:0]             st_epoch_r;
  logic   [RS_DEPTH-1:0]             st_col_r;
  logic   [RS_DEPTH-1:0]             st_row_r;
  logic   [RS_DEPTH-1:0][ CHX_W-1:0] st_ch_r;

  logic   [   CHX_W-1:0]             arr_ch;
  logic   [    RS_W-1:0]             arr_idx;

  assign arr_ch  = CHX_W'(i_rec.iss.ch);
  assign arr_idx = rs_base[chx(arr_ch)] + rs_tail_r[chx(arr_ch)];

  // prefetch read
  logic             rd_en;
  logic [ RS_W-1:0] rd_idx;
  logic [REC_W-1:0] rd_data;
  logic             nxt_valid_r;
  logic [CHX_W-1:0] nxt_ch_r;
  logic [ RS_W-1:0] nxt_rel_r;
  rec_t             nxt_rec;

  asb_ram_1r1w #(
    .DEPTH(RS_DEPTH),
    .WIDTH(REC_W)
  ) u_rs (
    .i_clk  (i_clk),
    .i_we   (i_rec_valid),
    .i_waddr(arr_idx),
    .i_wdata(i_rec),
    .i_re   (rd_en),
    .i_raddr(rd_idx),
    .o_rdata(rd_data)
  );

  assign nxt_rec = rec_t'(rd_data);

  // keys of the built banks
  pkeys_t [BUILT_BANKS-1:0] nxt_keys;
  logic   [     KEYS_W-1:0] rd_keys;

  asb_ram_1r1w #(
    .DEPTH(RS_DEPTH),
    .WIDTH(KEYS_W)
  ) u_rk (
    .i_clk  (i_clk),
    .i_we   (i_rec_valid),
    .i_waddr(arr_idx),
    .i_wdata(KEYS_W'(i_rec_keys[BUILT_BANKS-1:0])),
    .i_re   (rd_en),
    .i_raddr(rd_idx),
    .o_rdata(rd_keys)
  );

  assign nxt_keys = rd_keys;

  // ---------------------------------------------------------------------------
  // Work record of the calendar owner
  // ---------------------------------------------------------------------------
  // The work record is the one in progress, else the prefetched head, else a
  // new arrival when nothing older waits. The engine serves a channel in its
  // own turns only and never lends them.
  logic              cont_r;  // the owner's record goes on
  logic              pref_r;  // the owner's prefetched head starts
  logic              kept_r;  // the owner's merge state is kept
  logic [NUM_CH-1:0] own_r;  // the owner, one-hot
  logic [ CHX_W-1:0] cur_ch_r;
  rec_t              cur_r;
  logic              end_r;  // the record of cur_ch_r has ended
  logic              end_stale_r;
  logic              cur_ok;
  logic              nxt_ok;
  logic              arr_ok;
  logic              work_valid;
  rec_t              work;
  logic [ CHX_W-1:0] m;
  logic              work_new;

  assign m = chx(CHX_W'(slot_owner(i_map, i_cal)));

  // The end of a record is registered and applied one cycle late. Until then
  // its channel's head, flags and merge state are read through these selects.
  logic [NUM_CH-1:0]           end_c;
  logic [NUM_CH-1:0][RS_W-1:0] head_eff;
  logic [NUM_CH-1:0]           any_eff;
  logic [NUM_CH-1:0]           more_eff;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      end_c[c]    = end_r && (chx(cur_ch_r) == CHX_W'(c));
      head_eff[c] = end_c[c] ? rs_inc(rs_head_r[c], rs_size[c]) : rs_head_r[c];
      any_eff[c]  = end_c[c] ? rs_ge_r[c][1] : rs_ge_r[c][0];
      more_eff[c] = end_c[c] ? rs_ge_r[c][2] : rs_ge_r[c][1];
    end
  end

  // The selects of the work record fan out to every bit of it, so they are
  // formed one cycle ahead and come from registers. A prefetched record is
  // always the owner's head, so its match is checked by assertion only. An
  // epoch change leaves the selection alone: the old record is then not
  // live, and nothing of it is kept past the cycle.
  // An arrival is taken as work before the epoch check of its channel,
  // which settles late. In the cycle of its channel's epoch change it is
  // merged like an old record in progress, and the flush drops what it does.
  always_comb begin
    cur_ok = cont_r;
    nxt_ok = pref_r;
    arr_ok = i_rec_take && !cur_ok && !nxt_ok && (chx(arr_ch) == m) && !any_eff[chx(m)];
    work_valid = cur_ok || nxt_ok || arr_ok;
    work_new = !cur_ok;
    if (cur_ok) begin
      work = cur_r;
    end else if (nxt_ok) begin
      work = nxt_rec;
    end else begin
      work = i_rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-channel merge state of the head record
  // ---------------------------------------------------------------------------
  logic   [    NUM_CH-1:0]                                  init_r;
  pkeys_t [    NUM_CH-1:0][BUILT_BANKS-1:0]                 pkey_r;
  logic   [    NUM_CH-1:0][ POOL_LANES-1:0]                 ptog_r;
  logic   [    NUM_CH-1:0]                                  cv_asg_r;
  logic   [    NUM_CH-1:0][       CV_W-1:0]                 cv_idx_r;

  // entry formation stage
  logic                                                     e3_valid_r;
  logic                                                     e3_cur_r;
  logic   [     CHX_W-1:0]                                  e3_ch_r;
  logic   [    SLOT_W-1:0]                                  e3_slot_r;
  stamp_t                                                   e3_stamp_r;
  logic   [POOL_LANES-1:0][    CW_HI_W-1:0]                 e3_hi_r;
  logic   [      CV_W-1:0]                                  e3_cv_r;
  logic                                                     e3_last_r;
  logic                                                     e3_had_cv_r;
  logic   [     BANKS-1:0]                                  e3_tog_r;
  logic   [     BANKS-1:0][            1:0]                 e3_push_r;
  logic   [     BANKS-1:0][            1:0][     KEY_W-1:0] e3_key_r;
  logic   [     BANKS-1:0][            1:0][POOL_LANES-1:0] e3_lm_r;
  logic   [     BANKS-1:0][      BCH_T-1:0]                 e3_tv_r;
  logic   [     BANKS-1:0][      BCH_T-1:0][    PAIR_W-1:0] e3_tp_r;

  logic                                                     e3_cv_done;
  logic                                                     e3_flush;
  logic                                                     e3_cv_live;
  logic   [      CV_W-1:0]                                  e3_cv;
  logic   [     BANKS-1:0][            1:0]                 e3_lanes_wr;

  // column vector rings
  logic   [    NUM_CH-1:0][       CV_W-1:0]                 cv_head_r;
  logic   [    NUM_CH-1:0][       CV_W-1:0]                 cv_tail_r;
  logic   [    NUM_CH-1:0][         CV_W:0]                 cv_cnt_r;
  logic   [  CV_DEPTH-1:0]                                  cv_done_r;
  logic   [  CV_DEPTH-1:0][      BANKS-1:0][   CVCNT_W-1:0] cv_bcnt_r;
  logic   [  CV_DEPTH-1:0][ POOL_LANES-1:0][   CW_HI_W-1:0] cv_data_r;

  assign o_cv = cv_data_r;

  // A record is live when it belongs to the epoch of the last cycle. In the
  // cycle of an epoch change an old record still looks live, and the flush
  // drops all that it does at the same edge. The epoch input then stays off
  // the selection of the 48 banks.
  epoch_t [NUM_CH-1:0] epoch_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_seen_r <= '0;
    end else begin
      epoch_seen_r <= i_epoch;
    end
  end

  logic                     live;
  logic                     init_eff;
  logic                     cv_asg_eff;
  pkeys_t [BUILT_BANKS-1:0] pk;
  pkeys_t [BUILT_BANKS-1:0] pk_own;
  logic   [ POOL_LANES-1:0] pt;
  logic   [ POOL_LANES-1:0] pt_own;
  logic                     cv_need;
  logic                     cv_alloc;
  logic                     cv_ok;
  logic   [       CV_W-1:0] cv_use;

  always_comb begin
    live       = work_valid && (work.iss.epoch == epoch_seen_r[chx(m)]);
    init_eff   = init_r[chx(m)] && !end_c[chx(m)];
    cv_asg_eff = cv_asg_r[chx(m)] && !end_c[chx(m)];
    // A record in progress always has its keys kept, so a new one comes
    // from the prefetch or the arrival.
    pk_own     = '0;
    pt_own     = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (own_r[c]) begin
        pk_own |= pkey_r[c];
        pt_own |= ptog_r[c];
      end
    end
    if (kept_r) begin
      pk = pk_own;
      pt = pt_own;
    end else if (nxt_ok) begin
      pk = nxt_keys;
      pt = nxt_rec.tv;
    end else begin
      pk = i_rec_keys[BUILT_BANKS-1:0];
      pt = i_rec.tv;
    end
    cv_need  = work.has_col && !cv_asg_eff;
    cv_ok    = !work.has_col || cv_asg_eff || (cv_cnt_r[chx(m)] < cv_size[chx(m)]);
    cv_alloc = live && cv_need && cv_ok;
    cv_use   = cv_asg_eff ? cv_idx_r[chx(m)] : (cv_base[chx(m)] + cv_tail_r[chx(m)]);
  end

  // ---------------------------------------------------------------------------
  // Per-bank key selection
  // ---------------------------------------------------------------------------
  logic   [      BANKS-1:0]                      sel_tog;
  logic   [      BANKS-1:0][1:0]                 sel_push;
  logic   [      BANKS-1:0][1:0][     KEY_W-1:0] sel_key;
  logic   [      BANKS-1:0][1:0][POOL_LANES-1:0] sel_lm;
  pkeys_t [BUILT_BANKS-1:0]                      pk_nxt;
  logic   [      BANKS-1:0]                      sel_drained;

  for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_sel
    asb_flip_sel u_sel (
      .i_bank    (BANK_W'(b)),
      .i_live    (live),
      .i_cv_ok   (cv_ok),
      .i_pend    (pk[b]),
      .i_fv      (work.fv),
      .i_flip    (work.flip),
      .i_tog_pend(pt[b]),
      .i_tog_room(i_tog_room[b][chx(m)]),
      .i_syn_room(i_syn_room[b][chx(m)]),
      .o_push_tog(sel_tog[b]),
      .o_push    (sel_push[b]),
      .o_key     (sel_key[b]),
      .o_lm      (sel_lm[b]),
      .o_pend    (pk_nxt[b]),
      .o_tog_rsv (o_tog_rsv[b]),
      .o_syn_rsv (o_syn_rsv[b]),
      .o_drained (sel_drained[b])
    );
  end

  // banks left out of the build
  for (genvar b = BUILT_BANKS; b < BANKS; b++) begin : g_no_sel
    assign sel_tog[b]     = 1'b0;
    assign sel_push[b]    = '0;
    assign sel_key[b]     = '0;
    assign sel_lm[b]      = '0;
    assign o_tog_rsv[b]   = '0;
    assign o_syn_rsv[b]   = '0;
    assign sel_drained[b] = 1'b1;
  end

  assign o_rsv_ch = ch_t'(chx(m));

  logic [POOL_LANES-1:0] pt_nxt;
  logic                  done;

  always_comb begin
    pt_nxt = pt & ~sel_tog;
    done   = work_valid && (!live || ((&sel_drained) && (pt_nxt == '0)));
  end

  // ---------------------------------------------------------------------------
  // Prefetch for the next owner
  // ---------------------------------------------------------------------------
  // While the next owner is merged in this cycle, its second record is read in
  // case the current one ends.
  logic [CHX_W-1:0] pick;
  logic [ RS_W-1:0] pick_rel;

  always_comb begin
    pick = chx(CHX_W'(slot_owner(i_map, i_cal + 2'd1)));
    if (work_valid && (m == pick)) begin
      rd_en    = more_eff[chx(pick)];
      pick_rel = rs_inc(head_eff[chx(pick)], rs_size[chx(pick)]);
    end else begin
      rd_en    = any_eff[chx(pick)];
      pick_rel = head_eff[chx(pick)];
    end
    rd_en  = rd_en && !i_flush[chx(pick)];
    rd_idx = rs_base[chx(pick)] + pick_rel;
  end

  // next work record selects
  logic cont_nxt;
  logic pref_nxt;
  logic kept_nxt;

  always_comb begin
    cont_nxt = work_valid && !i_flush[chx(m)] && (m == pick) && !done;
    pref_nxt = rd_en && !cont_nxt;
    if (work_valid && (m == pick)) begin
      kept_nxt = !done && !i_flush[chx(pick)];
    end else begin
      kept_nxt = init_r[chx(pick)] && !end_c[chx(pick)] && !i_flush[chx(pick)];
    end
  end

  // ---------------------------------------------------------------------------
  // Engine state
  // ---------------------------------------------------------------------------
  logic [RS_W-1:0] head_idx;

  assign head_idx = rs_base[chx(cur_ch_r)] + rs_head_r[chx(cur_ch_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_head_r   <= '0;
      rs_tail_r   <= '0;
      rs_cnt_r    <= '0;
      rs_ge_r     <= '0;
      st_valid_r  <= '0;
      cont_r      <= 1'b0;
      pref_r      <= 1'b0;
      kept_r      <= 1'b0;
      own_r       <= '0;
      end_r       <= 1'b0;
      end_stale_r <= 1'b0;
      nxt_valid_r <= 1'b0;
      init_r      <= '0;
      cv_asg_r    <= '0;
      cv_head_r   <= '0;
      cv_tail_r   <= '0;
      cv_cnt_r    <= '0;
      cv_done_r   <= '0;
      cv_bcnt_r   <= '0;
    end else begin
      // record end, one cycle late
      if (end_r) begin
        rs_head_r[chx(cur_ch_r)] <= rs_inc(rs_head_r[chx(cur_ch_r)], rs_size[chx(cur_ch_r)]);
        st_valid_r[head_idx]     <= 1'b0;
        cv_asg_r[chx(cur_ch_r)]  <= 1'b0;
        init_r[chx(cur_ch_r)]    <= 1'b0;
      end

      // arrivals
      if (i_rec_valid && !i_flush[chx(arr_ch)]) begin
        rs_tail_r[chx(arr_ch)] <= rs_inc(rs_tail_r[chx(arr_ch)], rs_size[chx(arr_ch)]);
        st_valid_r[arr_idx]    <= 1'b1;
      end

      // record counts
      for (int c = 0; c < NUM_CH; c++) begin
        logic [RS_W:0] cnt_arr;
        cnt_arr = rs_cnt_r[c] - (RS_W + 1)'(end_c[c]) +
            (RS_W + 1)'(i_rec_valid && (chx(arr_ch) == CHX_W'(c)) && !i_flush[c]);
        rs_cnt_r[c] <= cnt_arr;
        rs_ge_r[c]  <= {cnt_arr > (RS_W + 1)'(2), cnt_arr > (RS_W + 1)'(1), cnt_arr != '0};
      end

      // merge progress
      if (work_valid) begin
        pkey_r[chx(m)] <= pk_nxt;
        ptog_r[chx(m)] <= pt_nxt;
        init_r[chx(m)] <= 1'b1;
        if (cv_alloc) begin
          cv_asg_r[chx(m)]  <= 1'b1;
          cv_idx_r[chx(m)]  <= cv_use;
          cv_tail_r[chx(m)] <= cv_inc(cv_tail_r[chx(m)], cv_size[chx(m)]);
        end
      end
      cont_r      <= cont_nxt;
      pref_r      <= pref_nxt;
      kept_r      <= kept_nxt;
      own_r       <= NUM_CH'(1) << chx(pick);
      end_r       <= done && !i_flush[chx(m)];
      end_stale_r <= done && !live;

      // prefetch
      nxt_valid_r <= rd_en;

      // column vector rings
      for (int c = 0; c < NUM_CH; c++) begin
        logic [CV_W-1:0] oldest;
        logic            free;
        oldest = cv_base[c] + cv_head_r[c];
        free   = (cv_cnt_r[c] != '0) && cv_done_r[oldest] && (cv_bcnt_r[oldest] == '0) && !i_flush[c];
        if (free) begin
          cv_head_r[c]      <= cv_inc(cv_head_r[c], cv_size[c]);
          cv_done_r[oldest] <= 1'b0;
        end
        cv_cnt_r[c] <= cv_cnt_r[c] + (CV_W + 1)'(cv_alloc && (chx(m) == CHX_W'(c))) - (CV_W + 1)'(free);
      end
      if (e3_cv_done) cv_done_r[e3_cv] <= 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        for (int v = 0; v < CV_DEPTH; v++) begin
          logic pop_v;
          pop_v = 1'b0;
          for (int c = 0; c < NUM_CH; c++) pop_v |= i_cv_pop[b][c] && (i_cv_pop_idx[b][c] == CV_W'(v));
          cv_bcnt_r[v][b] <= cv_bcnt_r[v][b]
                             + ((e3_cv_live && (e3_cv == CV_W'(v)))
                                ? (CVCNT_W'(e3_lanes_wr[b][0]) + CVCNT_W'(e3_lanes_wr[b][1])) : '0)
                             - CVCNT_W'(pop_v);
        end
      end

      // epoch change
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_flush[c]) begin
          rs_head_r[c] <= '0;
          rs_tail_r[c] <= '0;
          rs_cnt_r[c]  <= '0;
          rs_ge_r[c]   <= '0;
          init_r[c]    <= 1'b0;
          cv_asg_r[c]  <= 1'b0;
          cv_head_r[c] <= '0;
          cv_tail_r[c] <= '0;
          cv_cnt_r[c]  <= '0;
          for (int i = 0; i < RS_DEPTH; i++) begin
            if (in_part(i, rs_base[c], rs_size[c])) st_valid_r[i] <= 1'b0;
          end
          for (int v = 0; v < CV_DEPTH; v++) begin
            if (in_part(v, (RS_W)'(cv_base[c]), (RS_W + 1)'(cv_size[c]))) begin
              cv_done_r[v] <= 1'b0;
              cv_bcnt_r[v] <= '0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [CV_W-1:0] oldest;
      oldest       = cv_base[c] + cv_head_r[c];
      o_cv_free[c] = (cv_cnt_r[c] != '0) && cv_done_r[oldest] && (cv_bcnt_r[oldest] == '0) && !i_flush[c];
      o_busy[c]    = (rs_cnt_r[c] != '0) || (cv_cnt_r[c] != '0);
      o_merged[c]  = (rs_cnt_r[c] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid) begin
      st_slot_r[arr_idx]  <= i_rec.iss.slot;
      st_epoch_r[arr_idx] <= i_rec.iss.epoch;
      st_col_r[arr_idx]   <= i_rec.has_col;
      st_row_r[arr_idx]   <= i_rec.has_row;
      st_ch_r[arr_idx]    <= arr_ch;
    end
    if (work_valid && work_new) cur_r <= work;
    if (work_valid) cur_ch_r <= m;
    if (rd_en) begin
      nxt_ch_r  <= pick;
      nxt_rel_r <= pick_rel;
    end
    if (cv_alloc) cv_data_r[cv_use] <= work.lane_hi;
  end

  // freed and stale records
  logic end_live;

  assign end_live    = end_r && !i_flush[chx(cur_ch_r)];
  assign o_rec_free  = NUM_CH'(end_live) << chx(cur_ch_r);
  assign o_rec_stale = NUM_CH'(end_live && end_stale_r) << chx(cur_ch_r);

  // ---------------------------------------------------------------------------
  // Entry formation
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e3_valid_r <= 1'b0;
    end else begin
      e3_valid_r <= work_valid && !i_flush[chx(m)];
    end
  end

  // Entries formed in the cycle of an epoch change belong to the old epoch.
  // They reach the queues, which empty the channel's share at the same edge,
  // so the flush stays off the entry formation and the pending counts.
  assign e3_flush   = i_flush[chx(e3_ch_r)];
  assign e3_cv_live = !e3_flush;

  always_ff @(posedge i_clk) begin
    if (work_valid) begin
      e3_cur_r    <= live;
      e3_ch_r     <= m;
      e3_slot_r   <= work.iss.slot;
      e3_stamp_r  <= '{epoch: work.iss.epoch, sf_cnt: work.iss.sf_cnt, arr_blk: work.iss.arr_blk};
      e3_hi_r     <= work.lane_hi;
      e3_cv_r     <= cv_use;
      e3_last_r   <= done;
      e3_had_cv_r <= cv_asg_eff || cv_alloc;
      e3_tog_r    <= sel_tog;
      e3_push_r   <= sel_push;
      e3_key_r    <= sel_key;
      e3_lm_r     <= sel_lm;
      for (int l = 0; l < POOL_LANES; l++) begin
        for (int k = 0; k < BCH_T; k++) begin
          e3_tv_r[l][k] <= work.fv[l*BCH_T + k] && work.flip[l*BCH_T + k].row;
          e3_tp_r[l][k] <= {work.flip[l*BCH_T + k].hi, work.flip[l*BCH_T + k].bank};
        end
      end
    end
  end

  assign e3_cv_done = e3_valid_r && e3_last_r && e3_had_cv_r && !e3_flush;
  assign e3_cv      = e3_cv_r;

  // lane position syndromes
  logic [POOL_LANES-1:0][SYN_W-1:0] p_row;
  logic [POOL_LANES-1:0][SYN_W-1:0] p_col;

  always_comb begin
    for (int l = 0; l < POOL_LANES; l++) begin
      p_row[l] = lane_psyn(0, l, e3_hi_r[l]);
      p_col[l] = lane_psyn(ROW_BITS, l, e3_hi_r[l]);
    end
  end

  logic [PUSH_W-1:0] row_cnt;
  logic [PUSH_W-1:0] col_cnt;

  logic [BANKS-1:0][1:0] row_wr;
  logic [BANKS-1:0][1:0] col_wr;

  for (genvar b = 0; b < BANKS; b++) begin : g_ent
    asb_flip_form u_form (
      .i_valid   (e3_valid_r),
      .i_slot    (e3_slot_r),
      .i_stamp   (e3_stamp_r),
      .i_cv      (e3_cv_r),
      .i_lane_hi (e3_hi_r),
      .i_p_row   (p_row),
      .i_p_col   (p_col),
      .i_tog     (e3_tog_r[b]),
      .i_tog_hi  (e3_hi_r[b]),
      .i_tog_v   (e3_tv_r[b]),
      .i_tog_pair(e3_tp_r[b]),
      .i_push    (e3_push_r[b]),
      .i_key     (e3_key_r[b]),
      .i_lm      (e3_lm_r[b]),
      .o_tog_wr  (o_tog_wr[b]),
      .o_tog_ent (o_tog_ent[b]),
      .o_syn_wr  (o_syn_wr[b]),
      .o_syn_ent (o_syn_ent[b]),
      .o_lanes_wr(e3_lanes_wr[b]),
      .o_row_wr  (row_wr[b]),
      .o_col_wr  (col_wr[b])
    );
  end

  always_comb begin
    row_cnt = '0;
    col_cnt = '0;
    for (int b = 0; b < BANKS; b++) begin
      row_cnt = row_cnt + PUSH_W'(row_wr[b][0]) + PUSH_W'(row_wr[b][1]);
      col_cnt = col_cnt + PUSH_W'(col_wr[b][0]) + PUSH_W'(col_wr[b][1]);
    end
  end

  assign o_wr_ch      = ch_t'(chx(e3_ch_r));
  assign o_wr_cur     = e3_valid_r && e3_cur_r && (e3_stamp_r.epoch == i_epoch[chx(e3_ch_r)]);
  assign o_wr_slot    = e3_slot_r;
  assign o_wr_row_cnt = row_cnt;
  assign o_wr_col_cnt = col_cnt;

  // ---------------------------------------------------------------------------
  // Pending flags of uncounted updates
  // ---------------------------------------------------------------------------
  // The flags reach the scheduler in the cycle. A stored record, an arrival
  // and a live entry write always carry the epoch of the last cycle, because
  // an epoch change clears what is stored and stops what is taken in its
  // cycle. Each flag is therefore the OR of registered terms, gated last by
  // the channel's epoch change, and an assertion checks it against the epoch
  // compare of every term. The writes are seen from their flags, not from
  // their counts.
  always_comb begin
    o_pend = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < RS_DEPTH; i++) begin
        if (st_valid_r[i] && (chx(st_ch_r[i]) == CHX_W'(c))) begin
          if (st_row_r[i]) o_pend[c][slot_add(st_slot_r[i], SLOT_W'(1))] = 1'b1;
          if (st_col_r[i]) o_pend[c][slot_sub(st_slot_r[i], SLOT_W'(1))] = 1'b1;
        end
      end
      if (e3_valid_r && e3_cur_r && (chx(e3_ch_r) == CHX_W'(c))) begin
        if (row_wr != '0) o_pend[c][slot_add(e3_slot_r, SLOT_W'(1))] = 1'b1;
        if (col_wr != '0) o_pend[c][slot_sub(e3_slot_r, SLOT_W'(1))] = 1'b1;
      end
      if (i_flush[c]) o_pend[c] = '0;
      if (i_rec_valid && (chx(arr_ch) == CHX_W'(c))) begin
        if (i_rec.has_row) o_pend[c][slot_add(i_rec.iss.slot, SLOT_W'(1))] = 1'b1;
        if (i_rec.has_col) o_pend[c][slot_sub(i_rec.iss.slot, SLOT_W'(1))] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_CH-1:0][RS_W:0] rs_held;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) rs_held[c] = rs_cnt_r[c] - (RS_W + 1)'(end_c[c]);
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    a_rs_cnt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rs_held[c] <= rs_size[c]);
    a_rs_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (any_eff[c] == (rs_held[c] != '0)) && (more_eff[c] == (rs_held[c] > (RS_W+1)'(1))));
    a_cv_cnt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cv_cnt_r[c] <= cv_size[c]);
  end

  // verilog_format: off
  a_rec_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid |-> (rs_held[chx(arr_ch)] < rs_size[chx(arr_ch)]));
  // verilog_format: on

  // pending flags by the epoch of every term
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] pend_epoch;

  always_comb begin
    pend_epoch = '0;
    for (int i = 0; i < RS_DEPTH; i++) begin
      if (st_valid_r[i] && (st_epoch_r[i] == i_epoch[chx(st_ch_r[i])])) begin
        if (st_row_r[i]) pend_epoch[chx(st_ch_r[i])][slot_add(st_slot_r[i], SLOT_W'(1))] = 1'b1;
        if (st_col_r[i]) pend_epoch[chx(st_ch_r[i])][slot_sub(st_slot_r[i], SLOT_W'(1))] = 1'b1;
      end
    end
    if (i_rec_valid && (i_rec.iss.epoch == i_epoch[chx(arr_ch)])) begin
      if (i_rec.has_row) pend_epoch[chx(arr_ch)][slot_add(i_rec.iss.slot, SLOT_W'(1))] = 1'b1;
      if (i_rec.has_col) pend_epoch[chx(arr_ch)][slot_sub(i_rec.iss.slot, SLOT_W'(1))] = 1'b1;
    end
    if (o_wr_cur && (row_cnt != '0)) pend_epoch[chx(e3_ch_r)][slot_add(e3_slot_r, SLOT_W'(1))] = 1'b1;
    if (o_wr_cur && (col_cnt != '0)) pend_epoch[chx(e3_ch_r)][slot_sub(e3_slot_r, SLOT_W'(1))] = 1'b1;
  end

  a_pend_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pend == pend_epoch);

  // a taken record is valid unless its channel changes epoch
  // verilog_format: off
  a_rec_take : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_take |-> (i_rec_valid == !i_flush[chx(arr_ch)]));
  a_rec_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid |-> i_rec_take);
  // verilog_format: on

  // The flips still to merge are tracked from the record itself, apart from
  // the carried keys. A record must end when its last flip leaves with a
  // pushed key.
  logic [NUM_CH-1:0][FLIPS-1:0] chk_pf_r;
  logic [ FLIPS-1:0]            chk_pf;
  logic [ FLIPS-1:0]            chk_clr;
  logic [ BANKS-1:0][      1:0] chk_empty;

  always_comb begin
    chk_pf    = init_eff ? chk_pf_r[chx(m)] : work.fv;
    chk_clr   = '0;
    chk_empty = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int j = 0; j < 2; j++) begin
        logic [FLIPS-1:0] take;
        for (int f = 0; f < FLIPS; f++) begin
          take[f] = sel_push[b][j] && chk_pf[f] && (work.flip[f].bank == BANK_W'(b))
                    && ({work.flip[f].row, work.flip[f].hi} == sel_key[b][j]);
        end
        chk_empty[b][j] = sel_push[b][j] && (take == '0);
        chk_clr |= take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (work_valid) chk_pf_r[chx(m)] <= chk_pf & ~chk_clr;
  end

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    work_valid && live |-> ((&sel_drained) == ((chk_pf & ~chk_clr) == '0)));

  // kept keys of a running record
  a_cur_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_ok |-> init_eff);

  // The registered selects equal their definitions from the state: the
  // record goes on when the owner's record of the last cycle did not end,
  // and the owner is the calendar's except in the cycle of a map change,
  // which comes only while the flip path is idle.
  logic chk_valid_r;
  logic chk_same_r;
  map_e chk_map_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_same_r  <= 1'b0;
    end else begin
      chk_valid_r <= work_valid && !i_flush[chx(m)];
      chk_same_r  <= (m == pick);
    end
    chk_map_r <= i_map;
  end

  a_sel_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cont_r == (chk_valid_r && chk_same_r && !end_r)) && (pref_r == (nxt_valid_r && !cont_r))
    && (kept_r == init_eff));

  // verilog_format: off
  a_own : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kept_r && (i_map == chk_map_r) |-> (own_r == (NUM_CH'(1) << chx(m))));
  // verilog_format: on

  // prefetch is the owner's head
  // verilog_format: off
  a_nxt_ch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nxt_ok |-> (nxt_rec.iss.ch == ch_t'(chx(nxt_ch_r))) && (nxt_ch_r == m)
               && any_eff[chx(m)] && (nxt_rel_r == head_eff[chx(m)]));
  // verilog_format: on

  // continued record of the owner
  a_cur_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_ok |-> (cur_ch_r == m));

  // waiting records late for a block event
  logic [NUM_CH-1:0][SLOT_W-1:0] arr_seen_r;
  logic [NUM_CH-1:0]             late_rec;

  always_ff @(posedge i_clk) arr_seen_r <= i_arr_blk;

  always_comb begin
    late_rec = '0;
    for (int i = 0; i < RS_DEPTH; i++) begin
      logic [SLOT_W-1:0] a_now;
      logic [SLOT_W-1:0] below;
      logic [SLOT_W-1:0] above;
      a_now = i_arr_blk[chx(st_ch_r[i])];
      below = slot_sub(st_slot_r[i], SLOT_W'(1));
      above = slot_add(st_slot_r[i], SLOT_W'(1));
      // verilog_format: off
      if (st_valid_r[i] && (st_epoch_r[i] == i_epoch[chx(st_ch_r[i])])
          && (a_now != arr_seen_r[chx(st_ch_r[i])])
          && ((st_col_r[i] && ((below == a_now) || (below == slot_sub(a_now, SLOT_W'(ROLE_FROZEN)))))
              || (st_row_r[i] && ((above == a_now) || (above == slot_sub(a_now, SLOT_W'(ROLE_FROZEN)))))))
      begin
      // verilog_format: on
        late_rec[chx(st_ch_r[i])] = 1'b1;
      end
    end
  end

  logic stale_ok;

  initial stale_ok = $test$plusargs("asb_flip_stale_ok");

  a_evt_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok) late_rec == '0);

  // owner only
  a_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) work_valid |-> (CHX_W'(work.iss.ch) == m));

  // every pushed key takes a flip
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) work_valid |-> (chk_empty == '0));

  // lane masks with a column vector
  a_cv_asg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|e3_lanes_wr) |-> e3_had_cv_r);

  // two toggle writes per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_ports
    a_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e3_valid_r |-> !(e3_tog_r[b] && e3_push_r[b][0] && !e3_key_r[b][0][KEY_W-1]
                       && e3_push_r[b][1] && !e3_key_r[b][1][KEY_W-1]));
  end
`endif

endmodule

// =============================================================================
// asb_flip_pkg.sv : flip path sizes, entry types and tables
// =============================================================================

package asb_flip_pkg;

  import asb_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FLIPS = POOL_LANES * BCH_T;  // error positions per result
  localparam int BANK_W = 6;
  localparam int KEY_W = 1 + CW_HI_W;  // {row half, hi}
  localparam int PAIR_W = CW_HI_W + BANK_W;  // {hi, lane} of one toggled bit
  localparam int WR_PORTS = 2;  // queue writes per bank and cycle

  localparam int RS_DEPTH = 16;  // result records, all channels
  localparam int RS_W = 4;
  localparam int CV_DEPTH = 16;  // stored column vectors, all channels
  localparam int CV_W = 4;
  localparam int TQ_DEPTH = 16;  // toggle entries per bank
  localparam int SQ_DEPTH = 16;  // update entries per bank
  localparam int Q_W = 4;
  localparam int QCNT_W = 5;
  localparam int CVCNT_W = 4;  // lane-mask entries per bank and vector
  localparam int EVT_TICKS_W = 8;  // ticks to the next block event
  localparam int STAT_W = 6;  // statistics per channel and cycle
  localparam int STAT_MAX = 2 ** STAT_W - 1;
  localparam int BANK_OPS_W = 8;  // queue entries of all banks in a cycle, 0..96

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  // Times are counted in cycles after the decision cycle. The toggle service
  // figures assume a memory that accepts a request presented continuously
  // within 2 cycles of the previous accept and takes at most 2 cycles of any
  // 10 for the channel's readout and clears (rate 5/2, latency 5).
  localparam int TIME_W = 12;  // horizons, 0..4095
  localparam int SLACK_W = 14;  // signed slacks
  localparam int BL_W = 9;  // admitted entries per bank, 16 records of 22
  localparam int NKEY_W = 5;  // entries of one record in one bank
  localparam int TURN_W = 4;  // merge turns of one record
  localparam int TOG_LAT = 5;
  localparam int BLK_TICKS_MIN = 218;  // ticks between two block events, at least
  localparam int DL_MARGIN = 9;  // event tick, store lag, input age, plus one
  localparam int E_MAX = 3;  // later events are checked as E3
  localparam int K_W = 9;  // service cycles of one record in one bank

  typedef logic signed [SLACK_W-1:0] slack_t;

  localparam slack_t SLACK_MAX = slack_t'((1 << (SLACK_W - 1)) - 1);  // no bound
  localparam slack_t SLACK_NO = slack_t'(-1);  // a bound that cannot be met

  // checks of one bank, formed in stage A and compared in stage D
  typedef struct packed {
    logic              tv;   // toggle entries present
    logic              uv;   // update entries present
    logic [5:0]        t3;   // toggle service of the entries
    logic [5:0]        t3m;  // the same less one, where entries exist
    logic [NKEY_W-1:0] nt;
    logic [NKEY_W-1:0] nu;
    logic [NKEY_W-1:0] num;  // the same less one, where entries exist
    logic [K_W-1:0]    kt;
    logic [K_W-1:0]    kwt;
    logic [K_W-1:0]    ku;
    logic [K_W-1:0]    kwu;
    slack_t            qt;   // bound on the toggle horizon
    slack_t            qu;
    slack_t            rt;   // bound on the merge horizon by the toggles
    slack_t            ru;   // and by the updates
    slack_t            rwt;  // the same when the record may wait
    slack_t            rwu;
    logic              pt;   // the toggle bound is the lower one
    logic              pwt;
    logic              nr;   // no bound of 3 or more
    logic              nw;
    logic signed [6:0] ft;   // queue space left after the record
    logic signed [6:0] fu;
  } bank_chk_t;

  // toggle service of n entries, ceil(5 n / 2) cycles
  function automatic logic [7:0] tog_cost(logic [NKEY_W-1:0] n);
    tog_cost = (8'(n) * 8'd5 + 8'd1) >> 1;
  endfunction

  localparam int BUSY_W = 6;
  localparam int PEND_W = 11;
  localparam int STALE_W = 14;
  localparam int PUSH_W = 7;  // updates written in one cycle, 0..96
  localparam int OPS_W = 9;  // entries of one record, 0..336

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // issue stamp checked against the channel state when an operation lands
  typedef struct packed {
    epoch_t            epoch;
    logic [1:0]        sf_cnt;
    logic [SLOT_W-1:0] arr_blk;
  } stamp_t;

  // one error position, split by half and bank
  typedef struct packed {
    logic               row;   // index 510 and up
    logic [BANK_W-1:0]  bank;  // (index mod 510) mod 48
    logic [CW_HI_W-1:0] hi;    // (index mod 510) / 48
  } flip_t;

  // accepted results of one issue cycle
  typedef struct packed {
    iss_t                               iss;
    logic [POOL_LANES-1:0][CW_HI_W-1:0] lane_hi;
    logic [FLIPS-1:0]                   fv;       // flip f = 3 lane + k is present
    flip_t [FLIPS-1:0]                  flip;
    logic [POOL_LANES-1:0]              tv;       // lane has row-half flips
    logic                               has_col;
    logic                               has_row;
  } rec_t;

  // Toggle entry. A sparse payload holds up to three {hi, lane} pairs, and a
  // lane payload is a lane mask over the stored column vector cv.
  typedef struct packed {
    logic                  lanes;
    logic [SLOT_W-1:0]     slot;     // block slot
    logic [CW_HI_W-1:0]    hi;       // row / 48
    logic [1:0]            cnt;      // sparse pairs used, 1..3
    logic [POOL_LANES-1:0] payload;
    logic [CV_W-1:0]       cv;
    stamp_t                stamp;
  } tog_ent_t;

  // syndrome update entry
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;   // group slot
    logic [CW_HI_W-1:0] hi;     // codeword / 48
    logic [SYN_W-1:0]   val;
    stamp_t             stamp;
  } syn_ent_t;

  localparam int HI_N = (ROW_BITS + POOL_LANES - 1) / POOL_LANES;  // 11 row indices
  localparam int NKEY_MAX = 2 * HI_N;

  // keys of one record in one bank, as bitmaps over the row index
  typedef struct packed {
    logic [HI_N-1:0] col;  // column keys: a toggle and an update each
    logic [HI_N-1:0] row;  // row keys: an update each
    logic            tog;  // the lane's own row-half toggle
  } bank_keys_t;

  // keys of one record in one bank still to be merged
  typedef struct packed {
    logic [HI_N-1:0] col;
    logic [HI_N-1:0] row;
  } pkeys_t;

  localparam int KEY_N = 2 ** KEY_W;  // key values {half, hi}

  // ---------------------------------------------------------------------------
  // Channel partitions by weight
  // ---------------------------------------------------------------------------
  function automatic int part_size(map_e map, int ch, int num_ch, int depth);
    if (num_ch == 1) begin
      part_size = (ch == 0) ? depth : 0;
    end else begin
      part_size = int'(ch_weight(map, ch_t'(ch))) * (depth / SLOTS);
    end
  endfunction

  function automatic int part_base(map_e map, int ch, int num_ch, int depth);
    part_base = 0;
    for (int c = 0; c < ch; c++) part_base += part_size(map, c, num_ch, depth);
  endfunction

  // Share class of a channel: 0 at weight 4, 1 at 2, 2 at 1 and 3 for a
  // channel without slots. The turn shift and every partition size follow
  // from it, so logic that holds only the class sees two bits.
  function automatic logic [1:0] share_class(map_e map, ch_t ch, int num_ch);
    if (num_ch == 1) begin
      share_class = 2'd0;
    end else begin
      // verilog_format: off
      case (ch_weight(map, ch))
      // verilog_format: on
        3'd4:    share_class = 2'd0;
        3'd2:    share_class = 2'd1;
        3'd1:    share_class = 2'd2;
        default: share_class = 2'd3;
      endcase
    end
  endfunction

  function automatic int share_size(logic [1:0] share, int depth);
    share_size = (share == 2'd3) ? 0 : (depth >> share);
  endfunction

  function automatic logic [1:0] share_shift(logic [1:0] share);
    share_shift = (share == 2'd3) ? 2'd2 : share;
  endfunction

  // log2 of the calendar period of a channel: 0 at weight 4, 1 at 2, 2 at 1
  function automatic logic [1:0] turn_shift(map_e map, ch_t ch, int num_ch);
    if (num_ch == 1) begin
      turn_shift = 2'd0;
    end else begin
      // verilog_format: off
      case (ch_weight(map, ch))
      // verilog_format: on
        3'd4:    turn_shift = 2'd0;
        3'd2:    turn_shift = 2'd1;
        default: turn_shift = 2'd2;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Error position decode without a divider
  // ---------------------------------------------------------------------------
  function automatic flip_t flip_decode(logic [POS_W-1:0] pos);
    logic [POS_W-1:0] q;
    logic [POS_W-1:0] base;
    flip_decode.row = (pos >= POS_W'(ROW_BITS));
    q = flip_decode.row ? (pos - POS_W'(ROW_BITS)) : pos;
    flip_decode.hi = '0;
    for (int k = 1; k <= (ROW_BITS - 1) / POOL_LANES; k++) begin
      if (q >= POS_W'(k * POOL_LANES)) flip_decode.hi = CW_HI_W'(k);
    end
    base = (POS_W'(flip_decode.hi) << 5) + (POS_W'(flip_decode.hi) << 4);
    flip_decode.bank = BANK_W'(q - base);
  endfunction

  // ---------------------------------------------------------------------------
  // Generation check
  // ---------------------------------------------------------------------------
  // The target slot held distance role_iss from the arriving block at issue.
  // It is recycled once the channel has advanced so far that the distance
  // reaches the window size. The check forms the first recycled position
  // from the issue alone and compares the present position with it, because
  // the issue comes from registers in the banks and the present from ports.
  localparam int SF_POS_N = 4 * SF_BLOCKS;  // block positions of the superframe count

  function automatic logic [4:0] sf_pos(logic [1:0] sf_cnt, logic [SLOT_W-1:0] arr_blk);
    sf_pos = (5'(sf_cnt) << 3) - 5'(sf_cnt) + 5'(arr_blk);
  endfunction

  // The bounds depend on the issue and the target alone, so a bank can form
  // them when it loads a request and compare the present position later.
  typedef struct packed {
    logic [4:0] iss_pos;
    logic [5:0] lo_ahead;
    logic [6:0] lo_wrap;
  } stale_bound_t;

  function automatic stale_bound_t stale_bound(logic [1:0] sf_iss, logic [SLOT_W-1:0] arr_iss,
                                               logic [SLOT_W-1:0] tgt);
    logic [SLOT_W-1:0] dist_iss;
    logic [SLOT_W-1:0] room;
    dist_iss = slot_sub(arr_iss, tgt);
    room     = (dist_iss >= SLOT_W'(WIN_SLOTS)) ? '0 : SLOT_W'(WIN_SLOTS) - dist_iss;

    // first recycled position, ahead of the issue or past the wrap
    stale_bound.iss_pos  = sf_pos(sf_iss, arr_iss);
    stale_bound.lo_ahead = 6'(stale_bound.iss_pos) + 6'(room);
    stale_bound.lo_wrap  = 7'($signed({1'b0, stale_bound.lo_ahead}) - $signed(7'(SF_POS_N)));
  endfunction

  function automatic logic stale_at(stale_bound_t bound, logic [1:0] sf_now, logic [SLOT_W-1:0] arr_now);
    logic [4:0] now_pos;
    now_pos  = sf_pos(sf_now, arr_now);
    stale_at = (6'(now_pos) >= bound.lo_ahead) ||
               ((now_pos < bound.iss_pos) && ($signed({2'b0, now_pos}) >= $signed(bound.lo_wrap)));
  endfunction

  function automatic logic gen_stale(logic [1:0] sf_iss, logic [SLOT_W-1:0] arr_iss, logic [SLOT_W-1:0] tgt,
                                     logic [1:0] sf_now, logic [SLOT_W-1:0] arr_now);
    gen_stale = stale_at(stale_bound(sf_iss, arr_iss, tgt), sf_now, arr_now);
  endfunction

  // ---------------------------------------------------------------------------
  // Position syndromes P(i), i = 0..1019, built once at elaboration
  // ---------------------------------------------------------------------------
  typedef logic [BCH_N-1:0][SYN_W-1:0] psyn_tab_t;

  function automatic psyn_tab_t psyn_table();
    gf_t x;
    gf_t x2;
    gf_t x3;
    x = gf_t'(1);
    for (int i = BCH_N - 1; i >= 0; i--) begin
      x2 = gf_mul(x, x);
      x3 = gf_mul(x2, x);
      psyn_table[i] = {gf_mul(x2, x3), x3, x};
      x = gf_mul(x, gf_t'(2));
    end
  endfunction

  localparam psyn_tab_t PSYN = psyn_table();

  // P(off + lane + 48 hi), zero past the code length
  function automatic logic [SYN_W-1:0] lane_psyn(int off, int lane, logic [CW_HI_W-1:0] hi);
    lane_psyn = '0;
    for (int h = 0; h <= (ROW_BITS - 1) / POOL_LANES; h++) begin
      if ((hi == CW_HI_W'(h)) && (lane + h * POOL_LANES < ROW_BITS)) begin
        lane_psyn = PSYN[off + lane + h * POOL_LANES];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Held toggle request
  // ---------------------------------------------------------------------------
  // A lane entry holds the row index of the bit of every lane, a sparse entry
  // up to three {hi, lane} pairs in the low bits. An unused field is all ones,
  // an index past the last row index, so it sets no bit. The 510-bit mask is
  // decoded from it at the port.
  typedef struct packed {
    logic                               lanes;
    logic [POOL_LANES-1:0][CW_HI_W-1:0] hi;
  } tog_req_t;

  function automatic tog_req_t tog_req(logic lanes, logic [1:0] cnt, logic [POOL_LANES-1:0] payload,
                                       logic [POOL_LANES-1:0][CW_HI_W-1:0] cv_hi);
    logic [POOL_LANES*CW_HI_W-1:0] bits;
    bits = '1;
    if (lanes) begin
      for (int l = 0; l < POOL_LANES; l++) begin
        if (payload[l]) bits[l*CW_HI_W +: CW_HI_W] = cv_hi[l];
      end
    end else begin
      for (int k = 0; k < BCH_T; k++) begin
        if (2'(k) < cnt) bits[k*PAIR_W +: PAIR_W] = payload[k*PAIR_W +: PAIR_W];
      end
    end
    tog_req.lanes = lanes;
    tog_req.hi    = bits;
  endfunction

  // Each mask bit compares its own lane and hi against the request, so the
  // mask is a decode of at most three pairs or one lane column, not a shift.
  function automatic logic [ROW_BITS-1:0] tog_req_mask(tog_req_t req);
    /* verilator no_inline_task */
    logic [POOL_LANES*CW_HI_W-1:0] bits;
    logic [            BANK_W-1:0] lane;
    logic [           CW_HI_W-1:0] hi;
    bits = req.hi;
    tog_req_mask = '0;
    for (int p = 0; p < ROW_BITS; p++) begin
      lane = BANK_W'(p % POOL_LANES);
      hi   = CW_HI_W'(p / POOL_LANES);
      if (req.lanes) begin
        tog_req_mask[p] = (req.hi[p % POOL_LANES] == hi);
      end else begin
        for (int k = 0; k < BCH_T; k++) begin
          tog_req_mask[p] |= (bits[k*PAIR_W +: PAIR_W] == {hi, lane});
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Entry range of a channel under any map
  // ---------------------------------------------------------------------------
  localparam int MAPS = 2 ** $bits(map_e);

  function automatic int part_lo(int ch, int num_ch, int depth);
    part_lo = depth;
    for (int m = 0; m < MAPS; m++) begin
      int base;
      base = part_base(map_e'(m), ch, num_ch, depth);
      if ((part_size(map_e'(m), ch, num_ch, depth) != 0) && (base < part_lo)) part_lo = base;
    end
  endfunction

  function automatic int part_end(int ch, int num_ch, int depth);
    part_end = 0;
    for (int m = 0; m < MAPS; m++) begin
      int last;
      last = part_base(map_e'(m), ch, num_ch, depth) + part_size(map_e'(m), ch, num_ch, depth);
      if (last > part_end) part_end = last;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Merged key of one entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              wide;
    logic              one;
    logic [PAIR_W-1:0] pair_lo;  // {hi, lane} of the lowest lane
    logic [PAIR_W-1:0] pair_hi;  // {hi, lane} of the highest lane
    logic [SYN_W-1:0]  val;
  } key_form_t;

  function automatic key_form_t key_form(
      logic [POOL_LANES-1:0] lm, logic col, logic [POOL_LANES-1:0][CW_HI_W-1:0] lane_hi,
      logic [POOL_LANES-1:0][SYN_W-1:0] p_row, logic [POOL_LANES-1:0][SYN_W-1:0] p_col);
    /* verilator no_inline_task */
    logic [POOL_LANES-1:0] below;
    logic [POOL_LANES-1:0] above;
    logic [POOL_LANES-1:0] lo;
    logic [POOL_LANES-1:0] hi;

    // lowest and highest lane by log-depth prefix OR
    below = lm;
    above = lm;
    for (int s = 1; s < POOL_LANES; s = s * 2) begin
      below = below | (below << s);
      above = above | (above >> s);
    end
    lo            = lm & ~(below << 1);
    hi            = lm & ~(above >> 1);

    key_form      = '0;
    key_form.wide = ((lm & ~lo & ~hi) != '0);
    key_form.one  = (lo == hi);
    for (int l = 0; l < POOL_LANES; l++) begin
      key_form.pair_lo |= {PAIR_W{lo[l]}} & {lane_hi[l], BANK_W'(l)};
      key_form.pair_hi |= {PAIR_W{hi[l]}} & {lane_hi[l], BANK_W'(l)};
      key_form.val ^= {SYN_W{lm[l]}} & (col ? p_col[l] : p_row[l]);
    end
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage

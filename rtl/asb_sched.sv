// =============================================================================
// asb_sched.sv : iteration scheduler of the component decoder pool
// =============================================================================

module asb_sched
  import asb_pkg::*;
#(
  parameter int NUM_CH   = MAX_CH,
  parameter bit SCHED_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,
  input map_e i_map,

  // channel state
  input logic   [NUM_CH-1:0]                              i_evt,
  input logic   [NUM_CH-1:0][   SLOT_W-1:0]               i_arr_blk,
  input logic   [NUM_CH-1:0][ SF_CNT_W-1:0]               i_sf_cnt,
  input epoch_t [NUM_CH-1:0]                              i_epoch,
  input logic   [NUM_CH-1:0][   NBLK_W-1:0]               i_nblk,
  input logic   [NUM_CH-1:0][WIN_SLOTS-1:0][BLK_ROWS-1:0] i_nz,

  // flip path state
  input logic [NUM_CH-1:0][WIN_SLOTS-1:0] i_busy,
  input logic [NUM_CH-1:0][WIN_SLOTS-1:0] i_pend,
  input logic [NUM_CH-1:0]                i_share_ok,

  // issue
  output logic                                o_iss_valid,
  output iss_t                                o_iss,
  output logic [POOL_LANES-1:0]               o_iss_lane_valid,
  output logic [POOL_LANES-1:0][ CW_HI_W-1:0] o_iss_lane_hi,
  output logic [    NUM_CH-1:0][BLK_ROWS-1:0] o_snap_zero,

  // statistics
  output logic [NUM_CH-1:0]                   o_used,
  output logic [NUM_CH-1:0]                   o_lent,
  output logic [NUM_CH-1:0]                   o_borrowed,
  output logic [NUM_CH-1:0]                   o_abandon,
  output logic [NUM_CH-1:0]                   o_hist_valid,
  output logic [NUM_CH-1:0][HIST_SLOTS_W-1:0] o_hist_slots
);

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // ---------------------------------------------------------------------------
  // Channel programs
  // ---------------------------------------------------------------------------
  logic  [NUM_CH-1:0]                              can;
  logic  [NUM_CH-1:0][    SLOT_W-1:0]              cand_slot;
  role_e [NUM_CH-1:0]                              cand_role;
  logic  [NUM_CH-1:0][POOL_LANES-1:0]              cand_valid;
  logic  [NUM_CH-1:0][POOL_LANES-1:0][CW_HI_W-1:0] cand_hi;
  logic  [NUM_CH-1:0]                              grant;
  logic  [NUM_CH-1:0]                              in_map;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_prog
    assign in_map[c] = (ch_weight(i_map, ch_t'(c)) != '0);

    asb_sched_prog u_prog (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (in_map[c]),
      .i_evt       (i_evt[c]),
      .i_arr_blk   (i_arr_blk[c]),
      .i_epoch     (i_epoch[c]),
      .i_nblk      (i_nblk[c]),
      .i_nz        (i_nz[c]),
      .i_busy      (i_busy[c]),
      .i_pend      (i_pend[c]),
      .i_share_ok  (i_share_ok[c]),
      .i_fwd_valid (o_iss_valid && (o_iss.ch == ch_t'(c))),
      .i_fwd_slot  (o_iss.slot),
      .o_can       (can[c]),
      .o_slot      (cand_slot[c]),
      .o_role      (cand_role[c]),
      .o_lane_valid(cand_valid[c]),
      .o_lane_hi   (cand_hi[c]),
      .i_grant     (grant[c]),
      .o_snap_zero (o_snap_zero[c]),
      .o_abandon   (o_abandon[c]),
      .o_hist_valid(o_hist_valid[c]),
      .o_hist_slots(o_hist_slots[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Pool calendar and lending
  // ---------------------------------------------------------------------------
  // The owner of a cycle issues if it can. Otherwise the cycle is lent by
  // deficit round robin, with the channel weights as quanta.
  logic [       1:0]      cal_r;
  logic [ CHX_W-1:0]      ptr_r;
  logic [NUM_CH-1:0][2:0] deficit_r;
  ch_t                    owner;
  logic [NUM_CH-1:0]      owner_oh;
  logic                   owner_ok;
  logic [NUM_CH-1:0]      borrow_ok;
  logic [NUM_CH-1:0]      credit;
  logic                   refill;
  logic                   lend;
  logic [ CHX_W-1:0]      lend_ch;
  logic [NUM_CH-1:0]      lend_oh;
  logic [       2:0]      lend_deficit;
  logic                   any_grant;
  logic [ CHX_W-1:0]      gch;

  // bit k is channel ptr_r + k
  function automatic logic [NUM_CH-1:0] rotate(logic [NUM_CH-1:0] v, logic [CHX_W-1:0] by);
    rotate = NUM_CH'({v, v} >> by);
  endfunction

  // The owner wins if it can issue. Otherwise the first borrower from the
  // pointer on wins, taken among those with credit left unless none has.
  function automatic logic [NUM_CH-1:0] grant_for(logic [NUM_CH-1:0] cand, logic [NUM_CH-1:0] own,
                                                  logic [NUM_CH-1:0][2:0] deficit, logic [CHX_W-1:0] ptr);
    logic [NUM_CH-1:0] borrow;
    logic [NUM_CH-1:0] funded;
    logic [NUM_CH-1:0] pool;
    grant_for = '0;
    borrow    = SCHED_EN ? (cand & ~own) : '0;
    for (int c = 0; c < NUM_CH; c++) funded[c] = borrow[c] && (deficit[c] != '0);
    pool = rotate((funded == '0) ? borrow : funded, ptr);
    if ((own & cand) != '0) begin
      grant_for = own;
    end else begin
      for (int k = NUM_CH - 1; k >= 0; k--) begin
        if (pool[k]) grant_for = NUM_CH'(1) << ((int'(ptr) + k) % NUM_CH);
      end
    end
  endfunction

  // The grant is formed for every set of candidates from the calendar state
  // and selected by the candidates, which arrive late from the program scans.
  localparam int CAND_SETS = 1 << NUM_CH;

  logic [CAND_SETS-1:0][NUM_CH-1:0] grant_set;

  always_comb begin
    owner = SCHED_EN ? slot_owner(i_map, cal_r) : '0;
    for (int c = 0; c < NUM_CH; c++) owner_oh[c] = (owner == ch_t'(c));
    for (int m = 0; m < CAND_SETS; m++) grant_set[m] = grant_for(NUM_CH'(m), owner_oh, deficit_r, ptr_r);
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      borrow_ok[c] = SCHED_EN && can[c] && !owner_oh[c];
      credit[c]    = borrow_ok[c] && (deficit_r[c] != '0);
    end
    owner_ok     = |(owner_oh & can);
    refill       = (credit == '0);
    grant        = grant_set[can];
    lend_oh      = owner_ok ? '0 : grant;
    lend         = (lend_oh != '0);

    lend_ch      = '0;
    lend_deficit = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (lend_oh[c]) begin
        lend_ch      = CHX_W'(c);
        lend_deficit = refill ? ch_weight(i_map, ch_t'(c)) : deficit_r[c];
      end
    end

    any_grant = (grant != '0);
    gch       = owner_ok ? CHX_W'(owner) : lend_ch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_r     <= '0;
      ptr_r     <= '0;
      deficit_r <= '0;
    end else begin
      cal_r <= cal_r + 1'b1;
      if (lend) begin
        for (int c = 0; c < NUM_CH; c++) begin
          if (lend_oh[c]) deficit_r[c] <= lend_deficit - 1'b1;
          else if (refill) deficit_r[c] <= borrow_ok[c] ? ch_weight(i_map, ch_t'(c)) : '0;
        end
        if (lend_deficit == 3'd1) ptr_r <= (int'(lend_ch) == NUM_CH - 1) ? '0 : lend_ch + 1'b1;
        else ptr_r <= lend_ch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  logic   [POOL_LANES-1:0]              sel_valid;
  logic   [POOL_LANES-1:0][CW_HI_W-1:0] sel_hi;
  logic   [    SLOT_W-1:0]              sel_slot;
  role_e                                sel_role;
  epoch_t                               sel_epoch;
  logic   [           1:0]              sel_sf_cnt;
  logic   [    SLOT_W-1:0]              sel_arr_blk;

  // one-hot AND-OR select
  always_comb begin
    sel_valid   = '0;
    sel_hi      = '0;
    sel_slot    = '0;
    sel_role    = role_e'(0);
    sel_epoch   = '0;
    sel_sf_cnt  = '0;
    sel_arr_blk = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (grant[c]) begin
        sel_valid |= cand_valid[c];
        sel_hi |= cand_hi[c];
        sel_slot |= cand_slot[c];
        sel_role = role_e'(sel_role | cand_role[c]);
        sel_epoch |= i_epoch[c];
        sel_sf_cnt |= i_sf_cnt[c];
        sel_arr_blk |= i_arr_blk[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_iss_valid      <= 1'b0;
      o_iss_lane_valid <= '0;
      o_used           <= '0;
      o_lent           <= '0;
      o_borrowed       <= '0;
    end else begin
      o_iss_valid      <= any_grant;
      o_iss_lane_valid <= sel_valid;
      o_used           <= grant;
      o_lent           <= lend ? owner_oh : '0;
      o_borrowed       <= lend ? grant : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (any_grant) begin
      o_iss.ch      <= ch_t'(gch);
      o_iss.slot    <= sel_slot;
      o_iss.role    <= sel_role;
      o_iss.epoch   <= sel_epoch;
      o_iss.sf_cnt  <= sel_sf_cnt;
      o_iss.arr_blk <= sel_arr_blk;
      o_iss_lane_hi <= sel_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  // owner first
  a_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_ok |-> ((grant & owner_oh) != '0));

  // lending only to a ready channel
  a_lend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lend |-> can[lend_ch]);

  // no lending in the single build
  if (!SCHED_EN) begin : g_single
    a_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !lend);
  end
`endif

endmodule

// =============================================================================
// asb_top_cover.sv : test plan cover points on the assembled block
// =============================================================================

module asb_top_cover
  import asb_pkg::*;
#(
  parameter int NUM_CH = MAX_CH,
  parameter int BNK    = BANKS,
  parameter int FLIGHT = 32
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,
  input  logic                                       i_rx_valid,
  input  logic                                       o_rx_tvalid,
  input  logic                                       i_rx_tready,
  input  logic                                       o_rx_tuser,
  input  cfg_t                                       cfg,
  input  stat_t [NUM_CH-1:0]                         stat,
  input  logic [NUM_CH-1:0]                          locked,
  input  logic [NUM_CH-1:0]                          cs_evt,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]              cs_arr_blk,
  input  epoch_t [NUM_CH-1:0]                        cs_epoch,
  input  logic                                       iss_valid,
  input  iss_t                                       iss,
  input  logic [BNK-1:0]                             iss_lane_valid,
  input  logic [BNK-1:0][CW_HI_W-1:0]                iss_lane_hi,
  input  logic                                       pr_valid,
  input  iss_t                                       pr_iss,
  input  logic [BNK-1:0]                             pr_lane_valid,
  input  logic [BNK-1:0]                             pr_accept,
  input  logic [BNK-1:0]                             pr_reject,
  input  logic [BNK-1:0][1:0]                        pr_nerr,
  input  logic [BNK-1:0][BCH_T-1:0][POS_W-1:0]       pr_pos,
  input  logic [BNK-1:0]                             upd_valid,
  input  ch_t  [BNK-1:0]                             upd_ch,
  input  logic [BNK-1:0][SLOT_W-1:0]                 upd_slot,
  input  logic [BNK-1:0]                             tog_valid,
  input  logic [BNK-1:0]                             tog_ready,
  input  ch_t  [BNK-1:0]                             tog_ch,
  input  logic [BNK-1:0][SLOT_W-1:0]                 tog_slot,
  input  logic [BNK-1:0][CW_HI_W-1:0]                tog_hi,
  input  logic [BNK-1:0][ROW_BITS-1:0]               tog_mask,
  input  logic [MAX_ROWS_TICK-1:0]                   arr_wr,
  input  ch_t                                        arr_ch,
  input  logic [SLOT_W-1:0]                          arr_slot,
  input  logic [MAX_ROWS_TICK-1:0][ROW_W-1:0]        arr_row,
  input  logic [NUM_CH-1:0][1:0]                     lock_state,
  input  logic [NUM_CH-1:0][1:0]                     lock_state_nxt,
  input  logic [NUM_CH-1:0][3:0]                     lock_count,
  input  logic [NUM_CH-1:0][3:0]                     lock_count_nxt,
  input  logic [7:0]                                 rotation
);

  localparam logic [1:0] ST_HUNT    = 2'd0;
  localparam logic [1:0] ST_PRESYNC = 2'd1;
  localparam logic [1:0] ST_LOCKED  = 2'd2;
  localparam int         FL_W       = $clog2(FLIGHT + 1);

  function automatic int chi(ch_t ch);
    return (NUM_CH == 1) ? 0 : int'(ch);
  endfunction

  // ---------------------------------------------------------------------------
  // Pass of each issue, carried to its result
  // ---------------------------------------------------------------------------
  // A program visits G1, G3, G5, G2 and G4 once per pass. A decode starts a
  // new pass when its role comes no later in that order than the previous
  // decode, or when it repeats the role and a lane goes back to a lower or
  // equal codeword, which a decode in progress never does. A pass with no
  // decode at all goes unseen, so the count can be low, never high.
  logic [NUM_CH-1:0][1:0]                 pass_r;
  logic [NUM_CH-1:0]                      started_r;
  logic [NUM_CH-1:0][2:0]                 order_r;
  logic [NUM_CH-1:0][BNK-1:0]             seen_r;
  logic [NUM_CH-1:0][BNK-1:0][CW_HI_W-1:0] hi_r;
  epoch_t [NUM_CH-1:0]                    epoch_r;
  logic [FLIGHT-1:0][1:0]                 flight_r;
  logic [FL_W-1:0]                        flight_cnt_r;
  logic [2:0]                             iss_order;
  logic                                   lane_back;
  logic                                   new_decode;
  logic [1:0]                             iss_pass;
  logic [1:0]                             res_pass;

  function automatic logic [2:0] pass_order(role_e role);
    case (role)
      ROLE_G1: return 3'd0;
      ROLE_G3: return 3'd1;
      ROLE_G5: return 3'd2;
      ROLE_G2: return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  always_comb begin
    int c;
    c         = chi(iss.ch);
    iss_order = pass_order(iss.role);
    lane_back = 1'b0;
    for (int l = 0; l < BNK; l++) begin
      if (iss_lane_valid[l] && seen_r[c][l] && (iss_lane_hi[l] <= hi_r[c][l])) lane_back = 1'b1;
    end
    new_decode = !started_r[c] || (iss_order != order_r[c]) || lane_back;
    iss_pass   = pass_r[c];
    if (!started_r[c]) begin
      iss_pass = 2'd1;
    end else if (((iss_order < order_r[c]) || ((iss_order == order_r[c]) && lane_back))
                 && (iss_pass != 2'd3)) begin
      iss_pass = iss_pass + 1'b1;
    end
  end

  assign res_pass = flight_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r       <= '0;
      started_r    <= '0;
      order_r      <= '0;
      seen_r       <= '0;
      hi_r         <= '0;
      epoch_r      <= '0;
      flight_cnt_r <= '0;
    end else begin
      logic [FLIGHT-1:0][1:0] q;
      logic [FL_W-1:0]        n;
      logic [NUM_CH-1:0]      restart;
      for (int c = 0; c < NUM_CH; c++) begin
        restart[c] = cs_evt[c] || (cs_epoch[c] != epoch_r[c]);
        epoch_r[c] <= cs_epoch[c];
        if (restart[c]) begin
          pass_r[c]    <= '0;
          started_r[c] <= 1'b0;
        end
      end
      if (iss_valid && !restart[chi(iss.ch)]) begin
        pass_r[chi(iss.ch)]    <= iss_pass;
        started_r[chi(iss.ch)] <= 1'b1;
        order_r[chi(iss.ch)]   <= iss_order;
        seen_r[chi(iss.ch)]    <= new_decode ? iss_lane_valid : (seen_r[chi(iss.ch)] | iss_lane_valid);
        for (int l = 0; l < BNK; l++) begin
          if (iss_lane_valid[l]) hi_r[chi(iss.ch)][l] <= iss_lane_hi[l];
        end
      end
      q = flight_r;
      n = flight_cnt_r;
      if (pr_valid && (n != '0)) begin
        for (int i = 0; i < FLIGHT - 1; i++) q[i] = q[i+1];
        n = n - 1'b1;
      end
      if (iss_valid && (n != FL_W'(FLIGHT))) begin
        q[n] = iss_pass;
        n    = n + 1'b1;
      end
      flight_r     <= q;
      flight_cnt_r <= n;
    end
  end

  // ---------------------------------------------------------------------------
  // Pool results
  // ---------------------------------------------------------------------------
  logic col_flip;
  logic three;
  logic rejected;

  always_comb begin
    col_flip = 1'b0;
    three    = 1'b0;
    rejected = 1'b0;
    for (int b = 0; b < BNK; b++) begin
      if (pr_lane_valid[b] && pr_accept[b] && !pr_reject[b]) begin
        for (int k = 0; k < BCH_T; k++) begin
          if ((2'(k) < pr_nerr[b]) && (pr_pos[b][k] < POS_W'(ROW_BITS))) col_flip = 1'b1;
        end
        if (pr_nerr[b] == 2'd3) three = 1'b1;
      end
      if (pr_lane_valid[b] && pr_reject[b]) rejected = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing updates by target group
  // ---------------------------------------------------------------------------
  logic frozen_upd;
  logic fin_upd;

  always_comb begin
    frozen_upd = 1'b0;
    fin_upd    = 1'b0;
    for (int b = 0; b < BNK; b++) begin
      if (upd_valid[b]) begin
        if (upd_slot[b] == slot_sub(cs_arr_blk[chi(upd_ch[b])], SLOT_W'(ROLE_FROZEN))) frozen_upd = 1'b1;
        if (upd_slot[b] == slot_sub(cs_arr_blk[chi(upd_ch[b])], SLOT_W'(ROLE_FIN)))    fin_upd    = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bits toggled twice before their row is written again
  // ---------------------------------------------------------------------------
  logic [ROW_BITS-1:0] toggled [int unsigned];
  logic                twice_r;

  function automatic int unsigned row_key(ch_t ch, logic [SLOT_W-1:0] slot, int row);
    return (int'(ch) * WIN_SLOTS + int'(slot)) * BLK_ROWS + row;
  endfunction

  always @(posedge i_clk) begin
    twice_r <= 1'b0;
    if (!i_rst_n) begin
      toggled.delete();
    end else begin
      for (int i = 0; i < MAX_ROWS_TICK; i++) begin
        if (arr_wr[i]) toggled.delete(row_key(arr_ch, arr_slot, int'(arr_row[i])));
      end
      for (int b = 0; b < BNK; b++) begin
        if (tog_valid[b] && tog_ready[b]) begin
          int unsigned key;
          key = row_key(tog_ch[b], tog_slot[b], int'(tog_hi[b]) * BNK + b);
          if (toggled.exists(key)) begin
            if ((toggled[key] & tog_mask[b]) != '0) twice_r <= 1'b1;
            toggled[key] = toggled[key] | tog_mask[b];
          end else begin
            toggled[key] = tog_mask[b];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Framing and channel events
  // ---------------------------------------------------------------------------
  logic retry;
  logic tolerated;
  logic lof;
  logic relock;
  logic underrun;
  logic framed;
  logic [NUM_CH-1:0] reset_locked_r;
  logic seen_valid_r;

  always_comb begin
    retry     = 1'b0;
    tolerated = 1'b0;
    lof       = 1'b0;
    relock    = 1'b0;
    underrun  = 1'b0;
    framed    = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (lock_state[c] != ST_HUNT) framed = 1'b1;
      if ((lock_state[c] == ST_PRESYNC) && (lock_state_nxt[c] == ST_HUNT) && !cfg.rx_rst[c]) retry = 1'b1;
      if ((lock_state[c] == ST_LOCKED) && (lock_state_nxt[c] == ST_LOCKED)
          && (lock_count_nxt[c] > lock_count[c])) tolerated = 1'b1;
      if (stat[c].lof) lof = 1'b1;
      if (reset_locked_r[c] && stat[c].lock) relock = 1'b1;
      if (stat[c].tx_underrun) underrun = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_locked_r <= '0;
      seen_valid_r   <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (cfg.rx_rst[c] && locked[c])  reset_locked_r[c] <= 1'b1;
        else if (stat[c].lock)           reset_locked_r[c] <= 1'b0;
      end
      if (i_rx_valid) seen_valid_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points, named as in the test plan
  // ---------------------------------------------------------------------------
  localparam int POINTS = 16;

  logic [POINTS-1:0] hit;

  assign hit = {
    pr_valid && (pr_iss.role == ROLE_G1) && col_flip,
    pr_valid && (pr_iss.role == ROLE_G1) && col_flip && (res_pass == 2'd3),
    twice_r,
    pr_valid && (pr_iss.role == ROLE_G1) && rejected,
    pr_valid && (pr_iss.role == ROLE_G2) && rejected,
    pr_valid && three,
    frozen_upd,
    fin_upd,
    o_rx_tvalid && i_rx_tready && o_rx_tuser,
    retry,
    tolerated,
    lof,
    relock,
    framed && (rotation != '0),
    seen_valid_r && !i_rx_valid,
    underrun
  };

  c_tail_flip      : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[15]);
  c_tail_flip_last : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[14]);
  c_double_flip    : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[13]);
  c_reject_g1      : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[12]);
  c_reject_g2      : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[11]);
  c_three_errors   : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[10]);
  c_frozen_update  : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[9]);
  c_fin_update     : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[8]);
  c_exit_uncorrect : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[7]);
  c_lock_retry     : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[6]);
  c_tolerated_miss : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[5]);
  c_loss_of_frame  : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[4]);
  c_soft_reset     : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[3]);
  c_rotation       : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[2]);
  c_idle_cycles    : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[1]);
  c_underrun       : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[0]);

  // ---------------------------------------------------------------------------
  // Counts in the testbench
  // ---------------------------------------------------------------------------
  // The simulator of make test counts no cover property, so every point is
  // also counted here and printed by the final block. The counts start at zero
  // from their declaration and are never reset, because the tests reset the
  // core between their runs.
  int unsigned hits_r [POINTS] = '{default: 0};

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < POINTS; p++) begin
        if (hit[p]) hits_r[p] <= hits_r[p] + 1;
      end
    end
  end

  final begin
    $display("asb_top_cover: c_tail_flip %0d", hits_r[15]);
    $display("asb_top_cover: c_tail_flip_last %0d", hits_r[14]);
    $display("asb_top_cover: c_double_flip %0d", hits_r[13]);
    $display("asb_top_cover: c_reject_g1 %0d", hits_r[12]);
    $display("asb_top_cover: c_reject_g2 %0d", hits_r[11]);
    $display("asb_top_cover: c_three_errors %0d", hits_r[10]);
    $display("asb_top_cover: c_frozen_update %0d", hits_r[9]);
    $display("asb_top_cover: c_fin_update %0d", hits_r[8]);
    $display("asb_top_cover: c_exit_uncorrect %0d", hits_r[7]);
    $display("asb_top_cover: c_lock_retry %0d", hits_r[6]);
    $display("asb_top_cover: c_tolerated_miss %0d", hits_r[5]);
    $display("asb_top_cover: c_loss_of_frame %0d", hits_r[4]);
    $display("asb_top_cover: c_soft_reset %0d", hits_r[3]);
    $display("asb_top_cover: c_rotation %0d", hits_r[2]);
    $display("asb_top_cover: c_idle_cycles %0d", hits_r[1]);
    $display("asb_top_cover: c_underrun %0d", hits_r[0]);
  end

endmodule

bind asb_top asb_top_cover #(
  .NUM_CH (NUM_CH),
  .BNK    (BANKS)
) u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_rx_valid     (i_rx_valid),
  .o_rx_tvalid    (o_rx_tvalid),
  .i_rx_tready    (i_rx_tready),
  .o_rx_tuser     (o_rx_tuser),
  .cfg            (cfg),
  .stat           (stat),
  .locked         (locked),
  .cs_evt         (cs_evt),
  .cs_arr_blk     (cs_arr_blk),
  .cs_epoch       (cs_epoch),
  .iss_valid      (iss_valid),
  .iss            (iss),
  .iss_lane_valid (iss_lane_valid),
  .iss_lane_hi    (iss_lane_hi),
  .pr_valid       (pr_valid),
  .pr_iss         (pr_iss),
  .pr_lane_valid  (pr_lane_valid),
  .pr_accept      (pr_accept),
  .pr_reject      (pr_reject),
  .pr_nerr        (pr_nerr),
  .pr_pos         (pr_pos),
  .upd_valid      (upd_valid),
  .upd_ch         (upd_ch),
  .upd_slot       (upd_slot),
  .tog_valid      (tog_valid),
  .tog_ready      (tog_ready),
  .tog_ch         (tog_ch),
  .tog_slot       (tog_slot),
  .tog_hi         (tog_hi),
  .tog_mask       (tog_mask),
  .arr_wr         (arr_wr),
  .arr_ch         (arr_ch),
  .arr_slot       (arr_slot),
  .arr_row        (arr_row),
  .lock_state     (u_frm_rx.u_lock.state_r),
  .lock_state_nxt (u_frm_rx.u_lock.state_nxt),
  .lock_count     (u_frm_rx.u_lock.count_r),
  .lock_count_nxt (u_frm_rx.u_lock.count_nxt),
  .rotation       (8'(u_frm_rx.u_lock.rot_r))
);

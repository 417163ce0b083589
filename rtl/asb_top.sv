// =============================================================================
// asb_top.sv : Assabet-FEC top level
// =============================================================================

module asb_top
  import asb_pkg::*;
#(
  parameter bit CHASE_EN = 1'b1,
  parameter bit SCHED_EN = 1'b1,
  parameter bit HIST_EN  = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_pclk,
  input logic i_presetn,

  // receive symbols
  input logic     i_rx_valid,
  input sym_bus_t i_rx_sym,

  // receive client stream
  output logic                   o_rx_tvalid,
  input  logic                   i_rx_tready,
  output logic [  LINE_BITS-1:0] o_rx_tdata,
  output logic [LINE_BITS/8-1:0] o_rx_tkeep,
  output logic                   o_rx_tlast,
  output logic [       CH_W-1:0] o_rx_tdest,
  output logic                   o_rx_tuser,

  // transmit client stream
  input  logic                                   i_tx_tvalid,
  output logic                                   o_tx_tready,
  input  logic [  LINE_BITS-1:0]                 i_tx_tdata,
  input  logic [LINE_BITS/8-1:0]                 i_tx_tkeep,
  input  logic                                   i_tx_tlast,
  input  logic [       CH_W-1:0]                 i_tx_tdest,
  output logic [     MAX_CH-1:0][TX_SPACE_W-1:0] o_tx_space,

  // transmit symbols
  output logic     o_tx_valid,
  input  logic     i_tx_ready,
  output sym_bus_t o_tx_sym,

  // registers
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  input  logic [APB_PROT_W-1:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq
);

  localparam int NUM_CH = SCHED_EN ? MAX_CH : 1;

  // ---------------------------------------------------------------------------
  // Configuration and status
  // ---------------------------------------------------------------------------
  cfg_t                                 cfg;
  map_e                                 map_eff;
  logic  [NUM_CH-1:0]                   rx_rst;
  logic  [NUM_CH-1:0]                   tx_rst;
  stat_t [NUM_CH-1:0]                   stat;
  logic  [NUM_CH-1:0]                   locked;
  logic  [NUM_CH-1:0]                   hist_valid;
  logic  [NUM_CH-1:0][HIST_SLOTS_W-1:0] hist_slots;
  logic                                 map_busy;

  assign map_eff = SCHED_EN ? cfg.map : MAP_1X400;
  assign rx_rst  = cfg.rx_rst[NUM_CH-1:0];
  assign tx_rst  = cfg.tx_rst[NUM_CH-1:0];

  // ---------------------------------------------------------------------------
  // Receive front end
  // ---------------------------------------------------------------------------
  logic                     dm_valid;
  llr_bus_t                 dm_llr;
  logic                     fr_valid;
  llr_bus_t                 fr_llr;
  rx_tag_t                  fr_tag;
  logic     [   NUM_CH-1:0] fr_lof;
  logic     [   NUM_CH-1:0] fr_lock;
  logic                     ch_valid;
  logic     [INFO_BITS-1:0] ch_info;
  rx_tag_t                  ch_tag;
  logic     [ PREFEC_W-1:0] ch_prefec;

  asb_demap u_demap (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (i_rx_valid),
    .i_sym    (i_rx_sym),
    .i_scale_x(cfg.scale_x),
    .i_scale_y(cfg.scale_y),
    .o_valid  (dm_valid),
    .o_llr    (dm_llr)
  );

  asb_frm_rx #(
    .NUM_CH(NUM_CH)
  ) u_frm_rx (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (dm_valid),
    .i_llr       (dm_llr),
    .i_map       (map_eff),
    .i_rx_rst    (rx_rst),
    .i_sync_thr  (cfg.sync_thr),
    .i_lock_cnt  (cfg.lock_cnt),
    .i_unlock_cnt(cfg.unlock_cnt),
    .o_valid     (fr_valid),
    .o_llr       (fr_llr),
    .o_tag       (fr_tag),
    .o_locked    (locked),
    .o_lof       (fr_lof),
    .o_lock      (fr_lock)
  );

  asb_chase #(
    .CHASE_EN(CHASE_EN)
  ) u_chase (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (fr_valid),
    .i_llr   (fr_llr),
    .i_tag   (fr_tag),
    .o_valid (ch_valid),
    .o_info  (ch_info),
    .o_tag   (ch_tag),
    .o_prefec(ch_prefec)
  );

  // ---------------------------------------------------------------------------
  // Staircase decoder
  // ---------------------------------------------------------------------------
  // row operations towards the memories
  logic                                                                    arr_tick;
  ch_t                                                                     arr_ch;
  logic    [       SLOT_W-1:0]                                             arr_slot;
  logic    [MAX_ROWS_TICK-1:0]                                             arr_row_valid;
  logic    [MAX_ROWS_TICK-1:0][                   ROW_W-1:0]               arr_row;
  logic    [MAX_ROWS_TICK-1:0][                ROW_BITS-1:0]               arr_data;
  logic    [MAX_ROWS_TICK-1:0]                                             arr_wr;
  logic    [MAX_ROWS_TICK-1:0]                                             arr_rd;
  rd_tag_t                                                                 arr_tag;

  // readout towards egress
  logic                                                                    rd_tick;
  ch_t                                                                     rd_ch;
  logic    [MAX_ROWS_TICK-1:0]                                             rd_valid;
  logic    [MAX_ROWS_TICK-1:0][                   ROW_W-1:0]               rd_row;
  logic    [MAX_ROWS_TICK-1:0][                ROW_BITS-1:0]               rd_data;
  logic    [MAX_ROWS_TICK-1:0][                ROW_BITS-1:0]               rd_tog;
  rd_tag_t                                                                 rd_tag;

  // channel state
  logic    [       NUM_CH-1:0]                                             cs_evt;
  logic    [       NUM_CH-1:0][                  SLOT_W-1:0]               cs_arr_blk;
  logic    [       NUM_CH-1:0][                SF_CNT_W-1:0]               cs_sf_cnt;
  epoch_t  [       NUM_CH-1:0]                                             cs_epoch;
  logic    [       NUM_CH-1:0][                  NBLK_W-1:0]               cs_nblk;
  logic    [       NUM_CH-1:0][asb_syn_pkg::EVT_TICKS_W-1:0]               cs_evt_ticks;
  logic    [       NUM_CH-1:0][               WIN_SLOTS-1:0][BLK_ROWS-1:0] cs_nz;

  // issue
  logic                                                                    iss_valid;
  iss_t                                                                    iss;
  logic    [        BANKS-1:0]                                             iss_lane_valid;
  logic    [        BANKS-1:0][                 CW_HI_W-1:0]               iss_lane_hi;
  logic    [       NUM_CH-1:0][                BLK_ROWS-1:0]               snap_zero;

  // syndrome read, pool input
  logic                                                                    sr_valid;
  iss_t                                                                    sr_iss;
  logic    [        BANKS-1:0]                                             sr_lane_valid;
  logic    [        BANKS-1:0][                 CW_HI_W-1:0]               sr_lane_hi;
  logic    [        BANKS-1:0][                   SYN_W-1:0]               sr_syn;

  // pool results
  logic                                                                    pr_valid;
  iss_t                                                                    pr_iss;
  logic    [        BANKS-1:0]                                             pr_lane_valid;
  logic    [        BANKS-1:0][                 CW_HI_W-1:0]               pr_lane_hi;
  logic    [        BANKS-1:0]                                             pr_accept;
  logic    [        BANKS-1:0]                                             pr_fail;
  logic    [        BANKS-1:0]                                             pr_reject;
  logic    [        BANKS-1:0][     asb_bch_pkg::NERR_W-1:0]               pr_nerr;
  logic    [        BANKS-1:0][                   BCH_T-1:0][   POS_W-1:0] pr_pos;

  // store operations
  logic    [        BANKS-1:0]                                             clr_valid;
  ch_t                                                                     clr_ch;
  logic    [       SLOT_W-1:0]                                             clr_slot;
  logic    [        BANKS-1:0][                 CW_HI_W-1:0]               clr_hi;
  logic    [       NUM_CH-1:0][                   BANKS-1:0]               upd_valid;
  logic    [       NUM_CH-1:0][                   BANKS-1:0][  SLOT_W-1:0] upd_slot;
  logic    [       NUM_CH-1:0][                   BANKS-1:0][ CW_HI_W-1:0] upd_hi;
  logic    [       NUM_CH-1:0][                   BANKS-1:0][   SYN_W-1:0] upd_val;

  // toggle read-modify-write
  logic    [       NUM_CH-1:0][                   BANKS-1:0]               tog_valid;
  logic    [       NUM_CH-1:0][                   BANKS-1:0]               tog_ready;
  logic    [       NUM_CH-1:0][                   BANKS-1:0][  SLOT_W-1:0] tog_slot;
  logic    [       NUM_CH-1:0][                   BANKS-1:0][ CW_HI_W-1:0] tog_hi;
  logic    [       NUM_CH-1:0][                   BANKS-1:0][ROW_BITS-1:0] tog_mask;

  // flip-path state towards the scheduler
  logic    [       NUM_CH-1:0][               WIN_SLOTS-1:0]               fl_busy;
  logic    [       NUM_CH-1:0][               WIN_SLOTS-1:0]               fl_pend;
  logic    [       NUM_CH-1:0]                                             fl_share_ok;
  logic    [       NUM_CH-1:0]                                             fl_stall;
  logic    [       NUM_CH-1:0][                   EVT_W-1:0]               fl_stale;
  logic    [       NUM_CH-1:0][                   EVT_W-1:0]               fl_tail_reject;
  logic    [       NUM_CH-1:0][                   EVT_W-1:0]               fl_dec_fail;
  logic    [       NUM_CH-1:0][                   EVT_W-1:0]               fl_late_reject;
  logic    [       NUM_CH-1:0]                                             fl_idle;

  // scheduler statistics
  logic    [       NUM_CH-1:0]                                             sc_used;
  logic    [       NUM_CH-1:0]                                             sc_lent;
  logic    [       NUM_CH-1:0]                                             sc_borrowed;
  logic    [       NUM_CH-1:0]                                             sc_abandon;

  asb_syn #(
    .NUM_CH(NUM_CH)
  ) u_syn (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (ch_valid),
    .i_info          (ch_info),
    .i_tag           (ch_tag),
    .i_rx_rst        (rx_rst),
    .o_arr_tick      (arr_tick),
    .o_arr_ch        (arr_ch),
    .o_arr_slot      (arr_slot),
    .o_arr_row_valid (arr_row_valid),
    .o_arr_row       (arr_row),
    .o_arr_data      (arr_data),
    .o_arr_wr        (arr_wr),
    .o_arr_rd        (arr_rd),
    .o_arr_tag       (arr_tag),
    .o_evt           (cs_evt),
    .o_arr_blk       (cs_arr_blk),
    .o_sf_cnt        (cs_sf_cnt),
    .o_epoch         (cs_epoch),
    .o_nblk          (cs_nblk),
    .o_evt_ticks     (cs_evt_ticks),
    .o_nz            (cs_nz),
    .i_iss_valid     (iss_valid),
    .i_iss           (iss),
    .i_iss_lane_valid(iss_lane_valid),
    .i_iss_lane_hi   (iss_lane_hi),
    .o_rd_valid      (sr_valid),
    .o_rd_iss        (sr_iss),
    .o_rd_lane_valid (sr_lane_valid),
    .o_rd_lane_hi    (sr_lane_hi),
    .o_rd_syn        (sr_syn),
    .i_clr_valid     (clr_valid),
    .i_clr_ch        (clr_ch),
    .i_clr_slot      (clr_slot),
    .i_clr_hi        (clr_hi),
    .i_upd_valid     (upd_valid),
    .i_upd_slot      (upd_slot),
    .i_upd_hi        (upd_hi),
    .i_upd_val       (upd_val)
  );

  asb_blk_mem #(
    .NUM_CH(NUM_CH)
  ) u_blk_mem (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_arr_tick     (arr_tick),
    .i_arr_ch       (arr_ch),
    .i_arr_slot     (arr_slot),
    .i_arr_row_valid(arr_row_valid),
    .i_arr_row      (arr_row),
    .i_arr_data     (arr_data),
    .i_arr_wr       (arr_wr),
    .i_arr_rd       (arr_rd),
    .i_arr_tag      (arr_tag),
    .o_rd_tick      (rd_tick),
    .o_rd_ch        (rd_ch),
    .o_rd_valid     (rd_valid),
    .o_rd_row       (rd_row),
    .o_rd_data      (rd_data),
    .o_rd_tog       (rd_tog),
    .o_rd_tag       (rd_tag),
    .i_tog_valid    (tog_valid),
    .o_tog_ready    (tog_ready),
    .i_tog_slot     (tog_slot),
    .i_tog_hi       (tog_hi),
    .i_tog_mask     (tog_mask)
  );

  asb_sched #(
    .NUM_CH  (NUM_CH),
    .SCHED_EN(SCHED_EN)
  ) u_sched (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_map           (map_eff),
    .i_evt           (cs_evt),
    .i_arr_blk       (cs_arr_blk),
    .i_sf_cnt        (cs_sf_cnt),
    .i_epoch         (cs_epoch),
    .i_nblk          (cs_nblk),
    .i_nz            (cs_nz),
    .i_busy          (fl_busy),
    .i_pend          (fl_pend),
    .i_share_ok      (fl_share_ok),
    .o_iss_valid     (iss_valid),
    .o_iss           (iss),
    .o_iss_lane_valid(iss_lane_valid),
    .o_iss_lane_hi   (iss_lane_hi),
    .o_snap_zero     (snap_zero),
    .o_used          (sc_used),
    .o_lent          (sc_lent),
    .o_borrowed      (sc_borrowed),
    .o_abandon       (sc_abandon),
    .o_hist_valid    (hist_valid),
    .o_hist_slots    (hist_slots)
  );

  asb_bch_pool #(
    .LANES (BANKS),
    .NUM_CH(NUM_CH)
  ) u_bch_pool (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (sr_valid),
    .i_iss       (sr_iss),
    .i_lane_valid(sr_lane_valid),
    .i_lane_hi   (sr_lane_hi),
    .i_syn       (sr_syn),
    .i_snap_zero (snap_zero),
    .o_valid     (pr_valid),
    .o_iss       (pr_iss),
    .o_lane_valid(pr_lane_valid),
    .o_lane_hi   (pr_lane_hi),
    .o_accept    (pr_accept),
    .o_fail      (pr_fail),
    .o_reject    (pr_reject),
    .o_nerr      (pr_nerr),
    .o_pos       (pr_pos)
  );

  asb_flip #(
    .NUM_CH(NUM_CH)
  ) u_flip (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_map           (map_eff),
    .i_epoch         (cs_epoch),
    .i_arr_blk       (cs_arr_blk),
    .i_sf_cnt        (cs_sf_cnt),
    .i_evt_ticks     (cs_evt_ticks),
    .i_iss_valid     (iss_valid),
    .i_iss           (iss),
    .i_res_valid     (pr_valid),
    .i_res_iss       (pr_iss),
    .i_res_lane_valid(pr_lane_valid),
    .i_res_lane_hi   (pr_lane_hi),
    .i_res_accept    (pr_accept),
    .i_res_fail      (pr_fail),
    .i_res_reject    (pr_reject),
    .i_res_nerr      (pr_nerr),
    .i_res_pos       (pr_pos),
    .o_clr_valid     (clr_valid),
    .o_clr_ch        (clr_ch),
    .o_clr_slot      (clr_slot),
    .o_clr_hi        (clr_hi),
    .o_upd_valid     (upd_valid),
    .o_upd_slot      (upd_slot),
    .o_upd_hi        (upd_hi),
    .o_upd_val       (upd_val),
    .o_tog_valid     (tog_valid),
    .i_tog_ready     (tog_ready),
    .o_tog_slot      (tog_slot),
    .o_tog_hi        (tog_hi),
    .o_tog_mask      (tog_mask),
    .o_busy          (fl_busy),
    .o_pend          (fl_pend),
    .o_share_ok      (fl_share_ok),
    .o_stall         (fl_stall),
    .o_stale         (fl_stale),
    .o_tail_reject   (fl_tail_reject),
    .o_dec_fail      (fl_dec_fail),
    .o_idle          (fl_idle),
    .o_late_reject   (fl_late_reject)
  );

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][CORR_W-1:0] eg_corrected;
  logic [NUM_CH-1:0]             eg_uncorr;
  logic [NUM_CH-1:0]             eg_drop;
  logic                          eg_map_busy;
  logic                          eg_tvalid;

  asb_egress #(
    .NUM_CH(NUM_CH)
  ) u_egress (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_map       (map_eff),
    .i_rx_rst    (rx_rst),
    .i_rd_tick   (rd_tick),
    .i_rd_ch     (rd_ch),
    .i_rd_valid  (rd_valid),
    .i_rd_row    (rd_row),
    .i_rd_data   (rd_data),
    .i_rd_tog    (rd_tog),
    .i_rd_tag    (rd_tag),
    .o_tvalid    (eg_tvalid),
    .i_tready    (i_rx_tready),
    .o_tdata     (o_rx_tdata),
    .o_tkeep     (o_rx_tkeep),
    .o_tlast     (o_rx_tlast),
    .o_tdest     (o_rx_tdest),
    .o_tuser     (o_rx_tuser),
    .o_corrected (eg_corrected),
    .o_uncorr_blk(eg_uncorr),
    .o_drop      (eg_drop),
    .o_map_busy  (eg_map_busy)
  );

  // A stream output is forced low by the reset input itself, so that no
  // beat leaves at an edge that resets the logic behind it.
  assign o_rx_tvalid = i_rst_n && eg_tvalid;

  // a map write also waits for the flip path to drain every channel
  assign map_busy = eg_map_busy || !(&fl_idle);

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0]                 tx_underrun;
  logic [NUM_CH-1:0]                 tx_discard;
  logic [NUM_CH-1:0][TX_SPACE_W-1:0] tx_space;
  logic                              tx_valid;

  asb_tx #(
    .NUM_CH(NUM_CH)
  ) u_tx (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_map     (map_eff),
    .i_tx_rst  (tx_rst),
    .i_tvalid  (i_tx_tvalid),
    .o_tready  (o_tx_tready),
    .i_tdata   (i_tx_tdata),
    .i_tkeep   (i_tx_tkeep),
    .i_tlast   (i_tx_tlast),
    .i_tdest   (i_tx_tdest),
    .o_space   (tx_space),
    .o_valid   (tx_valid),
    .i_ready   (i_tx_ready),
    .o_sym     (o_tx_sym),
    .o_underrun(tx_underrun),
    .o_discard (tx_discard)
  );

  // held low in core reset, as the receive stream
  assign o_tx_valid = i_rst_n && tx_valid;

  always_comb begin
    o_tx_space = '0;
    for (int c = 0; c < NUM_CH; c++) o_tx_space[c] = tx_space[c];
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // The pre-FEC increment is registered here so that the path from the
  // decoder's output registers ends in the top, not at the register file port.
  logic [NUM_CH-1:0][PREFEC_W-1:0] prefec_nxt;
  logic [NUM_CH-1:0][PREFEC_W-1:0] prefec_r;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      prefec_nxt[c] = (ch_valid && ch_tag.live && (ch_tag.ch == ch_t'(c))) ? ch_prefec : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefec_r <= '0;
    end else begin
      prefec_r <= prefec_nxt;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      stat[c]               = '0;
      stat[c].prefec        = prefec_r[c];
      stat[c].corrected     = eg_corrected[c];
      stat[c].uncorr_blk    = eg_uncorr[c];
      stat[c].slot_used     = sc_used[c];
      stat[c].slot_lent     = sc_lent[c];
      stat[c].slot_borrowed = sc_borrowed[c];
      stat[c].tail_reject   = fl_tail_reject[c];
      stat[c].dec_fail      = fl_dec_fail[c];
      stat[c].abandon       = sc_abandon[c];
      stat[c].late_reject   = fl_late_reject[c];
      stat[c].flip_stall    = fl_stall[c];
      stat[c].stale         = fl_stale[c];
      stat[c].egr_drop      = eg_drop[c];
      stat[c].tx_underrun   = tx_underrun[c];
      stat[c].tx_discard    = tx_discard[c];
      stat[c].lof           = fr_lof[c];
      stat[c].lock          = fr_lock[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  asb_csr #(
    .NUM_CH  (NUM_CH),
    .CHASE_EN(CHASE_EN),
    .SCHED_EN(SCHED_EN),
    .HIST_EN (HIST_EN)
  ) u_csr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pclk      (i_pclk),
    .i_presetn   (i_presetn),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .i_paddr     (i_paddr),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .i_pprot     (i_pprot),
    .o_prdata    (o_prdata),
    .o_pready    (o_pready),
    .o_pslverr   (o_pslverr),
    .o_cfg       (cfg),
    .i_stat      (stat),
    .i_locked    (locked),
    .i_hist_valid(hist_valid),
    .i_hist_slots(hist_slots),
    .i_map_busy  (map_busy),
    .o_irq       (o_irq)
  );

endmodule

// =============================================================================
// asb_inv_taps.sv : event buffers of asb_top for the invariant checkers
// =============================================================================

module asb_inv_taps
  import asb_pkg::*;
#(
    parameter int NUM_CH    = 1,
    parameter int NZ_W      = 1,
    parameter int TICK_W    = 1,
    parameter int UPD_LANES = 1,
    parameter int TOG_LANES = 1
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [NZ_W-1:0] i_nz,

    // syndrome stage
    input logic   [NUM_CH-1:0]             i_wipe,
    input epoch_t [NUM_CH-1:0]             i_epoch,
    input logic   [TICK_W-1:0]             i_tick,
    input logic                            i_arr_tick,
    input ch_t                             i_arr_ch,
    input logic   [NUM_CH-1:0]             i_evt,
    input logic   [NUM_CH-1:0][SLOT_W-1:0] i_arr_blk,

    // flip path state
    input logic [NUM_CH-1:0][5:0] i_late_reject,
    input logic [NUM_CH-1:0]      i_idle,

    // pool results
    input logic                                     i_res_valid,
    input iss_t                                     i_res_iss,
    input logic [BANKS-1:0]                         i_res_lane_valid,
    input logic [BANKS-1:0]                         i_res_accept,
    input logic [BANKS-1:0]                         i_res_fail,
    input logic [BANKS-1:0]                         i_res_reject,
    input logic [BANKS-1:0][CW_HI_W-1:0]            i_res_lane_hi,
    input logic [BANKS-1:0][        1:0]            i_res_nerr,
    input logic [BANKS-1:0][  BCH_T-1:0][POS_W-1:0] i_res_pos,

    // pool input
    input logic                          i_dec_valid,
    input iss_t                          i_dec_iss,
    input logic [BANKS-1:0]              i_dec_lane_valid,
    input logic [BANKS-1:0][CW_HI_W-1:0] i_dec_lane_hi,

    // own clears
    input logic [ BANKS-1:0]              i_clr_valid,
    input ch_t                            i_clr_ch,
    input logic [SLOT_W-1:0]              i_clr_slot,
    input logic [ BANKS-1:0][CW_HI_W-1:0] i_clr_hi,

    // crossing updates
    input logic [UPD_LANES-1:0]              i_upd_valid,
    input logic [UPD_LANES-1:0][ SLOT_W-1:0] i_upd_slot,
    input logic [UPD_LANES-1:0][CW_HI_W-1:0] i_upd_hi,
    input logic [UPD_LANES-1:0][  SYN_W-1:0] i_upd_val,

    // toggles
    input logic [TOG_LANES-1:0]               i_tog_valid,
    input logic [TOG_LANES-1:0]               i_tog_ready,
    input logic [TOG_LANES-1:0][  SLOT_W-1:0] i_tog_slot,
    input logic [TOG_LANES-1:0][ CW_HI_W-1:0] i_tog_hi,
    input logic [TOG_LANES-1:0][ROW_BITS-1:0] i_tog_mask,

    // readout
    input logic                                      i_rd_tick,
    input ch_t                                       i_rd_ch,
    input logic    [MAX_ROWS_TICK-1:0]               i_rd_valid,
    input logic    [MAX_ROWS_TICK-1:0][   ROW_W-1:0] i_rd_row,
    input logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_rd_tog,
    input rd_tag_t                                   i_rd_tag
);

  // ---------------------------------------------------------------------------
  // Buffer sizes
  // ---------------------------------------------------------------------------
  localparam int STAMP_W = 32;
  localparam int LANE_W = 8;
  localparam int NZ_DEPTH = 256;
  localparam int DEPTH = 256;
  localparam int LANE_DEPTH = 4096;
  localparam int NZ_AW = $clog2(NZ_DEPTH);
  localparam int AW = $clog2(DEPTH);
  localparam int LANE_AW = $clog2(LANE_DEPTH);
  localparam int ABANDON_CNT = 6;

  // ---------------------------------------------------------------------------
  // Records, cycle stamp in the low bits
  // ---------------------------------------------------------------------------
  localparam int ISS_W = $bits(iss_t);
  localparam int TAG_W = $bits(rd_tag_t);
  localparam int CTL_W = STAMP_W + 2 + NUM_CH + EPOCH_W * NUM_CH + TICK_W + 1 + CH_W + NUM_CH
      + SLOT_W * NUM_CH + 6 * NUM_CH + NUM_CH + 32 * NUM_CH;
  localparam int RES_W = STAMP_W + ISS_W + 4 * BANKS + CW_HI_W * BANKS + 2 * BANKS
      + BCH_T * POS_W * BANKS;
  localparam int DEC_W = STAMP_W + ISS_W + BANKS + CW_HI_W * BANKS;
  localparam int CLR_W = STAMP_W + BANKS + CH_W + SLOT_W + CW_HI_W * BANKS;
  localparam int UPD_W = STAMP_W + LANE_W + SLOT_W + CW_HI_W + SYN_W;
  localparam int TOG_W = STAMP_W + LANE_W + SLOT_W + CW_HI_W + ROW_BITS;
  localparam int RD_W = STAMP_W + CH_W + TAG_W + MAX_ROWS_TICK + MAX_ROWS_TICK * ROW_W
      + MAX_ROWS_TICK * ROW_BITS;

  logic [STAMP_W-1:0]       cycle_r;
  logic                     sync_r;
  logic [ NUM_CH-1:0][31:0] abandon;
  logic [  CTL_W-1:0]       ctl_rec;
  logic [  RES_W-1:0]       res_rec;
  logic [  DEC_W-1:0]       dec_rec;
  logic [  CLR_W-1:0]       clr_rec;
  logic [   RD_W-1:0]       rd_rec;

  // ABANDON counters, read where the register map reads them
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign abandon[c] = u_csr.g_ch[c].u_cnt.narrow_r[ABANDON_CNT];
  end

  assign ctl_rec = {
    abandon,
    i_idle,
    i_late_reject,
    i_arr_blk,
    i_evt,
    i_arr_ch,
    i_arr_tick,
    i_tick,
    i_epoch,
    i_wipe,
    i_rst_n,
    sync_r,
    cycle_r
  };
  assign res_rec = {
    i_res_pos,
    i_res_nerr,
    i_res_lane_hi,
    i_res_reject,
    i_res_fail,
    i_res_accept,
    i_res_lane_valid,
    i_res_iss,
    cycle_r
  };
  assign dec_rec = {i_dec_lane_hi, i_dec_lane_valid, i_dec_iss, cycle_r};
  assign clr_rec = {i_clr_hi, i_clr_slot, i_clr_ch, i_clr_valid, cycle_r};
  assign rd_rec = {i_rd_tog, i_rd_row, i_rd_valid, i_rd_tag, i_rd_ch, cycle_r};

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  // Every counter runs free and is never reset. The checkers take their
  // start values at their first clock edge, so no initial value matters.
  logic   [     NZ_W-1:0] nz_buf   [  NZ_DEPTH];
  logic   [    CTL_W-1:0] ctl_buf  [     DEPTH];
  logic   [    RES_W-1:0] res_buf  [     DEPTH];
  logic   [    DEC_W-1:0] dec_buf  [     DEPTH];
  logic   [    CLR_W-1:0] clr_buf  [     DEPTH];
  logic   [     RD_W-1:0] rd_buf   [     DEPTH];
  logic   [    UPD_W-1:0] upd_buf  [LANE_DEPTH];
  logic   [    TOG_W-1:0] tog_buf  [LANE_DEPTH];
  logic   [         31:0] ctl_wr_r;
  logic   [         31:0] res_wr_r;
  logic   [         31:0] dec_wr_r;
  logic   [         31:0] clr_wr_r;
  logic   [         31:0] rd_wr_r;
  logic   [         31:0] upd_wr_r;
  logic   [         31:0] tog_wr_r;

  // ---------------------------------------------------------------------------
  // Wake of the checkers
  // ---------------------------------------------------------------------------
  // The checkers count edges of the top clock and read nothing here between
  // their wakes, because the first read below the top ports after a clock
  // edge costs the simulator's fast program about 11 ms. sync_r marks the
  // cycle after a block event, in which they must have woken.
  logic   [   NUM_CH-1:0] evt_d1_r;
  logic   [   NUM_CH-1:0] evt_d2_r;
  logic   [   NUM_CH-1:0] evt_d3_r;
  logic   [   NUM_CH-1:0] evt_d4_r;

  // ---------------------------------------------------------------------------
  // Control word, kept where it changes or carries a pulse
  // ---------------------------------------------------------------------------
  logic                   rst_n_r;
  epoch_t [   NUM_CH-1:0] epoch_r;
  logic   [   NUM_CH-1:0] idle_r;
  logic                   ctl_any;
  logic   [TOG_LANES-1:0] tog_acc;

  assign ctl_any = sync_r || (|evt_d4_r) || !i_rst_n || (i_rst_n != rst_n_r)
                   || (i_epoch != epoch_r) || (i_idle != idle_r) || (|i_wipe) || i_arr_tick
                   || (|i_evt) || (|i_late_reject);
  assign tog_acc = i_tog_valid & i_tog_ready;

  always_ff @(posedge i_clk) begin
    cycle_r                    <= cycle_r + 1'b1;
    nz_buf[cycle_r[NZ_AW-1:0]] <= i_nz;
    rst_n_r                    <= i_rst_n;
    epoch_r                    <= i_epoch;
    idle_r                     <= i_idle;
    evt_d1_r                   <= i_evt;
    evt_d2_r                   <= evt_d1_r;
    evt_d3_r                   <= evt_d2_r;
    evt_d4_r                   <= evt_d3_r;
    sync_r                     <= |i_evt;

    if (ctl_any) begin
      ctl_buf[ctl_wr_r[AW-1:0]] <= ctl_rec;
      ctl_wr_r <= ctl_wr_r + 1'b1;
    end
    if (i_res_valid) begin
      res_buf[res_wr_r[AW-1:0]] <= res_rec;
      res_wr_r <= res_wr_r + 1'b1;
    end
    if (i_dec_valid) begin
      dec_buf[dec_wr_r[AW-1:0]] <= dec_rec;
      dec_wr_r <= dec_wr_r + 1'b1;
    end
    if (|i_clr_valid) begin
      clr_buf[clr_wr_r[AW-1:0]] <= clr_rec;
      clr_wr_r <= clr_wr_r + 1'b1;
    end
    if (i_rd_tick && (|i_rd_valid)) begin
      rd_buf[rd_wr_r[AW-1:0]] <= rd_rec;
      rd_wr_r <= rd_wr_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane records, lowest lane first
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    automatic logic [31:0] next = upd_wr_r;
    for (int k = 0; k < UPD_LANES; k++) begin
      if (i_upd_valid[k]) begin
        upd_buf[next[LANE_AW-1:0]] <= {
          i_upd_val[k], i_upd_hi[k], i_upd_slot[k], LANE_W'(k), cycle_r
        };
        next = next + 1'b1;
      end
    end
    upd_wr_r <= next;
  end

  always_ff @(posedge i_clk) begin
    automatic logic [31:0] next = tog_wr_r;
    for (int k = 0; k < TOG_LANES; k++) begin
      if (tog_acc[k]) begin
        tog_buf[next[LANE_AW-1:0]] <= {
          i_tog_mask[k], i_tog_hi[k], i_tog_slot[k], LANE_W'(k), cycle_r
        };
        next = next + 1'b1;
      end
    end
    tog_wr_r <= next;
  end

endmodule

bind asb_top asb_inv_taps #(
    .NUM_CH   (NUM_CH),
    .NZ_W     ($bits(u_syn.o_nz)),
    .TICK_W   ($bits(u_syn.sy_tick)),
    .UPD_LANES($bits(u_syn.i_upd_valid)),
    .TOG_LANES($bits(u_blk_mem.i_tog_valid))
) u_inv_taps (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_nz            (u_syn.o_nz),
    .i_wipe          (u_syn.wipe),
    .i_epoch         (u_syn.o_epoch),
    .i_tick          (u_syn.sy_tick),
    .i_arr_tick      (u_syn.o_arr_tick),
    .i_arr_ch        (u_syn.o_arr_ch),
    .i_evt           (u_syn.o_evt),
    .i_arr_blk       (u_syn.o_arr_blk),
    .i_late_reject   (u_flip.o_late_reject),
    .i_idle          (u_flip.o_idle),
    .i_res_valid     (u_bch_pool.o_valid),
    .i_res_iss       (u_bch_pool.o_iss),
    .i_res_lane_valid(u_bch_pool.o_lane_valid),
    .i_res_accept    (u_bch_pool.o_accept),
    .i_res_fail      (u_bch_pool.o_fail),
    .i_res_reject    (u_bch_pool.o_reject),
    .i_res_lane_hi   (u_bch_pool.o_lane_hi),
    .i_res_nerr      (u_bch_pool.o_nerr),
    .i_res_pos       (u_bch_pool.o_pos),
    .i_dec_valid     (u_bch_pool.i_valid),
    .i_dec_iss       (u_bch_pool.i_iss),
    .i_dec_lane_valid(u_bch_pool.i_lane_valid),
    .i_dec_lane_hi   (u_bch_pool.i_lane_hi),
    .i_clr_valid     (u_syn.i_clr_valid),
    .i_clr_ch        (u_syn.i_clr_ch),
    .i_clr_slot      (u_syn.i_clr_slot),
    .i_clr_hi        (u_syn.i_clr_hi),
    .i_upd_valid     (u_syn.i_upd_valid),
    .i_upd_slot      (u_syn.i_upd_slot),
    .i_upd_hi        (u_syn.i_upd_hi),
    .i_upd_val       (u_syn.i_upd_val),
    .i_tog_valid     (u_blk_mem.i_tog_valid),
    .i_tog_ready     (u_blk_mem.o_tog_ready),
    .i_tog_slot      (u_blk_mem.i_tog_slot),
    .i_tog_hi        (u_blk_mem.i_tog_hi),
    .i_tog_mask      (u_blk_mem.i_tog_mask),
    .i_rd_tick       (u_blk_mem.o_rd_tick),
    .i_rd_ch         (u_blk_mem.o_rd_ch),
    .i_rd_valid      (u_blk_mem.o_rd_valid),
    .i_rd_row        (u_blk_mem.o_rd_row),
    .i_rd_tog        (u_blk_mem.o_rd_tog),
    .i_rd_tag        (u_blk_mem.o_rd_tag)
);

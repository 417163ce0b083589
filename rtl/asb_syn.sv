// =============================================================================
// asb_syn.sv : row assembly, arrival syndromes and syndrome store
// =============================================================================

module asb_syn
  import asb_pkg::*;
  import asb_syn_pkg::*;
#(
  parameter int NUM_CH      = MAX_CH,
  parameter int BUILT_BANKS = BANKS
) (
  input logic i_clk,
  input logic i_rst_n,

  // Chase output
  input logic                    i_valid,
  input logic    [INFO_BITS-1:0] i_info,
  input rx_tag_t                 i_tag,
  input logic    [   NUM_CH-1:0] i_rx_rst,

  // row operations towards the memories
  output logic                                      o_arr_tick,
  output ch_t                                       o_arr_ch,
  output logic    [       SLOT_W-1:0]               o_arr_slot,
  output logic    [MAX_ROWS_TICK-1:0]               o_arr_row_valid,
  output logic    [MAX_ROWS_TICK-1:0][   ROW_W-1:0] o_arr_row,
  output logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] o_arr_data,
  output logic    [MAX_ROWS_TICK-1:0]               o_arr_wr,
  output logic    [MAX_ROWS_TICK-1:0]               o_arr_rd,
  output rd_tag_t                                   o_arr_tag,

  // channel state
  output logic   [NUM_CH-1:0]                                o_evt,
  output logic   [NUM_CH-1:0][     SLOT_W-1:0]               o_arr_blk,
  output logic   [NUM_CH-1:0][   SF_CNT_W-1:0]               o_sf_cnt,
  output epoch_t [NUM_CH-1:0]                                o_epoch,
  output logic   [NUM_CH-1:0][     NBLK_W-1:0]               o_nblk,
  output logic   [NUM_CH-1:0][EVT_TICKS_W-1:0]               o_evt_ticks,
  output logic   [NUM_CH-1:0][  WIN_SLOTS-1:0][BLK_ROWS-1:0] o_nz,

  // issue read
  input  logic                          i_iss_valid,
  input  iss_t                          i_iss,
  input  logic [BANKS-1:0]              i_iss_lane_valid,
  input  logic [BANKS-1:0][CW_HI_W-1:0] i_iss_lane_hi,
  output logic                          o_rd_valid,
  output iss_t                          o_rd_iss,
  output logic [BANKS-1:0]              o_rd_lane_valid,
  output logic [BANKS-1:0][CW_HI_W-1:0] o_rd_lane_hi,
  output logic [BANKS-1:0][  SYN_W-1:0] o_rd_syn,

  // own clears
  input logic [ BANKS-1:0]              i_clr_valid,
  input ch_t                            i_clr_ch,
  input logic [SLOT_W-1:0]              i_clr_slot,
  input logic [ BANKS-1:0][CW_HI_W-1:0] i_clr_hi,

  // crossing updates, one per channel and bank
  input logic [NUM_CH-1:0][BANKS-1:0]              i_upd_valid,
  input logic [NUM_CH-1:0][BANKS-1:0][ SLOT_W-1:0] i_upd_slot,
  input logic [NUM_CH-1:0][BANKS-1:0][CW_HI_W-1:0] i_upd_hi,
  input logic [NUM_CH-1:0][BANKS-1:0][  SYN_W-1:0] i_upd_val
);

  // ---------------------------------------------------------------------------
  // Row emission
  // ---------------------------------------------------------------------------
  syn_tick_t                                    em_tick;
  logic      [MAX_ROWS_TICK-1:0][ ROW_BITS-1:0] em_rows;
  acc_ctl_t  [        BANKS-1:0]                em_acc;
  store_op_t [       NUM_CH-1:0]                em_op;
  logic      [       NUM_CH-1:0][WIN_SLOTS-1:0] nzany;

  asb_syn_emit #(
    .NUM_CH     (NUM_CH),
    .BUILT_BANKS(BUILT_BANKS)
  ) u_emit (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_valid),
    .i_info  (i_info),
    .i_tag   (i_tag),
    .i_rx_rst(i_rx_rst),
    .i_nzany (nzany),
    .o_tick  (em_tick),
    .o_rows  (em_rows),
    .o_acc   (em_acc),
    .o_op    (em_op)
  );

  always_comb begin
    o_arr_tick      = em_tick.valid;
    o_arr_ch        = em_tick.ch;
    o_arr_slot      = em_tick.slot;
    o_arr_row_valid = em_tick.row_valid;
    o_arr_row       = em_tick.row;
    o_arr_data      = em_rows;
    o_arr_wr        = em_tick.row_valid & {MAX_ROWS_TICK{em_tick.wr}};
    o_arr_rd        = em_tick.row_valid & {MAX_ROWS_TICK{em_tick.rd}};
    o_arr_tag       = em_tick.tag;
  end

  // ---------------------------------------------------------------------------
  // Arrival syndromes
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  syn_tick_t                                sy_tick;  // rows and tag unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [MAX_ROWS_TICK-1:0][SYN_W-1:0] em_syn;

  asb_syn_calc u_calc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_tick (em_tick),
    .i_rows (em_rows),
    .o_syn  (em_syn),
    .o_tick (sy_tick)
  );

  // restart wipes of the syndrome stage, checked against the bank copies
  logic [NUM_CH-1:0] wipe;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) wipe[c] = sy_tick.valid && sy_tick.wipe && (sy_tick.ch == ch_t'(c));
  end

  // ---------------------------------------------------------------------------
  // Syndrome store
  // ---------------------------------------------------------------------------
  asb_syn_store #(
    .NUM_CH     (NUM_CH),
    .BUILT_BANKS(BUILT_BANKS)
  ) u_store (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tick          (em_tick),
    .i_syn           (em_syn),
    .i_wipe          (wipe),
    .i_acc           (em_acc),
    .i_op            (em_op),
    .i_acc_rows      (em_rows),
    .i_iss_valid     (i_iss_valid),
    .i_iss           (i_iss),
    .i_iss_lane_valid(i_iss_lane_valid),
    .i_iss_lane_hi   (i_iss_lane_hi),
    .o_rd_valid      (o_rd_valid),
    .o_rd_iss        (o_rd_iss),
    .o_rd_lane_valid (o_rd_lane_valid),
    .o_rd_lane_hi    (o_rd_lane_hi),
    .o_rd_syn        (o_rd_syn),
    .i_clr_valid     (i_clr_valid),
    .i_clr_ch        (i_clr_ch),
    .i_clr_slot      (i_clr_slot),
    .i_clr_hi        (i_clr_hi),
    .i_upd_valid     (i_upd_valid),
    .i_upd_slot      (i_upd_slot),
    .i_upd_hi        (i_upd_hi),
    .i_upd_val       (i_upd_val),
    .o_nz            (o_nz),
    .o_nzany         (nzany)
  );

  // ---------------------------------------------------------------------------
  // Channel state, in step with the store
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt       <= '0;
      o_arr_blk   <= '0;
      o_sf_cnt    <= '0;
      o_epoch     <= '0;
      o_nblk      <= '0;
      o_evt_ticks <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        o_evt[c] <= sy_tick.valid && sy_tick.evt && (sy_tick.ch == ch_t'(c));
        if (sy_tick.valid && (sy_tick.ch == ch_t'(c))) begin
          o_arr_blk[c]   <= sy_tick.arr_blk;
          o_sf_cnt[c]    <= sy_tick.sf_cnt;
          o_epoch[c]     <= sy_tick.epoch;
          o_nblk[c]      <= sy_tick.nblk;
          o_evt_ticks[c] <= sy_tick.evt_ticks;
        end
        if (i_rx_rst[c]) o_nblk[c] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [MAX_ROWS_TICK-1:0][BANKS-1:0] lane_bank_hit;

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        lane_bank_hit[k][b] = sy_tick.valid && sy_tick.wr && sy_tick.row_valid[k] && (sy_tick.bank[k] == CW_BANK_W'(b));
      end
    end
  end

  // the rows of one tick are consecutive, so they fall in distinct banks
  a_arr_bank_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane_bank_hit[0] & lane_bank_hit[1]) | (lane_bank_hit[0] & lane_bank_hit[2])
     | (lane_bank_hit[1] & lane_bank_hit[2])) == '0);

  a_arr_rows_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arr_tick |-> (o_arr_row_valid == 3'b000) || (o_arr_row_valid == 3'b001)
                   || (o_arr_row_valid == 3'b011) || (o_arr_row_valid == 3'b111));

  a_arr_rows_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arr_tick && o_arr_row_valid[MAX_ROWS_TICK-1] |-> (o_arr_row[MAX_ROWS_TICK-1] < ROW_W'(BLK_ROWS)));
`endif

endmodule

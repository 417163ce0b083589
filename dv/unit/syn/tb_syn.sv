// =============================================================================
// tb_syn.sv : arrival and memory test harness
// =============================================================================

module tb_syn
  import asb_pkg::*;
  import asb_syn_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,

  // Chase output
  input  logic                                       i_valid,
  input  logic [INFO_BITS-1:0]                       i_info,
  input  logic                                       i_tag_live,
  input  logic [CH_W-1:0]                            i_tag_ch,
  input  logic [SF_POS_W-1:0]                        i_tag_sf_pos,
  input  logic [EPOCH_W-1:0]                         i_tag_epoch,
  input  logic [NUM_CH-1:0]                          i_rx_rst,

  // arrival rows
  output logic                                       o_arr_tick,
  output logic [CH_W-1:0]                            o_arr_ch,
  output logic [SLOT_W-1:0]                          o_arr_slot,
  output logic [MAX_ROWS_TICK-1:0]                   o_arr_row_valid,
  output logic [MAX_ROWS_TICK*ROW_W-1:0]             o_arr_row,
  output logic [MAX_ROWS_TICK*ROW_BITS-1:0]          o_arr_data,
  output logic [MAX_ROWS_TICK-1:0]                   o_arr_wr,
  output logic [MAX_ROWS_TICK-1:0]                   o_arr_rd,
  output logic [$bits(rd_tag_t)-1:0]                 o_arr_tag,

  // channel state
  output logic [NUM_CH-1:0]                          o_evt,
  output logic [NUM_CH*SLOT_W-1:0]                   o_arr_blk,
  output logic [NUM_CH*2-1:0]                        o_sf_cnt,
  output logic [NUM_CH*EPOCH_W-1:0]                  o_epoch,
  output logic [NUM_CH*3-1:0]                        o_nblk,
  output logic [NUM_CH*EVT_TICKS_W-1:0]              o_evt_ticks,
  output logic [NUM_CH*WIN_SLOTS*BLK_ROWS-1:0]       o_nz,

  // store read
  input  logic                                       i_iss_valid,
  input  logic [CH_W-1:0]                            i_iss_ch,
  input  logic [SLOT_W-1:0]                          i_iss_slot,
  input  logic [BANKS-1:0]                           i_iss_lane_valid,
  input  logic [BANKS*CW_HI_W-1:0]                   i_iss_lane_hi,
  output logic                                       o_srd_valid,
  output logic [CH_W-1:0]                            o_srd_ch,
  output logic [SLOT_W-1:0]                          o_srd_slot,
  output logic [BANKS-1:0]                           o_srd_lane_valid,
  output logic [BANKS*CW_HI_W-1:0]                   o_srd_lane_hi,
  output logic [BANKS*SYN_W-1:0]                     o_srd_syn,

  // own clears
  input  logic [BANKS-1:0]                           i_clr_valid,
  input  logic [CH_W-1:0]                            i_clr_ch,
  input  logic [SLOT_W-1:0]                          i_clr_slot,
  input  logic [BANKS*CW_HI_W-1:0]                   i_clr_hi,

  // crossing updates
  input  logic [NUM_CH*BANKS-1:0]                    i_upd_valid,
  input  logic [NUM_CH*BANKS*SLOT_W-1:0]             i_upd_slot,
  input  logic [NUM_CH*BANKS*CW_HI_W-1:0]            i_upd_hi,
  input  logic [NUM_CH*BANKS*SYN_W-1:0]              i_upd_val,

  // readout
  output logic                                       o_rd_tick,
  output logic [CH_W-1:0]                            o_rd_ch,
  output logic [MAX_ROWS_TICK-1:0]                   o_rd_valid,
  output logic [MAX_ROWS_TICK*ROW_W-1:0]             o_rd_row,
  output logic [MAX_ROWS_TICK*ROW_BITS-1:0]          o_rd_data,
  output logic [MAX_ROWS_TICK*ROW_BITS-1:0]          o_rd_tog,
  output logic [$bits(rd_tag_t)-1:0]                 o_rd_tag,

  // toggle read-modify-write
  input  logic [NUM_CH*BANKS-1:0]                    i_tog_valid,
  output logic [NUM_CH*BANKS-1:0]                    o_tog_ready,
  input  logic [NUM_CH*BANKS*SLOT_W-1:0]             i_tog_slot,
  input  logic [NUM_CH*BANKS*CW_HI_W-1:0]            i_tog_hi,
  input  logic [NUM_CH*BANKS*ROW_BITS-1:0]           i_tog_mask,

  // arrival operations driven straight into the block memory
  input  logic                                       i_mem_direct,
  input  logic                                       i_mem_tick,
  input  logic [CH_W-1:0]                            i_mem_ch,
  input  logic [SLOT_W-1:0]                          i_mem_slot,
  input  logic [MAX_ROWS_TICK-1:0]                   i_mem_row_valid,
  input  logic [MAX_ROWS_TICK*ROW_W-1:0]             i_mem_row,
  input  logic [MAX_ROWS_TICK*ROW_BITS-1:0]          i_mem_data,
  input  logic [MAX_ROWS_TICK-1:0]                   i_mem_wr,
  input  logic [MAX_ROWS_TICK-1:0]                   i_mem_rd,
  input  logic [$bits(rd_tag_t)-1:0]                 i_mem_tag
);

  // Every input is registered once, so a write from the testbench reaches the
  // design at one clock edge instead of rippling through it on each write.
  logic                                          rst_n_q;
  logic                                          valid_q;
  logic [INFO_BITS-1:0]                          info_q;
  logic                                          tag_live_q;
  logic [CH_W-1:0]                               tag_ch_q;
  logic [SF_POS_W-1:0]                           tag_sf_pos_q;
  logic [EPOCH_W-1:0]                            tag_epoch_q;
  logic [NUM_CH-1:0]                             rx_rst_q;
  logic                                          iss_valid_q;
  logic [CH_W-1:0]                               iss_ch_q;
  logic [SLOT_W-1:0]                             iss_slot_q;
  logic [BANKS-1:0]                              iss_lane_valid_q;
  logic [BANKS*CW_HI_W-1:0]                      iss_lane_hi_q;
  logic [BANKS-1:0]                              clr_valid_q;
  logic [CH_W-1:0]                               clr_ch_q;
  logic [SLOT_W-1:0]                             clr_slot_q;
  logic [BANKS*CW_HI_W-1:0]                      clr_hi_q;
  logic [NUM_CH*BANKS-1:0]                       upd_valid_q;
  logic [NUM_CH*BANKS*SLOT_W-1:0]                upd_slot_q;
  logic [NUM_CH*BANKS*CW_HI_W-1:0]               upd_hi_q;
  logic [NUM_CH*BANKS*SYN_W-1:0]                 upd_val_q;
  logic [NUM_CH*BANKS-1:0]                       tog_valid_q;
  logic [NUM_CH*BANKS*SLOT_W-1:0]                tog_slot_q;
  logic [NUM_CH*BANKS*CW_HI_W-1:0]               tog_hi_q;
  logic [NUM_CH*BANKS*ROW_BITS-1:0]              tog_mask_q;
  logic                                          mem_direct_q;
  logic                                          mem_tick_q;
  logic [CH_W-1:0]                               mem_ch_q;
  logic [SLOT_W-1:0]                             mem_slot_q;
  logic [MAX_ROWS_TICK-1:0]                      mem_row_valid_q;
  logic [MAX_ROWS_TICK*ROW_W-1:0]                mem_row_q;
  logic [MAX_ROWS_TICK*ROW_BITS-1:0]             mem_data_q;
  logic [MAX_ROWS_TICK-1:0]                      mem_wr_q;
  logic [MAX_ROWS_TICK-1:0]                      mem_rd_q;
  logic [$bits(rd_tag_t)-1:0]                    mem_tag_q;

  // the reset also acts at once, so a random start state never looks out of reset
  logic rst_n;

  assign rst_n = rst_n_q && i_rst_n;

  always_ff @(posedge i_clk) begin
    rst_n_q              <= i_rst_n;
    valid_q              <= i_valid;
    info_q               <= i_info;
    tag_live_q           <= i_tag_live;
    tag_ch_q             <= i_tag_ch;
    tag_sf_pos_q         <= i_tag_sf_pos;
    tag_epoch_q          <= i_tag_epoch;
    rx_rst_q             <= i_rx_rst;
    iss_valid_q          <= i_iss_valid;
    iss_ch_q             <= i_iss_ch;
    iss_slot_q           <= i_iss_slot;
    iss_lane_valid_q     <= i_iss_lane_valid;
    iss_lane_hi_q        <= i_iss_lane_hi;
    clr_valid_q          <= i_clr_valid;
    clr_ch_q             <= i_clr_ch;
    clr_slot_q           <= i_clr_slot;
    clr_hi_q             <= i_clr_hi;
    upd_valid_q          <= i_upd_valid;
    upd_slot_q           <= i_upd_slot;
    upd_hi_q             <= i_upd_hi;
    upd_val_q            <= i_upd_val;
    tog_valid_q          <= i_tog_valid;
    tog_slot_q           <= i_tog_slot;
    tog_hi_q             <= i_tog_hi;
    tog_mask_q           <= i_tog_mask;
    mem_direct_q         <= i_mem_direct;
    mem_tick_q           <= i_mem_tick;
    mem_ch_q             <= i_mem_ch;
    mem_slot_q           <= i_mem_slot;
    mem_row_valid_q      <= i_mem_row_valid;
    mem_row_q            <= i_mem_row;
    mem_data_q           <= i_mem_data;
    mem_wr_q             <= i_mem_wr;
    mem_rd_q             <= i_mem_rd;
    mem_tag_q            <= i_mem_tag;
  end

  rx_tag_t                                      tag;
  iss_t                                         iss;
  iss_t                                         srd_iss;
  rd_tag_t                                      arr_tag;
  rd_tag_t                                      rd_tag;
  logic                                         arr_tick;
  ch_t                                          arr_ch;
  logic [SLOT_W-1:0]                            arr_slot;
  logic [MAX_ROWS_TICK-1:0]                     arr_row_valid;
  logic [MAX_ROWS_TICK-1:0][ROW_W-1:0]          arr_row;
  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0]       arr_data;
  logic [MAX_ROWS_TICK-1:0]                     arr_wr;
  logic [MAX_ROWS_TICK-1:0]                     arr_rd;
  ch_t                                          rd_ch;
  logic [MAX_ROWS_TICK-1:0][ROW_W-1:0]          rd_row;
  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0]       rd_data;
  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0]       rd_tog;
  epoch_t [NUM_CH-1:0]                          epoch;

  // block memory arrival port, from asb_syn or from the testbench
  logic                                         mem_tick;
  ch_t                                          mem_ch;
  logic [SLOT_W-1:0]                            mem_slot;
  logic [MAX_ROWS_TICK-1:0]                     mem_row_valid;
  logic [MAX_ROWS_TICK-1:0][ROW_W-1:0]          mem_row;
  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0]       mem_data;
  logic [MAX_ROWS_TICK-1:0]                     mem_wr;
  logic [MAX_ROWS_TICK-1:0]                     mem_rd;
  rd_tag_t                                      mem_tag;

  always_comb begin
    tag        = '0;
    tag.live   = tag_live_q;
    tag.ch     = tag_ch_q;
    tag.sf_pos = tag_sf_pos_q;
    tag.epoch  = tag_epoch_q;
    iss        = '0;
    iss.ch     = iss_ch_q;
    iss.slot   = iss_slot_q;
  end

  asb_syn #(
    .NUM_CH (NUM_CH)
  ) u_syn (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_valid          (valid_q),
    .i_info           (info_q),
    .i_tag            (tag),
    .i_rx_rst         (rx_rst_q),
    .o_arr_tick       (arr_tick),
    .o_arr_ch         (arr_ch),
    .o_arr_slot       (arr_slot),
    .o_arr_row_valid  (arr_row_valid),
    .o_arr_row        (arr_row),
    .o_arr_data       (arr_data),
    .o_arr_wr         (arr_wr),
    .o_arr_rd         (arr_rd),
    .o_arr_tag        (arr_tag),
    .o_evt            (o_evt),
    .o_arr_blk        (o_arr_blk),
    .o_sf_cnt         (o_sf_cnt),
    .o_epoch          (epoch),
    .o_nblk           (o_nblk),
    .o_evt_ticks      (o_evt_ticks),
    .o_nz             (o_nz),
    .i_iss_valid      (iss_valid_q),
    .i_iss            (iss),
    .i_iss_lane_valid (iss_lane_valid_q),
    .i_iss_lane_hi    (iss_lane_hi_q),
    .o_rd_valid       (o_srd_valid),
    .o_rd_iss         (srd_iss),
    .o_rd_lane_valid  (o_srd_lane_valid),
    .o_rd_lane_hi     (o_srd_lane_hi),
    .o_rd_syn         (o_srd_syn),
    .i_clr_valid      (clr_valid_q),
    .i_clr_ch         (clr_ch_q),
    .i_clr_slot       (clr_slot_q),
    .i_clr_hi         (clr_hi_q),
    .i_upd_valid      (upd_valid_q),
    .i_upd_slot       (upd_slot_q),
    .i_upd_hi         (upd_hi_q),
    .i_upd_val        (upd_val_q)
  );

  always_comb begin
    if (mem_direct_q) begin
      mem_tick      = mem_tick_q;
      mem_ch        = ch_t'(mem_ch_q);
      mem_slot      = mem_slot_q;
      mem_row_valid = mem_row_valid_q;
      mem_row       = mem_row_q;
      mem_data      = mem_data_q;
      mem_wr        = mem_wr_q;
      mem_rd        = mem_rd_q;
      mem_tag       = rd_tag_t'(mem_tag_q);
    end else begin
      mem_tick      = arr_tick;
      mem_ch        = arr_ch;
      mem_slot      = arr_slot;
      mem_row_valid = arr_row_valid;
      mem_row       = arr_row;
      mem_data      = arr_data;
      mem_wr        = arr_wr;
      mem_rd        = arr_rd;
      mem_tag       = arr_tag;
    end
  end

  asb_blk_mem #(
    .NUM_CH (NUM_CH)
  ) u_blk_mem (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_arr_tick      (mem_tick),
    .i_arr_ch        (mem_ch),
    .i_arr_slot      (mem_slot),
    .i_arr_row_valid (mem_row_valid),
    .i_arr_row       (mem_row),
    .i_arr_data      (mem_data),
    .i_arr_wr        (mem_wr),
    .i_arr_rd        (mem_rd),
    .i_arr_tag       (mem_tag),
    .o_rd_tick       (o_rd_tick),
    .o_rd_ch         (rd_ch),
    .o_rd_valid      (o_rd_valid),
    .o_rd_row        (rd_row),
    .o_rd_data       (rd_data),
    .o_rd_tog        (rd_tog),
    .o_rd_tag        (rd_tag),
    .i_tog_valid     (tog_valid_q),
    .o_tog_ready     (o_tog_ready),
    .i_tog_slot      (tog_slot_q),
    .i_tog_hi        (tog_hi_q),
    .i_tog_mask      (tog_mask_q)
  );

  assign o_arr_tick      = arr_tick;
  assign o_arr_ch        = arr_ch;
  assign o_arr_slot      = arr_slot;
  assign o_arr_row_valid = arr_row_valid;
  assign o_arr_row       = arr_row;
  assign o_arr_data      = arr_data;
  assign o_arr_wr        = arr_wr;
  assign o_arr_rd        = arr_rd;
  assign o_arr_tag       = arr_tag;
  assign o_epoch         = epoch;
  assign o_srd_ch        = srd_iss.ch;
  assign o_srd_slot      = srd_iss.slot;
  assign o_rd_ch         = rd_ch;
  assign o_rd_row        = rd_row;
  assign o_rd_data       = rd_data;
  assign o_rd_tog        = rd_tog;
  assign o_rd_tag        = rd_tag;

endmodule

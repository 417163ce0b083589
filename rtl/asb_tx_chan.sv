// =============================================================================
// asb_tx_chan.sv : one transmit channel, buffer to row group buffer
// =============================================================================

module asb_tx_chan
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int CH         = 0,
  parameter int LANES      = ch_lanes(CH),
  parameter int LINES      = ch_lines(CH),
  parameter int REM_SLICES = ROW_BITS / REM_COLS
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_active,
  input map_e i_map,

  // ingress
  input  logic                   i_accept,
  input  logic                   i_wr_valid,
  input  logic [2*LINE_BITS-1:0] i_wr_win,
  input  logic [      OFF_W-1:0] i_wr_fill,
  input  logic [      CNT_W-1:0] i_wr_cnt,
  output logic [    SPACE_W-1:0] o_space,
  output logic                   o_room,

  // line cycles
  input  logic [CAL_SLOT_W-1:0] i_cal_slot,
  input  logic                  i_fire,
  output logic                  o_can_fire,
  output logic                  o_live,
  output logic [ INFO_BITS-1:0] o_cyc,

  output logic o_underrun
);

  localparam int AVL_W = 12;
  localparam int WIN_W = LANES * ROW_INFO;

  // ---------------------------------------------------------------------------
  // Client buffer
  // ---------------------------------------------------------------------------
  logic [ AVL_W-1:0] avail;
  logic [ WIN_W-1:0] win;
  logic              take;
  logic [WOFF_W-1:0] take_words;

  asb_tx_buf #(
    .LINES(LINES),
    .LANES(LANES),
    .WIN_W(WIN_W),
    .AVL_W(AVL_W)
  ) u_buf (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_active    (i_active),
    .i_accept    (i_accept),
    .i_wr_valid  (i_wr_valid),
    .i_wr_win    (i_wr_win),
    .i_wr_fill   (i_wr_fill),
    .i_wr_cnt    (i_wr_cnt),
    .o_space     (o_space),
    .o_room      (o_room),
    .o_avail     (avail),
    .o_win       (win),
    .i_take      (take),
    .i_take_words(take_words)
  );

  // ---------------------------------------------------------------------------
  // Framer and scrambler
  // ---------------------------------------------------------------------------
  logic                               stall;
  logic                               fr_valid;
  logic [    LANES-1:0]               fr_lane_valid;
  logic [    LANES-1:0][ROW_INFO-1:0] fr_info;
  logic                               fr_blk_first;
  logic                               fr_blk_last;
  logic                               fr_grp_slot;
  logic [GRP_OFF_W-1:0]               fr_grp_off;
  logic                               fr_grp_last;
  rem_t                               fr_term;

  asb_tx_frm #(
    .CH   (CH),
    .LANES(LANES),
    .AVL_W(AVL_W),
    .WIN_W(WIN_W),
    .START((LINES - 1) * BEAT_BYTES)
  ) u_frm (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_active    (i_active),
    .i_map       (i_map),
    .i_stall     (stall),
    .i_avail     (avail),
    .i_win       (win),
    .o_take      (take),
    .o_take_words(take_words),
    .o_valid     (fr_valid),
    .o_lane_valid(fr_lane_valid),
    .o_info      (fr_info),
    .o_blk_first (fr_blk_first),
    .o_blk_last  (fr_blk_last),
    .o_grp_slot  (fr_grp_slot),
    .o_grp_off   (fr_grp_off),
    .o_grp_last  (fr_grp_last),
    .o_term      (fr_term),
    .o_underrun  (o_underrun)
  );

  // ---------------------------------------------------------------------------
  // Staircase encoder
  // ---------------------------------------------------------------------------
  logic [      1:0]               slot_free;
  logic                           wr;
  logic                           wr_slot;
  logic [      2:0]               wr_off;
  logic [LANES-1:0]               wr_lane_valid;
  logic [LANES-1:0][ROW_BITS-1:0] wr_rows;
  logic                           wr_last;

  asb_tx_enc #(
    .LANES     (LANES),
    .REM_SLICES(REM_SLICES)
  ) u_enc (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_active       (i_active),
    .i_valid        (fr_valid),
    .i_lane_valid   (fr_lane_valid),
    .i_info         (fr_info),
    .i_blk_first    (fr_blk_first),
    .i_blk_last     (fr_blk_last),
    .i_grp_slot     (fr_grp_slot),
    .i_grp_off      (fr_grp_off),
    .i_grp_last     (fr_grp_last),
    .i_term         (fr_term),
    .i_slot_free    (slot_free),
    .o_stall        (stall),
    .o_wr           (wr),
    .o_wr_slot      (wr_slot),
    .o_wr_off       (wr_off),
    .o_wr_lane_valid(wr_lane_valid),
    .o_wr_rows      (wr_rows),
    .o_wr_last      (wr_last)
  );

  // ---------------------------------------------------------------------------
  // Row group buffer
  // ---------------------------------------------------------------------------
  logic [CAL_SLOT_W-1:0] first_slot;

  assign first_slot = ch_first_slot(i_map, CH_W'(CH));

  asb_tx_grp #(
    .LANES(LANES)
  ) u_grp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_active       (i_active),
    .i_wr           (wr),
    .i_wr_slot      (wr_slot),
    .i_wr_off       (wr_off),
    .i_wr_lane_valid(wr_lane_valid),
    .i_wr_rows      (wr_rows),
    .i_wr_last      (wr_last),
    .o_slot_free    (slot_free),
    .i_cal_slot     (i_cal_slot),
    .i_first_slot   (first_slot),
    .i_fire         (i_fire),
    .o_can_fire     (o_can_fire),
    .o_live         (o_live),
    .o_cyc          (o_cyc)
  );

endmodule

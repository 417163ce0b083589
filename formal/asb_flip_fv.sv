// =============================================================================
// asb_flip_fv.sv : flip path busy count proof harness, two channels
// =============================================================================

// The merge engine and the bank queues are cut out by the proof script, so
// only properties that do not rest on them are stated here.
module asb_flip_fv
  import asb_pkg::*;
  import asb_flip_pkg::*;
(
  input  logic                                   i_clk,
  input  map_e                                   i_map,
  input  epoch_t [1:0]                           i_epoch,
  input  logic [1:0][SLOT_W-1:0]                 i_arr_blk,
  input  logic [1:0][1:0]                        i_sf_cnt,
  input  logic                                   i_iss_valid,
  input  iss_t                                   i_iss,
  input  logic [BANKS-1:0]                       i_res_lane_valid,
  input  logic [BANKS-1:0][CW_HI_W-1:0]          i_res_lane_hi,
  input  logic [BANKS-1:0]                       i_res_accept,
  input  logic [BANKS-1:0]                       i_res_fail,
  input  logic [BANKS-1:0]                       i_res_reject,
  input  logic [BANKS-1:0][1:0]                  i_res_nerr,
  input  logic [BANKS-1:0][BCH_T-1:0][POS_W-1:0] i_res_pos,
  input  logic [1:0][BANKS-1:0]                  i_tog_ready,
  input  logic [1:0][7:0]                        i_evt_ticks
);

  localparam int NUM_CH     = 2;
  localparam int POOL_LAT   = 6;                         // issue to result
  localparam int EPOCH_GAP  = 16;                        // cycles between epoch steps, at least
  localparam int ADM_LAT    = 3;                         // result to clear
  localparam int BUSY_LIMIT = POOL_LAT + ADM_LAT;

  // ---------------------------------------------------------------------------
  // Reset and environment: issues stamped with the channel's epoch, results
  // a fixed pool latency later, epochs that step by one and rarely
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  logic [POOL_LAT-1:0]    pipe_v_r;
  iss_t [POOL_LAT-1:0]    pipe_r;
  epoch_t [1:0]           epoch_r;
  logic [1:0][4:0]        since_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) pipe_v_r <= '0;
    else        pipe_v_r <= {pipe_v_r[POOL_LAT-2:0], i_iss_valid};
    pipe_r  <= {pipe_r[POOL_LAT-2:0], i_iss};
    epoch_r <= rst_n ? i_epoch : '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!rst_n)                               since_r[c] <= '1;
      else if (i_epoch[c] != epoch_r[c])        since_r[c] <= '0;
      else if (since_r[c] != '1)                since_r[c] <= since_r[c] + 1'b1;
    end
  end

  always_comb begin
    assume (int'(i_iss.ch) < NUM_CH);
    assume (i_iss.slot < SLOT_W'(WIN_SLOTS));
    assume (i_iss.epoch == i_epoch[i_iss.ch[0]]);
    for (int c = 0; c < NUM_CH; c++) begin
      assume (i_arr_blk[c] < SLOT_W'(WIN_SLOTS));
      if (!init_r) assume ((i_epoch[c] == epoch_r[c])
                           || ((i_epoch[c] == epoch_r[c] + 1'b1) && (since_r[c] >= 5'(EPOCH_GAP))));
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0]                       clr_valid;
  ch_t                                    clr_ch;
  logic [SLOT_W-1:0]                      clr_slot;
  logic [BANKS-1:0][CW_HI_W-1:0]          clr_hi;
  logic [NUM_CH-1:0][BANKS-1:0]                 upd_valid;
  logic [NUM_CH-1:0][BANKS-1:0][SLOT_W-1:0]     upd_slot;
  logic [NUM_CH-1:0][BANKS-1:0][CW_HI_W-1:0]    upd_hi;
  logic [NUM_CH-1:0][BANKS-1:0][SYN_W-1:0]      upd_val;
  logic [NUM_CH-1:0][BANKS-1:0]                 tog_valid;
  logic [NUM_CH-1:0][BANKS-1:0][SLOT_W-1:0]     tog_slot;
  logic [NUM_CH-1:0][BANKS-1:0][CW_HI_W-1:0]    tog_hi;
  logic [NUM_CH-1:0][BANKS-1:0][ROW_BITS-1:0]   tog_mask;
  logic [NUM_CH-1:0][WIN_SLOTS-1:0]             busy;
  logic [NUM_CH-1:0][WIN_SLOTS-1:0]             pend;
  logic [NUM_CH-1:0]                            share_ok;
  logic [NUM_CH-1:0]                            idle;
  logic [NUM_CH-1:0]                            stall;
  logic [NUM_CH-1:0][5:0]                       stale;
  logic [NUM_CH-1:0][5:0]                       tail_reject;
  logic [NUM_CH-1:0][5:0]                       late_reject;
  logic [NUM_CH-1:0][5:0]                       dec_fail;

  asb_flip #(
    .NUM_CH (NUM_CH)
  ) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_map            (i_map),
    .i_epoch          (i_epoch),
    .i_arr_blk        (i_arr_blk),
    .i_sf_cnt         (i_sf_cnt),
    .i_evt_ticks      (i_evt_ticks),
    .i_iss_valid      (i_iss_valid),
    .i_iss            (i_iss),
    .i_res_valid      (pipe_v_r[POOL_LAT-1]),
    .i_res_iss        (pipe_r[POOL_LAT-1]),
    .i_res_lane_valid (i_res_lane_valid),
    .i_res_lane_hi    (i_res_lane_hi),
    .i_res_accept     (i_res_accept),
    .i_res_fail       (i_res_fail),
    .i_res_reject     (i_res_reject),
    .i_res_nerr       (i_res_nerr),
    .i_res_pos        (i_res_pos),
    .o_clr_valid      (clr_valid),
    .o_clr_ch         (clr_ch),
    .o_clr_slot       (clr_slot),
    .o_clr_hi         (clr_hi),
    .o_upd_valid      (upd_valid),
    .o_upd_slot       (upd_slot),
    .o_upd_hi         (upd_hi),
    .o_upd_val        (upd_val),
    .o_tog_valid      (tog_valid),
    .i_tog_ready      (i_tog_ready),
    .o_tog_slot       (tog_slot),
    .o_tog_hi         (tog_hi),
    .o_tog_mask       (tog_mask),
    .o_busy           (busy),
    .o_pend           (pend),
    .o_share_ok       (share_ok),
    .o_idle           (idle),
    .o_stall          (stall),
    .o_stale          (stale),
    .o_tail_reject    (tail_reject),
    .o_late_reject    (late_reject),
    .o_dec_fail       (dec_fail)
  );

  // ---------------------------------------------------------------------------
  // Busy count: exactly the issues in flight of the current epoch, so
  // never below zero
  // ---------------------------------------------------------------------------
  // The count restarts one cycle after an epoch step, so it is held against
  // the registered epoch, not the one at the input.
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] busy_ok;
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] busy_exact;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < WIN_SLOTS; s++) begin
        logic [BUSY_W-1:0] flight;
        flight = BUSY_W'(u_dut.cnt_valid_r && (u_dut.cnt_ch_r == 1'(c))
                         && (u_dut.cnt_slot_r == SLOT_W'(s)) && (u_dut.cnt_epoch_r == epoch_r[c]))
                 + BUSY_W'(u_dut.a_cnt_r && (u_dut.a_rec_r.iss.ch == ch_t'(c))
                           && (u_dut.a_rec_r.iss.slot == SLOT_W'(s)) && (u_dut.a_rec_r.iss.epoch == epoch_r[c]))
                 + BUSY_W'(u_dut.d_cnt_r && (u_dut.d_rec_r.iss.ch == ch_t'(c))
                           && (u_dut.d_rec_r.iss.slot == SLOT_W'(s)) && (u_dut.d_rec_r.iss.epoch == epoch_r[c]));
        for (int k = 0; k < POOL_LAT; k++) begin
          flight += BUSY_W'(pipe_v_r[k] && (pipe_r[k].ch == ch_t'(c)) && (pipe_r[k].slot == SLOT_W'(s))
                            && (pipe_r[k].epoch == epoch_r[c]));
        end
        busy_ok[c][s]    = (u_dut.busy_r[c][s] <= BUSY_W'(BUSY_LIMIT));
        busy_exact[c][s] = (u_dut.busy_r[c][s] == flight);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Proof properties, one expression each
  // ---------------------------------------------------------------------------
  f_busy       : assert property (@(posedge i_clk) !rst_n || (busy_ok == '1));
  f_busy_exact : assert property (@(posedge i_clk) !rst_n || (busy_exact == '1));
  f_epoch_seen : assert property (@(posedge i_clk) !rst_n || (u_dut.epoch_r == epoch_r));

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  a_busy       : assert property (@(posedge i_clk) disable iff (!rst_n) busy_ok == '1);
  a_busy_exact : assert property (@(posedge i_clk) disable iff (!rst_n) busy_exact == '1);
`endif

endmodule

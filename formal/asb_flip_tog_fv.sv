// =============================================================================
// asb_flip_tog_fv.sv : toggle bank queue proof harness, two channels
// =============================================================================

module asb_flip_tog_fv
  import asb_pkg::*;
  import asb_flip_pkg::*;
(
  input  logic                          i_clk,
  input  map_e                          i_map,
  input  epoch_t [1:0]                  i_epoch,
  input  logic [1:0][1:0]               i_sf_cnt,
  input  logic [1:0][SLOT_W-1:0]        i_arr_blk,
  input  ch_t                           i_rsv_ch,
  input  logic [1:0]                    i_rsv,
  input  tog_ent_t [WR_PORTS-1:0]       i_wr_ent,
  input  logic [CV_DEPTH-1:0][POOL_LANES-1:0][CW_HI_W-1:0] i_cv,
  input  logic [1:0]                    i_tog_ready
);

  localparam int NUM_CH = 2;
  localparam int TOK_W  = 8;

  // ---------------------------------------------------------------------------
  // Reset and environment: the merge stage reserves within the room shown
  // and writes exactly the reserved entries one cycle later
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;
  map_e map_r;
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    map_r  <= i_map;
  end

  assign rst_n = !init_r;

  logic [NUM_CH-1:0][1:0] room;
  ch_t                    wr_ch_r;
  logic [1:0]             wr_n_r;
  logic [WR_PORTS-1:0]    wr;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_n_r <= '0;
    end else begin
      wr_n_r <= i_rsv;
    end
    wr_ch_r <= i_rsv_ch;
  end

  assign wr = (wr_n_r == 2'd0) ? 2'b00 : ((wr_n_r == 2'd1) ? 2'b01 : 2'b11);

  always_comb begin
    if (!init_r) assume (i_map == map_r);
    assume (int'(i_rsv_ch) < NUM_CH);
    assume (i_rsv <= 2'd2);
    if (!rst_n) assume (i_rsv == 2'd0);
    if (i_rsv == 2'd1) assume (room[i_rsv_ch][0]);
    if (i_rsv == 2'd2) assume (room[i_rsv_ch][1]);
    for (int c = 0; c < NUM_CH; c++) assume (i_arr_blk[c] < SLOT_W'(WIN_SLOTS));
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0]                 cv_pop;
  logic [NUM_CH-1:0][CV_W-1:0]       cv_pop_idx;
  logic [NUM_CH-1:0]                 tog_valid;
  logic [NUM_CH-1:0][SLOT_W-1:0]     tog_slot;
  logic [NUM_CH-1:0][CW_HI_W-1:0]    tog_hi;
  logic [NUM_CH-1:0][ROW_BITS-1:0]   tog_mask;
  logic [NUM_CH-1:0]                 pop;
  logic [NUM_CH-1:0][1:0]            stale;
  logic [NUM_CH-1:0]                 busy;

  asb_flip_tog_bank #(
    .NUM_CH (NUM_CH)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_map        (i_map),
    .i_epoch      (i_epoch),
    .i_sf_cnt     (i_sf_cnt),
    .i_arr_blk    (i_arr_blk),
    .i_flush      ('0),
    .i_rsv_ch     (i_rsv_ch),
    .i_rsv        (i_rsv),
    .o_room       (room),
    .i_wr_ch      (wr_ch_r),
    .i_wr         (wr),
    .i_wr_ent     (i_wr_ent),
    .i_cv         (i_cv),
    .o_cv_pop     (cv_pop),
    .o_cv_pop_idx (cv_pop_idx),
    .o_tog_valid  (tog_valid),
    .i_tog_ready  (i_tog_ready),
    .o_tog_slot   (tog_slot),
    .o_tog_hi     (tog_hi),
    .o_tog_mask   (tog_mask),
    .o_pop        (pop),
    .o_stale      (stale),
    .o_busy       (busy)
  );

  // ---------------------------------------------------------------------------
  // Token count per channel: entries written, requests taken or reported
  // stale, entries reserved
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][TOK_W-1:0] in_r;
  logic [NUM_CH-1:0][TOK_W-1:0] out_r;
  logic [NUM_CH-1:0][TOK_W-1:0] rsv_r;
  logic [NUM_CH-1:0]            balance;
  logic [NUM_CH-1:0]            fits;
  logic [NUM_CH-1:0]            own_room;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_r  <= '0;
      out_r <= '0;
      rsv_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        in_r[c]  <= in_r[c] + ((wr_ch_r == ch_t'(c)) ? TOK_W'(wr[0]) + TOK_W'(wr[1]) : '0);
        out_r[c] <= out_r[c] + TOK_W'(tog_valid[c] && i_tog_ready[c]) + TOK_W'(stale[c]);
        rsv_r[c] <= rsv_r[c] + ((i_rsv_ch == ch_t'(c)) ? TOK_W'(i_rsv) : '0);
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_tok
    logic [TOK_W-1:0]  held;
    logic [TOK_W-1:0]  rsv_left;
    logic [QCNT_W-1:0] size;

    assign size       = QCNT_W'(part_size(map_r, c, NUM_CH, TQ_DEPTH));
    assign held       = TOK_W'(u_dut.cnt_r[c]) + TOK_W'(u_dut.req_r[c]) + TOK_W'(stale[c]);
    assign balance[c] = (in_r[c] == out_r[c] + held);
    assign fits[c]    = (u_dut.cnt_r[c] <= size) && (u_dut.used_r[c] <= size);

    // reservations not yet taken from the queue, and the room they leave
    assign rsv_left    = rsv_r[c] - out_r[c] - TOK_W'(u_dut.req_r[c]) - TOK_W'(stale[c]);
    assign own_room[c] = (TOK_W'(u_dut.used_r[c]) == rsv_left)
                         && (room[c] == {TOK_W'(size) >= rsv_left + TOK_W'(2), TOK_W'(size) >= rsv_left + TOK_W'(1)});
  end

  // a request on a channel's port carries a stamp of that channel's current
  // epoch and an unrecycled slot
  logic [NUM_CH-1:0] req_live;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      stamp_t st;
      st          = u_dut.req_stamp_r[c];
      req_live[c] = !tog_valid[c]
                    || ((st.epoch == i_epoch[c])
                        && !gen_stale(st.sf_cnt, st.arr_blk, tog_slot[c], i_sf_cnt[c], i_arr_blk[c]));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive
  // ---------------------------------------------------------------------------
  // Reserved entries not yet written, and the pointers of each share.
  logic [NUM_CH-1:0] pend_ok;
  logic [NUM_CH-1:0] ptr_ok;
  logic [NUM_CH-1:0] bound_ok;
  logic              wr_ok;

  // the stale bounds of a held request are those of its stamp and slot
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      bound_ok[c] = !u_dut.req_r[c]
                    || (u_dut.req_bound_r[c] == stale_bound(u_dut.req_stamp_r[c].sf_cnt, u_dut.req_stamp_r[c].arr_blk,
                                                            tog_slot[c]));
    end
  end

  assign wr_ok = (int'(wr_ch_r) < NUM_CH) && (wr_n_r <= 2'd2);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_inv
    logic [TOK_W-1:0]  pend;
    logic [QCNT_W-1:0] size;
    logic [QCNT_W:0]   tail_sum;
    logic [QCNT_W-1:0] tail_exp;

    assign size       = QCNT_W'(part_size(map_r, c, NUM_CH, TQ_DEPTH));
    assign pend       = (wr_ch_r == ch_t'(c)) ? TOK_W'(wr_n_r) : '0;
    assign pend_ok[c] = (TOK_W'(u_dut.used_r[c]) == TOK_W'(u_dut.cnt_r[c]) + pend)
                        && (rsv_r[c] == in_r[c] + pend);

    assign tail_sum  = (QCNT_W+1)'(u_dut.head_r[c]) + (QCNT_W+1)'(u_dut.cnt_r[c]);
    assign tail_exp  = (tail_sum >= (QCNT_W+1)'(size)) ? QCNT_W'(tail_sum - (QCNT_W+1)'(size))
                                                         : QCNT_W'(tail_sum);
    assign ptr_ok[c] = (size == '0) ? ((u_dut.head_r[c] == '0) && (u_dut.tail_r[c] == '0)
                                       && (u_dut.cnt_r[c] == '0))
                                    : ((QCNT_W'(u_dut.head_r[c]) < size) && (QCNT_W'(u_dut.tail_r[c]) < size)
                                       && (QCNT_W'(u_dut.tail_r[c]) == tail_exp));
  end

  // ---------------------------------------------------------------------------
  // Proof properties, one expression each
  // ---------------------------------------------------------------------------
  f_tokens_0 : assert property (@(posedge i_clk) !rst_n || balance[0]);
  f_tokens_1 : assert property (@(posedge i_clk) !rst_n || balance[1]);
  f_fits_0   : assert property (@(posedge i_clk) !rst_n || fits[0]);
  f_fits_1   : assert property (@(posedge i_clk) !rst_n || fits[1]);
  f_room_0   : assert property (@(posedge i_clk) !rst_n || own_room[0]);
  f_room_1   : assert property (@(posedge i_clk) !rst_n || own_room[1]);
  f_live     : assert property (@(posedge i_clk) !rst_n || (req_live == '1));
  f_wr       : assert property (@(posedge i_clk) !rst_n || wr_ok);
  f_pend     : assert property (@(posedge i_clk) !rst_n || (pend_ok == '1));
  f_ptr      : assert property (@(posedge i_clk) !rst_n || (ptr_ok == '1));
  f_bound    : assert property (@(posedge i_clk) !rst_n || (bound_ok == '1));

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  for (genvar c = 0; c < NUM_CH; c++) begin : g_sva
    a_tokens : assert property (@(posedge i_clk) disable iff (!rst_n) balance[c]);
    a_fits   : assert property (@(posedge i_clk) disable iff (!rst_n) fits[c]);
    a_room   : assert property (@(posedge i_clk) disable iff (!rst_n) own_room[c]);
  end
  a_live : assert property (@(posedge i_clk) disable iff (!rst_n) req_live == '1);
  a_wr   : assert property (@(posedge i_clk) disable iff (!rst_n) wr_ok);
  a_pend : assert property (@(posedge i_clk) disable iff (!rst_n) pend_ok == '1);
  a_ptr  : assert property (@(posedge i_clk) disable iff (!rst_n) ptr_ok == '1);
  a_bound : assert property (@(posedge i_clk) disable iff (!rst_n) bound_ok == '1);
`endif

endmodule

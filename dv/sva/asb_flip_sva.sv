// =============================================================================
// asb_flip_sva.sv : flip path busy count and bank queue checks
// =============================================================================

// -----------------------------------------------------------------------------
// Busy count of the issue rule
// -----------------------------------------------------------------------------
module asb_flip_sva
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH,
  parameter int CHX_W  = 1,
  parameter int FLIGHT = 32                              // issues in the pool, at most
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  epoch_t [NUM_CH-1:0]                          i_epoch,
  input  logic                                         i_iss_valid,
  input  iss_t                                         i_iss,
  input  logic                                         i_res_valid,
  input  iss_t                                         i_res_iss,
  input  logic                                         a_cnt_r,
  input  iss_t                                         a_iss_r,
  input  logic                                         d_cnt_r,
  input  iss_t                                         d_iss_r,
  input  logic                                         cnt_valid_r,
  input  logic [CHX_W-1:0]                             cnt_ch_r,
  input  logic [SLOT_W-1:0]                            cnt_slot_r,
  input  epoch_t                                       cnt_epoch_r,
  input  logic [NUM_CH-1:0][WIN_SLOTS-1:0][BUSY_W-1:0] busy_r,
  input  epoch_t [NUM_CH-1:0]                          epoch_r
);

  localparam int FL_W       = $clog2(FLIGHT + 1);
  localparam int ADM_LAT    = 3;                         // result to clear
  localparam int BUSY_LIMIT = FLIGHT + ADM_LAT;

  // issues in the pool, in issue order
  iss_t [FLIGHT-1:0]   pool_r;
  logic [FL_W-1:0]     pool_cnt_r;
  epoch_t [NUM_CH-1:0] seen_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_cnt_r   <= '0;
      seen_epoch_r <= '0;
    end else begin
      iss_t [FLIGHT-1:0] q;
      logic [FL_W-1:0]   n;
      q = pool_r;
      n = pool_cnt_r;
      if (i_res_valid && (n != '0)) begin
        for (int i = 0; i < FLIGHT - 1; i++) q[i] = q[i+1];
        n = n - 1'b1;
      end
      if (i_iss_valid && (n != FL_W'(FLIGHT))) begin
        q[n] = i_iss;
        n    = n + 1'b1;
      end
      pool_r       <= q;
      pool_cnt_r   <= n;
      seen_epoch_r <= i_epoch;
    end
  end

  // The count restarts one cycle after an epoch step, so it is held against
  // the registered epoch, not the one at the input.
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] busy_ok;
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] busy_exact;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < WIN_SLOTS; s++) begin
        logic [BUSY_W-1:0] flight;
        flight = BUSY_W'(cnt_valid_r && (int'(cnt_ch_r) == c) && (cnt_slot_r == SLOT_W'(s))
                         && (cnt_epoch_r == seen_epoch_r[c]))
                 + BUSY_W'(a_cnt_r && (int'(a_iss_r.ch) == c) && (a_iss_r.slot == SLOT_W'(s))
                           && (a_iss_r.epoch == seen_epoch_r[c]))
                 + BUSY_W'(d_cnt_r && (int'(d_iss_r.ch) == c) && (d_iss_r.slot == SLOT_W'(s))
                           && (d_iss_r.epoch == seen_epoch_r[c]));
        for (int k = 0; k < FLIGHT; k++) begin
          flight += BUSY_W'((FL_W'(k) < pool_cnt_r) && (int'(pool_r[k].ch) == c)
                            && (pool_r[k].slot == SLOT_W'(s)) && (pool_r[k].epoch == seen_epoch_r[c]));
        end
        busy_ok[c][s]    = (busy_r[c][s] <= BUSY_W'(BUSY_LIMIT));
        busy_exact[c][s] = (busy_r[c][s] == flight);
      end
    end
  end

  // The pool model must match the pool in use, so its own assumptions are
  // checked too: results in issue order and no more in flight than it holds.
  a_pool_room  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_iss_valid |-> (pool_cnt_r != FL_W'(FLIGHT)) || i_res_valid);
  a_pool_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> (pool_cnt_r != '0) && (pool_r[0] == i_res_iss));

  a_busy       : assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_ok == '1);
  a_busy_exact : assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_exact == '1);
  a_epoch_seen : assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_r == seen_epoch_r);

endmodule

// -----------------------------------------------------------------------------
// Bank queue: token balance, share bounds, room and live output
// -----------------------------------------------------------------------------
module asb_flip_bank_sva
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH,
  parameter int DEPTH  = SQ_DEPTH
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  map_e                               i_map,
  input  epoch_t [NUM_CH-1:0]                i_epoch,
  input  logic [NUM_CH-1:0][1:0]             i_sf_cnt,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]      i_arr_blk,
  input  logic [NUM_CH-1:0]                  i_flush,
  input  ch_t                                i_rsv_ch,
  input  logic [1:0]                         i_rsv,
  input  logic [NUM_CH-1:0][1:0]             o_room,
  input  ch_t                                i_wr_ch,
  input  logic [WR_PORTS-1:0]                i_wr,
  input  logic [NUM_CH-1:0]                  take,
  input  logic [NUM_CH-1:0]                  out_valid,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]      out_slot,
  input  logic [NUM_CH-1:0]                  held_r,
  input  stamp_t [NUM_CH-1:0]                held_stamp_r,
  input  logic [NUM_CH-1:0][1:0]             o_stale,
  input  logic [NUM_CH-1:0][QCNT_W-1:0]      cnt_r,
  input  logic [NUM_CH-1:0][QCNT_W-1:0]      used_r
);

  localparam int TOK_W = 8;

  function automatic int chi(ch_t ch);
    return (NUM_CH == 1) ? 0 : int'(ch);
  endfunction

  // Merge stage: reserves within the room shown and writes the reservation a
  // cycle later. A channel flushed in the cycle of its reservation writes
  // nothing. Reservations and writes in the cycle of a flush are allowed,
  // because the flush empties the share at the same edge, and the token
  // counts below restart without them.
  logic [1:0] rsv_r;
  ch_t        rsv_ch_r;
  logic       rsv_flush_r;
  logic [1:0] wr_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsv_r <= '0;
    else          rsv_r <= i_rsv;
    rsv_ch_r    <= i_rsv_ch;
    rsv_flush_r <= i_flush[chi(i_rsv_ch)];
  end

  assign wr_n = rsv_flush_r ? 2'd0 : rsv_r;

  a_rsv_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rsv <= 2'd2) && ((i_rsv == 2'd0) || (o_room[chi(i_rsv_ch)][i_rsv - 2'd1] && (chi(i_rsv_ch) < NUM_CH))));
  a_wr_rsv   : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr == ((wr_n == 2'd0) ? 2'b00 : ((wr_n == 2'd1) ? 2'b01 : 2'b11)))
    && ((wr_n == 2'd0) || (i_wr_ch == rsv_ch_r)));

  // Tokens per channel: entries written, taken or reported stale, reserved.
  // A flush empties the channel's share, so its counts restart with it.
  logic [NUM_CH-1:0][TOK_W-1:0] in_r;
  logic [NUM_CH-1:0][TOK_W-1:0] out_r;
  logic [NUM_CH-1:0][TOK_W-1:0] rsvd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r   <= '0;
      out_r  <= '0;
      rsvd_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_flush[c]) begin
          in_r[c]   <= '0;
          out_r[c]  <= '0;
          rsvd_r[c] <= '0;
        end else begin
          in_r[c]   <= in_r[c] + ((chi(i_wr_ch) == c) ? TOK_W'(i_wr[0]) + TOK_W'(i_wr[1]) : '0);
          out_r[c]  <= out_r[c] + TOK_W'(take[c]) + TOK_W'(o_stale[c]);
          rsvd_r[c] <= rsvd_r[c] + ((chi(i_rsv_ch) == c) ? TOK_W'(i_rsv) : '0);
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic [TOK_W-1:0]  held;
    logic [TOK_W-1:0]  rsv_left;
    logic [QCNT_W-1:0] size;
    logic              balance;
    logic              fits;
    logic              own_room;
    logic              live;

    assign size     = QCNT_W'(part_size(i_map, c, NUM_CH, DEPTH));
    assign held     = TOK_W'(cnt_r[c]) + TOK_W'(held_r[c]) + TOK_W'(o_stale[c]);
    assign balance  = (in_r[c] == out_r[c] + held);
    assign fits     = (cnt_r[c] <= size) && (used_r[c] <= size);

    // reservations not yet taken from the queue, and the room they leave
    assign rsv_left = rsvd_r[c] - out_r[c] - TOK_W'(held_r[c]) - TOK_W'(o_stale[c]);
    assign own_room = (TOK_W'(used_r[c]) == rsv_left)
                      && (o_room[c] == {TOK_W'(size) >= rsv_left + TOK_W'(2),
                                        TOK_W'(size) >= rsv_left + TOK_W'(1)});

    // an entry leaves with a stamp of the current epoch and an unrecycled slot
    assign live = (held_stamp_r[c].epoch == i_epoch[c])
                  && !gen_stale(held_stamp_r[c].sf_cnt, held_stamp_r[c].arr_blk, out_slot[c],
                                i_sf_cnt[c], i_arr_blk[c]);

    a_tokens : assert property (@(posedge i_clk) disable iff (!i_rst_n) balance);
    a_fits   : assert property (@(posedge i_clk) disable iff (!i_rst_n) fits);
    a_room   : assert property (@(posedge i_clk) disable iff (!i_rst_n) own_room);
    a_live   : assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid[c] |-> live);
  end

endmodule

// -----------------------------------------------------------------------------
// Syndrome bank: every update is its own channel's next entry, as written
// -----------------------------------------------------------------------------
module asb_flip_syn_sva
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH,
  parameter int SHADOW = 32
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  epoch_t [NUM_CH-1:0]                i_epoch,
  input  logic [NUM_CH-1:0][1:0]             i_sf_cnt,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]      i_arr_blk,
  input  logic [NUM_CH-1:0]                  i_flush,
  input  ch_t                                i_wr_ch,
  input  logic [WR_PORTS-1:0]                i_wr,
  input  syn_ent_t [WR_PORTS-1:0]            i_wr_ent,
  input  logic [NUM_CH-1:0]                  o_upd_valid,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]      o_upd_slot,
  input  logic [NUM_CH-1:0][CW_HI_W-1:0]     o_upd_hi,
  input  logic [NUM_CH-1:0][SYN_W-1:0]       o_upd_val,
  input  logic [NUM_CH-1:0]                  o_pop
);

  localparam int SH_W = $clog2(SHADOW + 1);

  function automatic int chi(ch_t ch);
    return (NUM_CH == 1) ? 0 : int'(ch);
  endfunction

  // Entries of each channel in write order. The bank reports every entry
  // that leaves its share on o_pop, in the cycle its update would show.
  syn_ent_t [NUM_CH-1:0][SHADOW-1:0] shadow_r;
  logic [NUM_CH-1:0][SH_W-1:0]       shadow_cnt_r;
  logic [NUM_CH-1:0]                 shadow_over_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_cnt_r  <= '0;
      shadow_over_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        syn_ent_t [SHADOW-1:0] q;
        logic [SH_W-1:0]       n;
        q = shadow_r[c];
        n = shadow_cnt_r[c];
        if (o_pop[c] && (n != '0)) begin
          for (int i = 0; i < SHADOW - 1; i++) q[i] = q[i+1];
          n = n - 1'b1;
        end
        if (chi(i_wr_ch) == c) begin
          for (int p = 0; p < WR_PORTS; p++) begin
            if (i_wr[p]) begin
              if (n == SH_W'(SHADOW)) shadow_over_r[c] <= 1'b1;
              else begin
                q[n] = i_wr_ent[p];
                n    = n + 1'b1;
              end
            end
          end
        end
        if (i_flush[c]) n = '0;
        shadow_r[c]     <= q;
        shadow_cnt_r[c] <= n;
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    syn_ent_t head;
    logic     own;
    logic     live;

    assign head = shadow_r[c][0];
    assign own  = o_pop[c] && (shadow_cnt_r[c] != '0) && (o_upd_slot[c] == head.slot)
                  && (o_upd_hi[c] == head.hi) && (o_upd_val[c] == head.val);
    assign live = (head.stamp.epoch == i_epoch[c])
                  && !gen_stale(head.stamp.sf_cnt, head.stamp.arr_blk, head.slot,
                                i_sf_cnt[c], i_arr_blk[c]);

    a_own         : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid[c] |-> own);
    a_own_live    : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid[c] |-> live);
    a_shadow_room : assert property (@(posedge i_clk) disable iff (!i_rst_n) !shadow_over_r[c]);
  end

endmodule

bind asb_flip asb_flip_sva #(
  .NUM_CH (NUM_CH),
  .CHX_W  (CHX_W)
) u_sva (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_epoch     (i_epoch),
  .i_iss_valid (i_iss_valid),
  .i_iss       (i_iss),
  .i_res_valid (i_res_valid),
  .i_res_iss   (i_res_iss),
  .a_cnt_r     (a_cnt_r),
  .a_iss_r     (a_rec_r.iss),
  .d_cnt_r     (d_cnt_r),
  .d_iss_r     (d_rec_r.iss),
  .cnt_valid_r (cnt_valid_r),
  .cnt_ch_r    (cnt_ch_r),
  .cnt_slot_r  (cnt_slot_r),
  .cnt_epoch_r (cnt_epoch_r),
  .busy_r      (busy_r),
  .epoch_r     (epoch_r)
);

bind asb_flip_syn_bank asb_flip_bank_sva #(
  .NUM_CH (NUM_CH),
  .DEPTH  (SQ_DEPTH)
) u_sva (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_map        (i_map),
  .i_epoch      (i_epoch),
  .i_sf_cnt     (i_sf_cnt),
  .i_arr_blk    (i_arr_blk),
  .i_flush      (i_flush),
  .i_rsv_ch     (i_rsv_ch),
  .i_rsv        (i_rsv),
  .o_room       (o_room),
  .i_wr_ch      (i_wr_ch),
  .i_wr         (i_wr),
  .take         (o_upd_valid),
  .out_valid    (o_upd_valid),
  .out_slot     (o_upd_slot),
  .held_r       (upd_r),
  .held_stamp_r (upd_stamp_r),
  .o_stale      (o_stale),
  .cnt_r        (cnt_r),
  .used_r       (used_r)
);

bind asb_flip_syn_bank asb_flip_syn_sva #(
  .NUM_CH (NUM_CH)
) u_sva_own (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_epoch     (i_epoch),
  .i_sf_cnt    (i_sf_cnt),
  .i_arr_blk   (i_arr_blk),
  .i_flush     (i_flush),
  .i_wr_ch     (i_wr_ch),
  .i_wr        (i_wr),
  .i_wr_ent    (i_wr_ent),
  .o_upd_valid (o_upd_valid),
  .o_upd_slot  (o_upd_slot),
  .o_upd_hi    (o_upd_hi),
  .o_upd_val   (o_upd_val),
  .o_pop       (o_pop)
);

bind asb_flip_tog_bank asb_flip_bank_sva #(
  .NUM_CH (NUM_CH),
  .DEPTH  (TQ_DEPTH)
) u_sva (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_map        (i_map),
  .i_epoch      (i_epoch),
  .i_sf_cnt     (i_sf_cnt),
  .i_arr_blk    (i_arr_blk),
  .i_flush      (i_flush),
  .i_rsv_ch     (i_rsv_ch),
  .i_rsv        (i_rsv),
  .o_room       (o_room),
  .i_wr_ch      (i_wr_ch),
  .i_wr         (i_wr),
  .take         (o_tog_valid & i_tog_ready),
  .out_valid    (o_tog_valid),
  .out_slot     (o_tog_slot),
  .held_r       (req_r),
  .held_stamp_r (req_stamp_r),
  .o_stale      (o_stale),
  .cnt_r        (cnt_r),
  .used_r       (used_r)
);

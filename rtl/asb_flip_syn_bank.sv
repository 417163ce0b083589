// =============================================================================
// asb_flip_syn_bank.sv : crossing update queue of one syndrome bank
// =============================================================================

module asb_flip_syn_bank
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  map_e                                 i_map,
  input  logic [1:0]                           i_cal,
  input  epoch_t [NUM_CH-1:0]                  i_epoch,
  input  logic [NUM_CH-1:0][1:0]               i_sf_cnt,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]        i_arr_blk,

  // reservation by the merge stage
  input  ch_t                                  i_rsv_ch,
  input  logic [1:0]                           i_rsv,
  output logic [NUM_CH-1:0][1:0]               o_room,

  // entries, one cycle after their reservation
  input  ch_t                                  i_wr_ch,
  input  logic [WR_PORTS-1:0]                  i_wr,
  input  syn_ent_t [WR_PORTS-1:0]              i_wr_ent,

  // update towards the syndrome store
  output logic                                 o_upd_valid,
  output ch_t                                  o_upd_ch,
  output logic [SLOT_W-1:0]                    o_upd_slot,
  output logic [CW_HI_W-1:0]                   o_upd_hi,
  output logic [SYN_W-1:0]                     o_upd_val,

  // bookkeeping of the entry that left in the previous cycle
  output logic                                 o_dec_valid,
  output ch_t                                  o_dec_ch,
  output logic [SLOT_W-1:0]                    o_dec_slot,
  output logic [NUM_CH-1:0][1:0]               o_stale
);

  localparam int CHX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Every use of a channel index goes through chx. The single-channel build
  // keeps a one-bit index, which would otherwise reach past its one-entry arrays
  // where the netlist may return any value.
  function automatic logic [CHX_W-1:0] chx(logic [CHX_W-1:0] ch);
    chx = (NUM_CH == 1) ? '0 : ch;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel shares
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][QCNT_W-1:0] size;
  logic [NUM_CH-1:0][Q_W-1:0]    base;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      size[c] = QCNT_W'(part_size(i_map, c, NUM_CH, SQ_DEPTH));
      base[c] = Q_W'(part_base(i_map, c, NUM_CH, SQ_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------
  syn_ent_t                       ent_r [SQ_DEPTH];
  logic [NUM_CH-1:0][Q_W-1:0]     head_r;
  logic [NUM_CH-1:0][Q_W-1:0]     tail_r;
  logic [NUM_CH-1:0][QCNT_W-1:0]  cnt_r;
  logic [NUM_CH-1:0][QCNT_W-1:0]  used_r;
  logic [CHX_W-1:0]               rr_r;

  function automatic logic [Q_W-1:0] wrap_inc(logic [Q_W-1:0] idx, logic [QCNT_W-1:0] sz);
    wrap_inc = (QCNT_W'(idx) + 1'b1 >= sz) ? '0 : idx + 1'b1;
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_room[c][0] = (used_r[c] + QCNT_W'(1) <= size[c]);
      o_room[c][1] = (used_r[c] + QCNT_W'(2) <= size[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Service: calendar owner first, idle slots lent round robin. An entry
  // written into an empty share goes straight to the output.
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0] avail;
  logic              sel_valid;
  logic [CHX_W-1:0]  sel;
  logic              lend;
  logic              bypass;
  logic [Q_W-1:0]    pop_idx;
  // kept as one variable to avoid repeating the read in simulation
  syn_ent_t          pop_ent /* verilator public_flat_rd */;
  logic              pop_cur;
  logic              pop_live;
  logic              pop_ok;
  ch_t               owner;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      avail[c] = (cnt_r[c] != '0) || (i_wr[0] && (chx(CHX_W'(i_wr_ch)) == CHX_W'(c)));
    end
    owner     = slot_owner(i_map, i_cal);
    sel_valid = 1'b0;
    sel       = '0;
    lend      = 1'b0;
    if (avail[chx(CHX_W'(owner))] && (int'(owner) < NUM_CH)) begin
      sel_valid = 1'b1;
      sel       = CHX_W'(owner);
    end else begin
      for (int k = NUM_CH - 1; k >= 0; k--) begin
        if (avail[chx(CHX_W'(ring_add(32'(rr_r), k, NUM_CH)))]) begin
          sel_valid = 1'b1;
          sel       = CHX_W'(ring_add(32'(rr_r), k, NUM_CH));
          lend      = 1'b1;
        end
      end
    end
    bypass  = sel_valid && (cnt_r[chx(sel)] == '0);
    pop_idx = base[chx(sel)] + head_r[chx(sel)];
    pop_ent = bypass ? i_wr_ent[0] : ent_r[pop_idx];

    pop_cur  = (pop_ent.stamp.epoch == i_epoch[chx(sel)]);
    pop_live = pop_cur && !gen_stale(pop_ent.stamp.sf_cnt, pop_ent.stamp.arr_blk, pop_ent.slot, i_sf_cnt[chx(sel)], i_arr_blk[chx(sel)]);
    pop_ok   = sel_valid && pop_live;
  end

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  logic [WR_PORTS-1:0] wr_q;
  syn_ent_t [WR_PORTS-1:0] wr_q_ent;
  logic [CHX_W-1:0]    wch;

  always_comb begin
    wch = CHX_W'(i_wr_ch);
    if (bypass && (chx(sel) == chx(wch))) begin
      wr_q     = {1'b0, i_wr[1]};
      wr_q_ent = {i_wr_ent[1], i_wr_ent[1]};
    end else begin
      wr_q     = i_wr;
      wr_q_ent = i_wr_ent;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      cnt_r  <= '0;
      used_r <= '0;
      rr_r   <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [QCNT_W-1:0] cnt_n;
        logic [QCNT_W-1:0] used_n;
        logic [Q_W-1:0]    tail_n;
        cnt_n  = cnt_r[c];
        used_n = used_r[c];
        tail_n = tail_r[c];
        if (i_rsv_ch == ch_t'(c)) used_n = used_n + QCNT_W'(i_rsv);
        if (sel_valid && (chx(sel) == CHX_W'(c))) begin
          used_n = used_n - 1'b1;
          if (!bypass) begin
            cnt_n       = cnt_n - 1'b1;
            head_r[c]  <= wrap_inc(head_r[c], size[c]);
          end
        end
        if (i_wr_ch == ch_t'(c)) begin
          for (int p = 0; p < WR_PORTS; p++) begin
            if (wr_q[p]) begin
              tail_n = wrap_inc(tail_n, size[c]);
              cnt_n  = cnt_n + 1'b1;
            end
          end
        end
        cnt_r[c]  <= cnt_n;
        used_r[c] <= used_n;
        tail_r[c] <= tail_n;
      end
      if (lend) rr_r <= (int'(sel) == NUM_CH - 1) ? '0 : sel + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [Q_W-1:0] t;
    t = tail_r[chx(wch)];
    for (int p = 0; p < WR_PORTS; p++) begin
      if (wr_q[p]) begin
        ent_r[base[chx(wch)] + t] <= wr_q_ent[p];
        t = wrap_inc(t, size[chx(wch)]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers. An update whose slot is recycled by a block event, or
  // whose epoch ends, while it waits in the register is withheld.
  // ---------------------------------------------------------------------------
  logic              upd_r;
  stamp_t            upd_stamp_r;
  logic              held_cur;
  logic              held_stale;
  logic [CHX_W-1:0]  held_ch;

  always_comb begin
    held_ch    = CHX_W'(o_upd_ch);
    held_cur   = (upd_stamp_r.epoch == i_epoch[chx(held_ch)]);
    held_stale = upd_r && (!held_cur
                           || gen_stale(upd_stamp_r.sf_cnt, upd_stamp_r.arr_blk, o_upd_slot,
                                        i_sf_cnt[chx(held_ch)], i_arr_blk[chx(held_ch)]));
  end

  assign o_upd_valid = upd_r && !held_stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r       <= 1'b0;
      o_dec_valid <= 1'b0;
      o_stale     <= '0;
    end else begin
      upd_r       <= pop_ok;
      o_dec_valid <= sel_valid && pop_cur;
      for (int c = 0; c < NUM_CH; c++) begin
        o_stale[c] <= 2'(held_stale && (chx(held_ch) == CHX_W'(c)))
                      + 2'(sel_valid && !pop_live && (chx(sel) == CHX_W'(c)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_upd_ch    <= ch_t'(sel);
    o_upd_slot  <= pop_ent.slot;
    o_upd_hi    <= pop_ent.hi;
    o_upd_val   <= pop_ent.val;
    upd_stamp_r <= pop_ent.stamp;
    o_dec_ch    <= ch_t'(sel);
    o_dec_slot  <= pop_ent.slot;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // An entry whose target slot was recycled is a fault, while epoch discards
  // are expected. Tests that provoke recycling pass +asb_flip_stale_ok.
  logic stale_ok;

  initial stale_ok = $test$plusargs("asb_flip_stale_ok");

  a_gen_stale : assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok)
    !(sel_valid && pop_cur && !pop_live) && !(held_stale && held_cur));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    a_used : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (used_r[c] <= size[c]) && (cnt_r[c] <= used_r[c]));
  end

  a_wr_rsv : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_wr) |-> (int'(i_wr_ch) < NUM_CH));
`endif

endmodule

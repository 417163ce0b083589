// =============================================================================
// asb_flip_tog_bank.sv : toggle queue of one toggle memory bank
// =============================================================================

module asb_flip_tog_bank
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  map_e                                            i_map,
  input  epoch_t [NUM_CH-1:0]                             i_epoch,
  input  logic [NUM_CH-1:0][1:0]                          i_sf_cnt,
  input  logic [NUM_CH-1:0][SLOT_W-1:0]                   i_arr_blk,

  // reservation by the merge stage
  input  ch_t                                             i_rsv_ch,
  input  logic [1:0]                                      i_rsv,
  output logic [NUM_CH-1:0][1:0]                          o_room,

  // entries, one cycle after their reservation
  input  ch_t                                             i_wr_ch,
  input  logic [WR_PORTS-1:0]                             i_wr,
  input  tog_ent_t [WR_PORTS-1:0]                         i_wr_ent,

  // stored column vectors
  input  logic [CV_DEPTH-1:0][POOL_LANES-1:0][CW_HI_W-1:0] i_cv,
  output logic                                            o_cv_pop,
  output logic [CV_W-1:0]                                 o_cv_pop_idx,

  // masked read-modify-write request
  output logic                                            o_tog_valid,
  input  logic                                            i_tog_ready,
  output ch_t                                             o_tog_ch,
  output logic [SLOT_W-1:0]                               o_tog_slot,
  output logic [CW_HI_W-1:0]                              o_tog_hi,
  output logic [ROW_BITS-1:0]                             o_tog_mask,

  // entries discarded in the previous cycle, per channel
  output logic [NUM_CH-1:0][1:0]                          o_stale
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
      size[c] = QCNT_W'(part_size(i_map, c, NUM_CH, TQ_DEPTH));
      base[c] = Q_W'(part_base(i_map, c, NUM_CH, TQ_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------
  tog_ent_t                       ent_r [TQ_DEPTH];
  logic [NUM_CH-1:0][Q_W-1:0]     head_r;
  logic [NUM_CH-1:0][Q_W-1:0]     tail_r;
  logic [NUM_CH-1:0][QCNT_W-1:0]  cnt_r;
  logic [NUM_CH-1:0][QCNT_W-1:0]  used_r;
  logic [CHX_W-1:0]               rr_r;
  logic [1:0]                     turn_r;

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
  // Service: one request at a time. The bank keeps its own calendar turn,
  // advanced at every chance to load, so that each channel gets its weight of
  // the read-modify-write slots whatever the memory's accept pattern.
  // ---------------------------------------------------------------------------
  logic              load;
  logic              sel_valid;
  logic [CHX_W-1:0]  sel;
  logic              lend;
  logic [Q_W-1:0]    pop_idx;
  // kept as one variable to avoid repeating the read in simulation
  tog_ent_t          pop_ent /* verilator public_flat_rd */;
  logic              pop_cur;
  logic              pop_live;
  ch_t               owner;

  // A held request whose block slot has been recycled by a block event, or
  // whose epoch has ended, is withdrawn without a handshake, so that it can
  // never reach the block that now occupies the slot.
  logic              req_r;
  stamp_t            req_stamp_r;
  logic              held_cur;
  logic              held_stale;
  logic [CHX_W-1:0]  held_ch;

  always_comb begin
    held_ch    = CHX_W'(o_tog_ch);
    held_cur   = (req_stamp_r.epoch == i_epoch[chx(held_ch)]);
    held_stale = req_r && (!held_cur
                           || gen_stale(req_stamp_r.sf_cnt, req_stamp_r.arr_blk, o_tog_slot,
                                        i_sf_cnt[chx(held_ch)], i_arr_blk[chx(held_ch)]));
  end

  assign o_tog_valid = req_r && !held_stale;

  always_comb begin
    load      = !o_tog_valid || i_tog_ready;
    owner     = slot_owner(i_map, turn_r);
    sel_valid = 1'b0;
    sel       = '0;
    lend      = 1'b0;
    if ((int'(owner) < NUM_CH) && (cnt_r[chx(CHX_W'(owner))] != '0)) begin
      sel_valid = load;
      sel       = CHX_W'(owner);
    end else begin
      for (int k = NUM_CH - 1; k >= 0; k--) begin
        if (cnt_r[chx(CHX_W'(ring_add(32'(rr_r), k, NUM_CH)))] != '0) begin
          sel_valid = load;
          sel       = CHX_W'(ring_add(32'(rr_r), k, NUM_CH));
          lend      = load;
        end
      end
    end
    pop_idx  = base[chx(sel)] + head_r[chx(sel)];
    pop_ent  = ent_r[pop_idx];
    pop_cur  = (pop_ent.stamp.epoch == i_epoch[chx(sel)]);
    pop_live = pop_cur && !gen_stale(pop_ent.stamp.sf_cnt, pop_ent.stamp.arr_blk, pop_ent.slot, i_sf_cnt[chx(sel)], i_arr_blk[chx(sel)]);
  end

  assign o_cv_pop     = sel_valid && pop_ent.lanes;
  assign o_cv_pop_idx = pop_ent.cv;

  // ---------------------------------------------------------------------------
  // Mask expansion: bit lane + 48 hi
  // ---------------------------------------------------------------------------
  logic [ROW_BITS-1:0] mask;

  assign mask = tog_mask(pop_ent.lanes, pop_ent.cnt, pop_ent.payload, i_cv[pop_ent.cv]);

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  logic [CHX_W-1:0] wch;

  assign wch = CHX_W'(i_wr_ch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      cnt_r  <= '0;
      used_r <= '0;
      rr_r   <= '0;
      turn_r <= '0;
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
          used_n     = used_n - 1'b1;
          cnt_n      = cnt_n - 1'b1;
          head_r[c] <= wrap_inc(head_r[c], size[c]);
        end
        if (i_wr_ch == ch_t'(c)) begin
          for (int p = 0; p < WR_PORTS; p++) begin
            if (i_wr[p]) begin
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
      if (load) turn_r <= turn_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [Q_W-1:0] t;
    t = tail_r[chx(wch)];
    for (int p = 0; p < WR_PORTS; p++) begin
      if (i_wr[p]) begin
        ent_r[base[chx(wch)] + t] <= i_wr_ent[p];
        t = wrap_inc(t, size[chx(wch)]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= 1'b0;
      o_stale <= '0;
    end else begin
      if (load) req_r <= sel_valid && pop_live;
      for (int c = 0; c < NUM_CH; c++) begin
        o_stale[c] <= 2'(held_stale && (chx(held_ch) == CHX_W'(c)))
                      + 2'(sel_valid && !pop_live && (chx(sel) == CHX_W'(c)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_tog_ch    <= ch_t'(sel);
      o_tog_slot  <= pop_ent.slot;
      o_tog_hi    <= pop_ent.hi;
      o_tog_mask  <= mask;
      req_stamp_r <= pop_ent.stamp;
    end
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

  // a request holds still until it is taken or withdrawn as stale
  a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tog_valid && !i_tog_ready |=> (o_tog_valid || held_stale) && $stable(o_tog_mask)
                                    && $stable(o_tog_hi) && $stable(o_tog_slot) && $stable(o_tog_ch));

  a_mask : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tog_valid |-> (o_tog_mask != '0));
`endif

endmodule

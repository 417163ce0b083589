// =============================================================================
// asb_flip_tog_bank.sv : toggle queues of one toggle memory bank
// =============================================================================

// one netlist for all 48 banks
(* keep_hierarchy *)
module asb_flip_tog_bank
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input map_e                            i_map,
  input epoch_t [NUM_CH-1:0]             i_epoch,
  input logic   [NUM_CH-1:0][       1:0] i_sf_cnt,
  input logic   [NUM_CH-1:0][SLOT_W-1:0] i_arr_blk,
  input logic   [NUM_CH-1:0]             i_flush,

  // reservation by the merge stage
  input  ch_t                    i_rsv_ch,
  input  logic [       1:0]      i_rsv,
  output logic [NUM_CH-1:0][1:0] o_room,

  // entries, one cycle after their reservation
  input ch_t                     i_wr_ch,
  input logic     [WR_PORTS-1:0] i_wr,
  input tog_ent_t [WR_PORTS-1:0] i_wr_ent,

  // stored column vectors
  input  logic [CV_DEPTH-1:0][POOL_LANES-1:0][CW_HI_W-1:0] i_cv,
  output logic [  NUM_CH-1:0]                              o_cv_pop,
  output logic [  NUM_CH-1:0][      CV_W-1:0]              o_cv_pop_idx,

  // one masked read-modify-write request per channel
  output logic [NUM_CH-1:0]               o_tog_valid,
  input  logic [NUM_CH-1:0]               i_tog_ready,
  output logic [NUM_CH-1:0][  SLOT_W-1:0] o_tog_slot,
  output logic [NUM_CH-1:0][ CW_HI_W-1:0] o_tog_hi,
  output logic [NUM_CH-1:0][ROW_BITS-1:0] o_tog_mask,

  // pops and discards
  output logic [NUM_CH-1:0]      o_pop,
  output logic [NUM_CH-1:0][1:0] o_stale,
  output logic [NUM_CH-1:0]      o_held,
  output logic [NUM_CH-1:0]      o_busy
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
  tog_ent_t                          ent_r  [TQ_DEPTH];
  logic     [NUM_CH-1:0][   Q_W-1:0] head_r;
  logic     [NUM_CH-1:0][   Q_W-1:0] tail_r;
  logic     [NUM_CH-1:0][QCNT_W-1:0] cnt_r;
  logic     [NUM_CH-1:0][QCNT_W-1:0] used_r;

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
  // Service
  // ---------------------------------------------------------------------------
  // Each channel loads its own request register whenever it is empty or
  // taken, so its timing rests on its own memory engine alone.
  // A held request whose block slot has been recycled by a block event, or
  // whose epoch has ended, is withdrawn without a handshake, so that it can
  // never reach the block that now occupies the slot.
  logic   [NUM_CH-1:0] req_r;
  stamp_t       [NUM_CH-1:0] req_stamp_r;
  stale_bound_t [NUM_CH-1:0] req_bound_r;
  logic         [NUM_CH-1:0] held_cur;
  logic         [NUM_CH-1:0] held_stale;

  // The stale bounds of a held request are formed when it is loaded, so that
  // only the present position is compared on the way to o_tog_valid.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      held_cur[c] = (req_stamp_r[c].epoch == i_epoch[c]);
      held_stale[c] = req_r[c] && (!held_cur[c] || stale_at(req_bound_r[c], i_sf_cnt[c], i_arr_blk[c]));
    end
  end

  assign o_tog_valid = req_r & ~held_stale;
  assign o_held      = req_r;

  logic     [NUM_CH-1:0] load;
  logic     [NUM_CH-1:0] sel_valid;
  // One variable, so simulation reads the head once.
  tog_ent_t [NUM_CH-1:0] pop_ent  /* verilator public_flat_rd */;
  logic     [NUM_CH-1:0] pop_cur;
  logic     [NUM_CH-1:0] pop_live;
  tog_req_t [NUM_CH-1:0] req;

  // head entry and column vector within the share range
  for (genvar c = 0; c < NUM_CH; c++) begin : g_pop
    localparam int QLO = part_lo(c, NUM_CH, TQ_DEPTH);
    localparam int QEND = part_end(c, NUM_CH, TQ_DEPTH);
    localparam int VLO = part_lo(c, NUM_CH, CV_DEPTH);
    localparam int VEND = part_end(c, NUM_CH, CV_DEPTH);

    logic     [       Q_W-1:0]              head;
    tog_ent_t                               ent;
    logic     [POOL_LANES-1:0][CW_HI_W-1:0] cv_hi;

    assign head = base[c] + head_r[c];

    always_comb begin
      ent   = '0;
      cv_hi = '0;
      for (int e = QLO; e < QEND; e++) begin
        if (head == Q_W'(e)) ent = ent_r[e];
      end
      for (int v = VLO; v < VEND; v++) begin
        if (ent.cv == CV_W'(v)) cv_hi = i_cv[v];
      end
    end

    assign pop_ent[c] = ent;
    assign req[c]     = tog_req(ent.lanes, ent.cnt, ent.payload, cv_hi);
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      load[c] = !o_tog_valid[c] || i_tog_ready[c];
      sel_valid[c] = load[c] && (cnt_r[c] != '0) && !i_flush[c];
      pop_cur[c] = (pop_ent[c].stamp.epoch == i_epoch[c]);
      pop_live[c] = pop_cur[c] &&
          !gen_stale(pop_ent[c].stamp.sf_cnt, pop_ent[c].stamp.arr_blk, pop_ent[c].slot, i_sf_cnt[c], i_arr_blk[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_cv_pop[c]     = sel_valid[c] && pop_ent[c].lanes;
      o_cv_pop_idx[c] = pop_ent[c].cv;
    end
  end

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
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [QCNT_W-1:0] cnt_n;
        logic [QCNT_W-1:0] used_n;
        logic [QCNT_W-1:0] used_rsv[4];
        logic [Q_W-1:0]    tail_n;
        cnt_n  = cnt_r[c];
        used_n = used_r[c];
        tail_n = tail_r[c];
        if (sel_valid[c]) begin
          used_n = used_n - 1'b1;
          cnt_n  = cnt_n - 1'b1;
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

        // The reservation comes late from the merge, so the count is formed
        // for each reservation and the reservation picks one.
        for (int r = 0; r < 4; r++) used_rsv[r] = used_n + QCNT_W'(r);
        if (i_rsv_ch == ch_t'(c)) used_n = used_rsv[i_rsv];

        cnt_r[c]  <= cnt_n;
        used_r[c] <= used_n;
        tail_r[c] <= tail_n;

        // epoch change
        if (i_flush[c]) begin
          head_r[c] <= '0;
          tail_r[c] <= '0;
          cnt_r[c]  <= '0;
          used_r[c] <= '0;
        end
      end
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
  // Request registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      o_pop   <= '0;
      o_stale <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (load[c]) req_r[c] <= sel_valid[c] && pop_live[c];
        if (i_flush[c]) req_r[c] <= 1'b0;
        o_pop[c]   <= sel_valid[c];
        o_stale[c] <= 2'(held_stale[c] && !i_flush[c]) + 2'(sel_valid[c] && !pop_live[c]);
      end
    end
  end

  // The request is held in its compact form and the mask is decoded behind
  // the register, which keeps 193 of the 510 bits in flops.
  tog_req_t [NUM_CH-1:0] req_bits_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (load[c]) begin
        o_tog_slot[c]  <= pop_ent[c].slot;
        o_tog_hi[c]    <= pop_ent[c].hi;
        req_bits_r[c]  <= req[c];
        req_stamp_r[c] <= pop_ent[c].stamp;
        req_bound_r[c] <= stale_bound(pop_ent[c].stamp.sf_cnt, pop_ent[c].stamp.arr_blk, pop_ent[c].slot);
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_mask
    assign o_tog_mask[c] = tog_req_mask(req_bits_r[c]);
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) o_busy[c] = (used_r[c] != '0) || req_r[c];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // recycled slots allowed by plusarg
  logic stale_ok;

  initial stale_ok = $test$plusargs("asb_flip_stale_ok");

  logic [NUM_CH-1:0][SLOT_W-1:0] arr_seen_r;
  logic [NUM_CH-1:0]             evt;
  logic [NUM_CH-1:0]             late_entry;

  always_ff @(posedge i_clk) arr_seen_r <= i_arr_blk;

  // toggles late for a block event
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      evt[c]        = (i_arr_blk[c] != arr_seen_r[c]);
      late_entry[c] = req_r[c] && held_cur[c] && (o_tog_slot[c] == i_arr_blk[c]);
      for (int k = 0; k < TQ_DEPTH; k++) begin
        logic [Q_W-1:0] idx;
        idx = base[c] + Q_W'((QCNT_W'(head_r[c]) + QCNT_W'(k) >= size[c])
                               ? (QCNT_W'(head_r[c]) + QCNT_W'(k) - size[c])
                               : (QCNT_W'(head_r[c]) + QCNT_W'(k)));
        if ((QCNT_W'(k) < cnt_r[c]) && (ent_r[idx].stamp.epoch == i_epoch[c])
            && (ent_r[idx].slot == i_arr_blk[c])) begin
          late_entry[c] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    a_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (used_r[c] <= size[c]) && (cnt_r[c] <= used_r[c]));

    a_gen_stale :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok)
      !(sel_valid[c] && pop_cur[c] && !pop_live[c]) && !(held_stale[c] && held_cur[c]));

    a_evt_exiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok) evt[c] |-> !late_entry[c]);

    // no request into the readout slot
    a_readout :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tog_valid[c] |-> (o_tog_slot[c] != i_arr_blk[c]));

    // request stable until taken
    // verilog_format: off
    a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush[c])
      o_tog_valid[c] && !i_tog_ready[c] |=> (o_tog_valid[c] || held_stale[c])
                                            && $stable(o_tog_mask[c]) && $stable(o_tog_hi[c])
                                            && $stable(o_tog_slot[c]));
    // verilog_format: on

    a_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tog_valid[c] |-> (o_tog_mask[c] != '0));
  end
`endif

endmodule

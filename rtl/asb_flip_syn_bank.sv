// =============================================================================
// asb_flip_syn_bank.sv : crossing update queues of one syndrome bank
// =============================================================================

// one netlist for all 48 banks
(* keep_hierarchy *)
module asb_flip_syn_bank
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
  input syn_ent_t [WR_PORTS-1:0] i_wr_ent,

  // one update port per channel towards its store instance
  output logic [NUM_CH-1:0]              o_upd_valid,
  output logic [NUM_CH-1:0][ SLOT_W-1:0] o_upd_slot,
  output logic [NUM_CH-1:0][CW_HI_W-1:0] o_upd_hi,
  output logic [NUM_CH-1:0][  SYN_W-1:0] o_upd_val,

  // pops, landings and discards
  output logic [NUM_CH-1:0]             o_pop,
  output logic [NUM_CH-1:0]             o_dec_valid,
  output logic [NUM_CH-1:0][SLOT_W-1:0] o_dec_slot,
  output logic [NUM_CH-1:0][       1:0] o_stale,
  output logic [NUM_CH-1:0]             o_held,
  output logic [NUM_CH-1:0]             o_busy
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
  syn_ent_t                          ent_r  [SQ_DEPTH];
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
  // Every channel takes its own head entry in every cycle. An entry written
  // into an empty share goes straight to the output.
  logic     [ CHX_W-1:0] wch;
  logic     [NUM_CH-1:0] sel_valid;
  logic     [NUM_CH-1:0] bypass;
  // One variable, so simulation reads the head once.
  syn_ent_t [NUM_CH-1:0] pop_ent  /* verilator public_flat_rd */;
  logic     [NUM_CH-1:0] pop_cur;
  logic     [NUM_CH-1:0] pop_live;

  assign wch = CHX_W'(i_wr_ch);

  // head entry within the share range
  syn_ent_t [NUM_CH-1:0] head_ent;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_head
    localparam int QLO = part_lo(c, NUM_CH, SQ_DEPTH);
    localparam int QEND = part_end(c, NUM_CH, SQ_DEPTH);

    logic     [Q_W-1:0] head;
    syn_ent_t           ent;

    assign head = base[c] + head_r[c];

    always_comb begin
      ent = '0;
      for (int e = QLO; e < QEND; e++) begin
        if (head == Q_W'(e)) ent = ent_r[e];
      end
    end

    assign head_ent[c] = ent;
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic own_wr;
      own_wr = i_wr[0] && (chx(wch) == CHX_W'(c));
      bypass[c] = (cnt_r[c] == '0) && own_wr;
      sel_valid[c] = ((cnt_r[c] != '0) || own_wr) && !i_flush[c];
      pop_ent[c] = bypass[c] ? i_wr_ent[0] : head_ent[c];
      pop_cur[c] = (pop_ent[c].stamp.epoch == i_epoch[c]);
      pop_live[c] = pop_cur[c] &&
          !gen_stale(pop_ent[c].stamp.sf_cnt, pop_ent[c].stamp.arr_blk, pop_ent[c].slot, i_sf_cnt[c], i_arr_blk[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  logic     [WR_PORTS-1:0] wr_q;
  syn_ent_t [WR_PORTS-1:0] wr_q_ent;

  always_comb begin
    if (bypass[chx(wch)]) begin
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
          if (!bypass[c]) begin
            cnt_n = cnt_n - 1'b1;
            head_r[c] <= wrap_inc(head_r[c], size[c]);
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
      if (wr_q[p]) begin
        ent_r[base[chx(wch)] + t] <= wr_q_ent[p];
        t = wrap_inc(t, size[chx(wch)]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  // An update whose slot is recycled by a block event, or whose epoch ends,
  // while it waits in the register is withheld.
  logic   [NUM_CH-1:0] upd_r;
  stamp_t [NUM_CH-1:0] upd_stamp_r;
  logic   [NUM_CH-1:0] held_cur;
  logic   [NUM_CH-1:0] held_stale;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      held_cur[c] = (upd_stamp_r[c].epoch == i_epoch[c]);
      held_stale[c] = upd_r[c] && (!held_cur[c] || gen_stale(upd_stamp_r[c].sf_cnt, upd_stamp_r[c].arr_blk,
                                                             o_upd_slot[c], i_sf_cnt[c], i_arr_blk[c]));
    end
  end

  assign o_upd_valid = upd_r & ~held_stale;
  assign o_held      = upd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r       <= '0;
      o_pop       <= '0;
      o_dec_valid <= '0;
      o_stale     <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        upd_r[c]       <= sel_valid[c] && pop_live[c];
        o_pop[c]       <= sel_valid[c];
        o_dec_valid[c] <= sel_valid[c] && pop_cur[c];
        o_stale[c]     <= 2'(held_stale[c] && !i_flush[c]) + 2'(sel_valid[c] && !pop_live[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_upd_slot[c]  <= pop_ent[c].slot;
      o_upd_hi[c]    <= pop_ent[c].hi;
      o_upd_val[c]   <= pop_ent[c].val;
      upd_stamp_r[c] <= pop_ent[c].stamp;
      o_dec_slot[c]  <= pop_ent[c].slot;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) o_busy[c] = (used_r[c] != '0) || upd_r[c];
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

  // At a block event the old FROZEN slot becomes the arriving slot and the
  // old G1 slot the new FROZEN slot. No queued or held update may target them.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [SLOT_W-1:0] old_frozen;
      logic [SLOT_W-1:0] old_g1;
      evt[c]        = (i_arr_blk[c] != arr_seen_r[c]);
      old_frozen    = i_arr_blk[c];
      old_g1        = slot_sub(i_arr_blk[c], SLOT_W'(ROLE_FROZEN));
      late_entry[c] = upd_r[c] && held_cur[c] && ((o_upd_slot[c] == old_frozen) || (o_upd_slot[c] == old_g1));
      for (int k = 0; k < SQ_DEPTH; k++) begin
        logic [Q_W-1:0] idx;
        idx = base[c] + Q_W'((QCNT_W'(head_r[c]) + QCNT_W'(k) >= size[c])
                               ? (QCNT_W'(head_r[c]) + QCNT_W'(k) - size[c])
                               : (QCNT_W'(head_r[c]) + QCNT_W'(k)));
        if ((QCNT_W'(k) < cnt_r[c]) && (ent_r[idx].stamp.epoch == i_epoch[c])
            && ((ent_r[idx].slot == old_frozen) || (ent_r[idx].slot == old_g1))) begin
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

    a_evt_frozen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_ok) evt[c] |-> !late_entry[c]);
  end

  a_wr_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_wr) |-> (int'(i_wr_ch) < NUM_CH));
`endif

endmodule

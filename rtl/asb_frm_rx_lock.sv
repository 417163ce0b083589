// =============================================================================
// asb_frm_rx_lock.sv : calendar, rotation and per-channel lock machines
// =============================================================================

module asb_frm_rx_lock
  import asb_pkg::*;
#(
  parameter  int NUM_CH = MAX_CH,
  localparam int OFF_W  = $clog2(SYMS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // compare results of one aligned cycle
  input logic             i_valid,
  input logic [ SYMS-1:0] i_cand,
  input ch_t  [ SYMS-1:0] i_cand_ch,
  input logic             i_found,
  input logic [OFF_W-1:0] i_off,
  input ch_t              i_ch,

  // configuration, registered
  input map_e                 i_map,
  input logic [   NUM_CH-1:0] i_rx_rst,
  input logic [FRM_CFG_W-1:0] i_lock_cnt,
  input logic [FRM_CFG_W-1:0] i_unlock_cnt,

  output logic                 o_valid,
  output logic    [ OFF_W-1:0] o_rot,
  output rx_tag_t              o_tag,
  output logic    [NUM_CH-1:0] o_locked,
  output logic    [NUM_CH-1:0] o_lof,
  output logic    [NUM_CH-1:0] o_lock
);

  // verilog_format: off
  localparam int CNT_W = FRM_CFG_W;
  localparam int PAD_N = 1 << OFF_W;
  // verilog_format: on

  typedef enum logic [1:0] {
    ST_HUNT    = 2'd0,
    ST_PRESYNC = 2'd1,
    ST_LOCKED  = 2'd2
  } lock_e;

  typedef logic [SF_POS_W-1:0] pos_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic   [ OFF_W-1:0]            rot_r;
  logic   [       1:0]            slot_r;
  lock_e  [NUM_CH-1:0]            state_r;
  logic   [NUM_CH-1:0][CNT_W-1:0] count_r;
  pos_t   [NUM_CH-1:0]            mk_pos_r;  // marker frame, next own cycle
  pos_t   [NUM_CH-1:0]            sf_pos_r;  // chain, next own cycle
  epoch_t [NUM_CH-1:0]            epoch_r;
  logic   [NUM_CH-1:0]            rx_rst_d_r;

  lock_e  [NUM_CH-1:0]            state_nxt;
  logic   [NUM_CH-1:0][CNT_W-1:0] count_nxt;
  pos_t   [NUM_CH-1:0]            mk_pos_nxt;
  pos_t   [NUM_CH-1:0]            sf_pos_nxt;
  epoch_t [NUM_CH-1:0]            epoch_nxt;
  logic   [NUM_CH-1:0]            lof_nxt;
  logic   [NUM_CH-1:0]            lock_nxt;
  pos_t   [NUM_CH-1:0]            pos_cur;

  // ---------------------------------------------------------------------------
  // Effective counts
  // ---------------------------------------------------------------------------
  logic   [   CNT_W:0]            lock_eff;
  logic   [   CNT_W:0]            unlock_eff;

  assign lock_eff   = (i_lock_cnt == '0) ? (CNT_W + 1)'(1) : {1'b0, i_lock_cnt};
  assign unlock_eff = (i_unlock_cnt == '0) ? (CNT_W + 1)'(1) : {1'b0, i_unlock_cnt};

  // ---------------------------------------------------------------------------
  // Line decision: search while every channel hunts, otherwise hold
  // ---------------------------------------------------------------------------
  logic  [ PAD_N-1:0] cand_pad;
  ch_t   [ PAD_N-1:0] cand_ch_pad;
  lock_e [NUM_CH-1:0] state_eff;
  logic               hold;
  logic               take;
  logic  [ OFF_W-1:0] rot_cur;
  logic  [       1:0] slot_cur;
  ch_t                owner;
  logic               held_hit;
  ch_t                held_ch;
  logic               held_ok;
  logic               match;

  // padded to a power of two, so no read can pass the end
  assign cand_pad    = {{(PAD_N-SYMS){1'b0}}, i_cand};
  assign cand_ch_pad = {{(CH_W*(PAD_N-SYMS)){1'b0}}, i_cand_ch};

  always_comb begin
    hold = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      state_eff[c] = i_rx_rst[c] ? ST_HUNT : state_r[c];
      hold         = hold | (state_eff[c] != ST_HUNT);
    end

    take     = i_valid && !hold && i_found;
    rot_cur  = take ? i_off : rot_r;
    slot_cur = take ? ch_first_slot(i_map, i_ch) : slot_r;
    owner    = slot_owner(i_map, slot_cur);

    // held rotation: only symbol 0 of the aligned cycle is checked
    // verilog_format: off
    held_hit = cand_pad[rot_r];
    held_ch  = cand_ch_pad[rot_r];
    held_ok  = held_hit
               && (held_ch == owner)
               && ((i_map == MAP_1X400) || (slot_cur == ch_first_slot(i_map, owner)));
    // verilog_format: on

    match    = take || (hold && held_ok);
  end

  // ---------------------------------------------------------------------------
  // Lock machines and position counters
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic           own;
      logic           hit;
      logic           restart;
      pos_t           mk_cur;
      logic [CNT_W:0] count_inc;

      own           = i_valid && (owner == ch_t'(c));
      hit           = own && match && !i_rx_rst[c];
      restart       = 1'b0;
      mk_cur        = mk_pos_r[c];
      count_inc     = {1'b0, count_r[c]} + (CNT_W + 1)'(1);

      state_nxt[c]  = state_eff[c];
      count_nxt[c]  = i_rx_rst[c] ? '0 : count_r[c];
      mk_pos_nxt[c] = mk_pos_r[c];
      sf_pos_nxt[c] = sf_pos_r[c];
      epoch_nxt[c]  = epoch_r[c];
      lof_nxt[c]    = 1'b0;
      lock_nxt[c]   = 1'b0;
      pos_cur[c]    = sf_pos_r[c];

      if (i_rx_rst[c] && !rx_rst_d_r[c]) begin
        epoch_nxt[c] = epoch_r[c] + epoch_t'(1);
      end

      if (own) begin
        unique case (state_eff[c])
          ST_HUNT: begin
            if (hit) begin
              mk_cur = '0;
              if (lock_eff == (CNT_W + 1)'(1)) begin
                restart = 1'b1;
              end else begin
                state_nxt[c] = ST_PRESYNC;
                count_nxt[c] = CNT_W'(1);
              end
            end
          end
          ST_PRESYNC: begin
            if (mk_cur == '0) begin
              if (!hit) begin
                state_nxt[c] = ST_HUNT;
                count_nxt[c] = '0;
              end else if (count_inc >= lock_eff) begin
                restart = 1'b1;
              end else begin
                count_nxt[c] = count_inc[CNT_W-1:0];
              end
            end
          end
          ST_LOCKED: begin
            if (mk_cur == '0) begin
              if (hit) begin
                count_nxt[c] = '0;
              end else if (count_inc >= unlock_eff) begin
                state_nxt[c] = ST_HUNT;
                count_nxt[c] = '0;
                lof_nxt[c]   = 1'b1;
                epoch_nxt[c] = epoch_r[c] + epoch_t'(1);
              end else begin
                count_nxt[c] = count_inc[CNT_W-1:0];
              end
            end
          end
          default: begin
            state_nxt[c] = ST_HUNT;
          end
        endcase

        // restart of the chain at this superframe
        if (restart) begin
          state_nxt[c] = ST_LOCKED;
          count_nxt[c] = '0;
          pos_cur[c]   = '0;
          lock_nxt[c]  = 1'b1;
          epoch_nxt[c] = epoch_r[c] + epoch_t'(1);
        end

        sf_pos_nxt[c] = (pos_cur[c] == pos_t'(SF_TICKS - 1)) ? '0 : pos_cur[c] + pos_t'(1);
        mk_pos_nxt[c] = (mk_cur == pos_t'(SF_TICKS - 1)) ? '0 : mk_cur + pos_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_r      <= '0;
      slot_r     <= '0;
      state_r    <= {NUM_CH{ST_HUNT}};
      count_r    <= '0;
      mk_pos_r   <= '0;
      sf_pos_r   <= '0;
      epoch_r    <= '0;
      rx_rst_d_r <= '0;
    end else begin
      if (i_valid) begin
        rot_r  <= rot_cur;
        slot_r <= slot_cur + 2'd1;
      end
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      mk_pos_r   <= mk_pos_nxt;
      sf_pos_r   <= sf_pos_nxt;
      epoch_r    <= epoch_nxt;
      rx_rst_d_r <= i_rx_rst;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag of the aligned cycle
  // ---------------------------------------------------------------------------
  rx_tag_t tag_nxt;

  always_comb begin
    tag_nxt      = '0;
    tag_nxt.ch   = owner;
    tag_nxt.slot = slot_cur;
    for (int c = 0; c < NUM_CH; c++) begin
      if (owner == ch_t'(c)) begin
        tag_nxt.live   = (state_nxt[c] == ST_LOCKED);
        tag_nxt.sf_pos = pos_cur[c];
        tag_nxt.epoch  = epoch_nxt[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid  <= 1'b0;
      o_locked <= '0;
      o_lof    <= '0;
      o_lock   <= '0;
    end else begin
      o_valid <= i_valid;
      for (int c = 0; c < NUM_CH; c++) begin
        o_locked[c] <= (state_nxt[c] == ST_LOCKED);
      end
      o_lof  <= lof_nxt;
      o_lock <= lock_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rot <= rot_cur;
    o_tag <= tag_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_r < OFF_W'(SYMS));

  a_rot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |=> $stable(rot_r));

  a_live_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_tag.live |-> (o_locked & (NUM_CH'(1) << o_tag.ch)) != '0);

  // verilog_format: off
  a_tag_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_tag.ch == slot_owner($past(i_map), o_tag.slot));
  // verilog_format: on

  a_tag_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_tag.sf_pos < SF_POS_W'(SF_TICKS));

  a_pulse_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_lof | o_lock) != '0 |-> o_valid && ((o_lof | o_lock) == (NUM_CH'(1) << o_tag.ch)));

  a_restart_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock != '0 |-> o_tag.live && (o_tag.sf_pos == '0));

  a_lof_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lof != '0 |-> !o_tag.live);

  a_take_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !hold && (owner == i_ch));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk_take
    a_take_not_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take && (i_ch == ch_t'(c)) |-> !i_rx_rst[c]);
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    a_pos_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sf_pos_r[c] < pos_t'(SF_TICKS)) && (mk_pos_r[c] < pos_t'(SF_TICKS)));

    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[c] inside {ST_HUNT, ST_PRESYNC, ST_LOCKED});

    a_hunt_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[c] == ST_HUNT |-> count_r[c] == '0);

    a_presync_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[c] == ST_PRESYNC |-> count_r[c] != '0);

    a_locked_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[c] == ST_LOCKED |-> mk_pos_r[c] == sf_pos_r[c]);

    // verilog_format: off
    a_state_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[c] == ST_HUNT && !i_rx_rst[c] |=> state_r[c] != ST_LOCKED || $past(lock_eff) == (CNT_W+1)'(1));
    // verilog_format: on

    a_pulse_excl :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lof[c] && o_lock[c]));

    // verilog_format: off
    a_lock_entry : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock[c] |-> o_locked[c] && ($past(state_r[c]) != ST_LOCKED));
    // verilog_format: on

    // verilog_format: off
    a_lof_exit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lof[c] |-> !o_locked[c] && ($past(state_r[c]) == ST_LOCKED));
    // verilog_format: on

    a_reset_hunt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_rst[c] |=> (state_r[c] == ST_HUNT));
  end
`endif

endmodule

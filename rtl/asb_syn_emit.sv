// =============================================================================
// asb_syn_emit.sv : row group assembly and row emission
// =============================================================================

module asb_syn_emit
  import asb_pkg::*;
  import asb_syn_pkg::*;
#(
  parameter int NUM_CH      = MAX_CH,
  parameter int BUILT_BANKS = BANKS
) (
  input logic i_clk,
  input logic i_rst_n,

  // Chase output
  input logic                    i_valid,
  input logic    [INFO_BITS-1:0] i_info,
  input rx_tag_t                 i_tag,
  input logic    [   NUM_CH-1:0] i_rx_rst,

  // slot nonzero flags for the uncorrectable flag
  input logic [NUM_CH-1:0][WIN_SLOTS-1:0] i_nzany,

  // emitted rows, one tick per cycle
  output syn_tick_t                                   o_tick,
  output logic      [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] o_rows,
  output acc_ctl_t  [        BANKS-1:0]               o_acc
);

  // verilog_format: off
  localparam int INFO_ROWS = GRP_ROWS * ROW_INFO;        // 3360
  localparam int BUFS      = 2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Input register, info bits in group order (bit 10 j + l is bit j of word l)
  // ---------------------------------------------------------------------------
  // The channel resets are registered with the tick, so that a tick is idle
  // when its channel is in reset in the cycle in which it is presented.
  logic                    in_valid_r;
  logic    [   NUM_CH-1:0] rx_rst_r;
  /* verilator lint_off UNUSEDSIGNAL */
  rx_tag_t                 in_tag_r;  // calendar slot unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [INFO_BITS-1:0] in_info_r;
  logic    [INFO_BITS-1:0] info_grp;

  always_comb begin
    for (int j = 0; j < HAM_K; j++) begin
      for (int l = 0; l < HAM_WORDS; l++) begin
        info_grp[HAM_WORDS*j+l] = i_info[HAM_K*l+j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      rx_rst_r   <= '0;
    end else begin
      in_valid_r <= i_valid;
      rx_rst_r   <= i_rx_rst;
    end
  end

  always_ff @(posedge i_clk) begin
    in_tag_r  <= i_tag;
    in_info_r <= info_grp;
  end

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  logic      [     NUM_CH-1:0]                  chain_r;
  logic      [     NUM_CH-1:0]                  drain_r;
  epoch_t    [     NUM_CH-1:0]                  cepoch_r;
  logic      [     NUM_CH-1:0][            1:0] cyc_r;
  logic      [     NUM_CH-1:0]                  gpar_r;
  logic      [     NUM_CH-1:0][     PEND_W-1:0] pend_r;
  logic      [     NUM_CH-1:0][      ROW_W-1:0] rnxt_r;
  logic      [     NUM_CH-1:0][     SLOT_W-1:0] arr_r;
  logic      [     NUM_CH-1:0][            1:0] sfc_r;
  logic      [     NUM_CH-1:0][  ARR_CNT_W-1:0] narr_r;
  logic      [     NUM_CH-1:0][EVT_TICKS_W-1:0] evtc_r;
  logic      [     NUM_CH-1:0]                  uncorr_r;

  // ---------------------------------------------------------------------------
  // Tick decision
  // ---------------------------------------------------------------------------
  logic      [     NUM_CH-1:0]                  chsel;
  logic                                         rst_ch;
  logic                                         chain_cur;
  logic                                         drain_cur;
  epoch_t                                       cepoch_cur;
  logic      [            1:0]                  cyc_cur;
  logic                                         gpar_cur;
  logic      [     PEND_W-1:0]                  pend_cur;
  logic      [      ROW_W-1:0]                  rnxt_cur;
  logic      [     SLOT_W-1:0]                  arr_cur;
  logic      [            1:0]                  sfc_cur;
  logic      [  ARR_CNT_W-1:0]                  narr_cur;
  logic      [EVT_TICKS_W-1:0]                  evtc_cur;
  logic                                         uncorr_cur;
  logic      [  WIN_SLOTS-1:0]                  nzany_cur;
  logic                                         restart;
  logic                                         cont;
  logic                                         drain_tick;
  logic                                         live_tick;
  logic      [            1:0]                  cyc;
  logic                                         gpar;
  logic      [       PEND_W:0]                  pend_in;
  logic      [      ROW_W-1:0]                  rcur;
  logic      [     SLOT_W-1:0]                  acur;
  logic      [     SLOT_W-1:0]                  anxt;
  logic      [        ROW_W:0]                  left;
  logic      [            1:0]                  nrows;
  logic                                         ends;
  logic      [  ROW_POS_W-1:0]                  gpos;
  logic                                         bsel;
  logic                                         deliver;
  logic      [            1:0]                  sfc_nxt;
  logic      [  ARR_CNT_W-1:0]                  narr_nxt;
  logic      [EVT_TICKS_W-1:0]                  evtc_nxt;
  logic                                         uncorr_nxt;
  syn_tick_t                                    t1;

  // state of the tick's channel, never one past NUM_CH
  always_comb begin
    rst_ch     = 1'b0;
    chain_cur  = 1'b0;
    drain_cur  = 1'b0;
    cepoch_cur = '0;
    cyc_cur    = '0;
    gpar_cur   = 1'b0;
    pend_cur   = '0;
    rnxt_cur   = '0;
    arr_cur    = '0;
    sfc_cur    = '0;
    narr_cur   = '0;
    evtc_cur   = '0;
    uncorr_cur = 1'b0;
    nzany_cur  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      chsel[c] = (NUM_CH == 1) || (in_tag_r.ch == ch_t'(c));
      if (chsel[c]) begin
        rst_ch     = rx_rst_r[c];
        chain_cur  = chain_r[c];
        drain_cur  = drain_r[c];
        cepoch_cur = cepoch_r[c];
        cyc_cur    = cyc_r[c];
        gpar_cur   = gpar_r[c];
        pend_cur   = pend_r[c];
        rnxt_cur   = rnxt_r[c];
        arr_cur    = arr_r[c];
        sfc_cur    = sfc_r[c];
        narr_cur   = narr_r[c];
        evtc_cur   = evtc_r[c];
        uncorr_cur = uncorr_r[c];
        nzany_cur  = i_nzany[c];
      end
    end
  end

  always_comb begin
    // verilog_format: off
    restart    = in_valid_r && in_tag_r.live && (in_tag_r.sf_pos == '0) && !rst_ch
                 && (!chain_cur || (in_tag_r.epoch != cepoch_cur));
    cont       = in_valid_r && !restart && chain_cur && in_tag_r.live
                 && (in_tag_r.epoch == cepoch_cur) && !rst_ch;
    drain_tick = in_valid_r && !restart && !cont && !rst_ch
                 && (drain_cur || (chain_cur && (narr_cur >= ARR_CNT_W'(DELIVER_FROM))));
    live_tick  = restart || cont;

    // schedule, a function of the channel cycle count alone
    cyc     = restart ? 2'd0 : cyc_cur;
    gpar    = restart ? 1'b0 : gpar_cur;
    pend_in = {1'b0, (restart ? PEND_W'(0) : pend_cur)} + ((cyc == 2'd2) ? (PEND_W+1)'(GRP_ROWS) : '0);
    rcur    = restart ? '0 : rnxt_cur;
    acur    = restart ? '0 : arr_cur;
    left    = (ROW_W+1)'(BLK_ROWS) - {1'b0, rcur};
    nrows   = 2'(MAX_ROWS_TICK);
    if (pend_in < (PEND_W+1)'(nrows)) nrows = 2'(pend_in);
    if (left < (ROW_W+1)'(nrows)) nrows = 2'(left);
    ends    = (nrows != 2'd0) && (left == (ROW_W+1)'(nrows));
    gpos    = ROW_POS_W'((PEND_W+1)'(GRP_ROWS) - pend_in);
    bsel    = (cyc == 2'd2) ? gpar : !gpar;
    anxt    = ends ? slot_add(acur, SLOT_W'(1)) : acur;
    deliver = drain_tick || (live_tick && (narr_cur >= ARR_CNT_W'(DELIVER_FROM)));
    // verilog_format: on

    sfc_nxt = restart ? 2'd0 : ((ends && (acur == SLOT_W'(WIN_SLOTS - 1))) ? sfc_cur + 2'd1 : sfc_cur);

    narr_nxt = restart ? '0 : narr_cur;
    if (ends && live_tick && (narr_nxt != '1)) narr_nxt = narr_nxt + 1'b1;

    if (restart) evtc_nxt = EVT_TICKS_W'(FIRST_TICKS);
    else if (ends) evtc_nxt = BLK_TICKS[anxt];
    else evtc_nxt = evtc_cur - 1'b1;

    // the exiting block's row codewords are in FROZEN, its column codewords in G1
    uncorr_nxt = uncorr_cur;
    if (ends && live_tick) begin
      uncorr_nxt = 1'b0;
      for (int s = 0; s < WIN_SLOTS; s++) begin
        // verilog_format: off
        if ((SLOT_W'(s) == slot_sub(acur, SLOT_W'(ROLE_FROZEN)))
            || (SLOT_W'(s) == slot_sub(acur, SLOT_W'(ROLE_G1)))) begin
        // verilog_format: on
          uncorr_nxt |= nzany_cur[s];
        end
      end
    end

    // tick record
    t1       = '0;
    t1.valid = in_valid_r;
    t1.ch    = in_tag_r.ch;
    t1.slot  = acur;
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      t1.row_valid[k] = (k < int'(nrows)) && (live_tick || drain_tick);
      t1.row[k]       = rcur + ROW_W'(k);
      t1.hi[k]        = div48(t1.row[k]);
      t1.bank[k]      = CW_BANK_W'(t1.row[k] - ROW_W'(t1.hi[k]) * ROW_W'(BANKS));
    end
    t1.wr          = live_tick;
    t1.rd          = live_tick || drain_tick;
    t1.tag.blk     = acur;
    t1.tag.deliver = deliver;
    t1.tag.uncorr  = uncorr_cur;
    t1.tag.epoch   = restart ? in_tag_r.epoch : cepoch_cur;
    t1.evt         = ends && live_tick;
    t1.wipe        = restart;
    t1.live        = live_tick;
    t1.arr_blk     = anxt;
    t1.sf_cnt      = sfc_nxt;
    t1.nblk        = live_tick ? ((narr_nxt > ARR_CNT_W'(7)) ? 3'd7 : 3'(narr_nxt)) : 3'd0;
    t1.epoch       = in_tag_r.epoch;
    t1.evt_ticks   = evtc_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r  <= '0;
      drain_r  <= '0;
      cepoch_r <= '0;
      cyc_r    <= '0;
      gpar_r   <= '0;
      pend_r   <= '0;
      rnxt_r   <= '0;
      arr_r    <= '0;
      sfc_r    <= '0;
      narr_r   <= '0;
      evtc_r   <= '0;
      uncorr_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (in_valid_r && chsel[c]) begin
          chain_r[c]  <= live_tick;
          drain_r[c]  <= drain_tick && !ends;
          cepoch_r[c] <= restart ? in_tag_r.epoch : cepoch_cur;
          cyc_r[c]    <= (cyc == 2'd2) ? 2'd0 : cyc + 2'd1;
          gpar_r[c]   <= (cyc == 2'd2) ? !gpar : gpar;
          pend_r[c]   <= PEND_W'(pend_in - (PEND_W+1)'(nrows));
          rnxt_r[c]   <= ends ? '0 : rcur + ROW_W'(nrows);
          arr_r[c]    <= anxt;
          sfc_r[c]    <= sfc_nxt;
          narr_r[c]   <= narr_nxt;
          evtc_r[c]   <= evtc_nxt;
          uncorr_r[c] <= uncorr_nxt;
        end
        if (rx_rst_r[c]) begin
          chain_r[c] <= 1'b0;
          drain_r[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row group double buffers
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][BUFS-1:0][GRP_BITS-1:0] grp_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFS; b++) begin
        for (int y = 0; y < GRP_TICKS; y++) begin
          if (in_valid_r && chsel[c] && (gpar == 1'(b)) && (cyc == 2'(y))) begin
            for (int j = 0; j < HAM_K; j++) begin
              grp_r[c][b][GRP_TICKS*HAM_WORDS*j+HAM_WORDS*y+:HAM_WORDS] <= in_info_r[HAM_WORDS*j+:HAM_WORDS];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row select
  // ---------------------------------------------------------------------------
  syn_tick_t                                   t2_r;
  logic      [       NUM_CH-1:0][    BUFS-1:0] src2_r;
  logic      [MAX_ROWS_TICK-1:0][GRP_ROWS-1:0] lane2_r;

  always_ff @(posedge i_clk) begin
    t2_r <= t1;
    if (!i_rst_n) t2_r.valid <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFS; b++) src2_r[c][b] <= chsel[c] && (bsel == 1'(b));
    end
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      lane2_r[k] <= '0;
      for (int p = 0; p < GRP_ROWS; p++) begin
        lane2_r[k][p] <= (int'(gpos) + k == p);
      end
    end
  end

  logic [     GRP_BITS-1:0]               src;
  logic [     GRP_ROWS-1:0][ROW_BITS-1:0] grp_rows;
  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] lane_rows;
  logic [MAX_ROWS_TICK-1:0][   SYN_W-1:0] lane_pos;

  always_comb begin
    src = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFS; b++) begin
        src |= grp_r[c][b] & {GRP_BITS{src2_r[c][b]}};
      end
    end
    for (int p = 0; p < GRP_ROWS; p++) begin
      grp_rows[p] = {src[INFO_ROWS+ROW_PAR*p+:ROW_PAR], src[ROW_INFO*p+:ROW_INFO]};
    end
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      lane_rows[k] = '0;
      for (int p = 0; p < GRP_ROWS; p++) begin
        lane_rows[k] |= grp_rows[p] & {ROW_BITS{lane2_r[k][p]}};
      end
      lane_pos[k] = (t2_r.row[k] < ROW_W'(BLK_ROWS)) ? COL_POS[t2_r.row[k]] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Emitted rows
  // ---------------------------------------------------------------------------
  syn_tick_t                                   t3_r;
  logic      [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] rows3_r;

  always_ff @(posedge i_clk) begin
    t3_r    <= t2_r;
    rows3_r <= lane_rows;
    if (!i_rst_n) t3_r.valid <= 1'b0;
  end

  assign o_tick = t3_r;
  assign o_rows = rows3_r;

  // Each store bank gets its own register copy of the accumulator controls
  // and of P(r), kept apart in synthesis, to avoid one register driving every
  // entry of the 192 banks.
  acc_ctl_t acc_nxt;

  always_comb begin
    acc_nxt.ch  = t2_r.ch;
    acc_nxt.pos = lane_pos;
    for (int k = 0; k < MAX_ROWS_TICK; k++) acc_nxt.row_en[k] = t2_r.valid && t2_r.row_valid[k] && t2_r.wr;
    acc_nxt.add = |acc_nxt.row_en;
  end

  for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_acc_copy
    (* keep *) acc_ctl_t acc_r;

    always_ff @(posedge i_clk) begin
      acc_r <= acc_nxt;
      if (!i_rst_n) begin
        acc_r.add    <= 1'b0;
        acc_r.row_en <= '0;
      end
    end

    assign o_acc[b] = acc_r;
  end

  for (genvar b = BUILT_BANKS; b < BANKS; b++) begin : g_no_acc_copy
    assign o_acc[b] = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // a row group starts with every row of the previous one emitted
  a_group_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && (cyc == 2'd2) |-> (pend_in == (PEND_W+1)'(GRP_ROWS)));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> (int'(in_tag_r.ch) < NUM_CH));

  a_restart_at_sf_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> (in_tag_r.sf_pos == '0));

  // the event of a live chain arrives exactly when the tick count runs out
  a_event_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && cont && ends |-> (evtc_cur == EVT_TICKS_W'(1)));
`endif

endmodule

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
  output acc_ctl_t  [        BANKS-1:0]               o_acc,
  output store_op_t [       NUM_CH-1:0]               o_op
);

  // verilog_format: off
  localparam int INFO_ROWS = GRP_ROWS * ROW_INFO;        // 3360
  localparam int BUFFERS   = 2;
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
  logic    [INFO_BITS-1:0] info_group;

  always_comb begin
    for (int j = 0; j < HAM_K; j++) begin
      for (int l = 0; l < HAM_WORDS; l++) begin
        info_group[HAM_WORDS*j+l] = i_info[HAM_K*l+j];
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
    in_info_r <= info_group;
  end

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  logic      [     NUM_CH-1:0]                  chain_r;
  logic      [     NUM_CH-1:0]                  drain_r;
  epoch_t    [     NUM_CH-1:0]                  chain_epoch_r;
  logic      [     NUM_CH-1:0][            1:0] cycle_r;
  logic      [     NUM_CH-1:0]                  group_parity_r;
  logic      [     NUM_CH-1:0][     PEND_W-1:0] pending_r;
  logic      [     NUM_CH-1:0][      ROW_W-1:0] next_row_r;
  logic      [     NUM_CH-1:0][     SLOT_W-1:0] arr_blk_r;
  logic      [     NUM_CH-1:0][            1:0] sf_cnt_r;
  logic      [     NUM_CH-1:0][  ARR_CNT_W-1:0] arr_cnt_r;
  logic      [     NUM_CH-1:0][EVT_TICKS_W-1:0] evt_ticks_r;
  logic      [     NUM_CH-1:0]                  uncorr_r;

  // ---------------------------------------------------------------------------
  // Tick decision
  // ---------------------------------------------------------------------------
  logic      [     NUM_CH-1:0]                  ch_sel;
  logic                                         ch_rst;
  logic                                         ch_chain;
  logic                                         ch_drain;
  epoch_t                                       ch_chain_epoch;
  logic      [            1:0]                  ch_cycle;
  logic                                         ch_group_parity;
  logic      [     PEND_W-1:0]                  ch_pending;
  logic      [      ROW_W-1:0]                  ch_next_row;
  logic      [     SLOT_W-1:0]                  ch_arr_blk;
  logic      [            1:0]                  ch_sf_cnt;
  logic      [  ARR_CNT_W-1:0]                  ch_arr_cnt;
  logic      [EVT_TICKS_W-1:0]                  ch_evt_ticks;
  logic                                         ch_uncorr;
  logic      [  WIN_SLOTS-1:0]                  ch_nzany;
  logic                                         restart;
  logic                                         continue_tick;
  logic                                         drain_tick;
  logic                                         live_tick;
  logic                                         owed;
  logic                                         fresh;
  logic                                         chain_ends;
  logic      [            1:0]                  cycle;
  logic                                         group_parity;
  logic      [            1:0]                  emit_cycle;
  logic                                         emit_parity;
  logic      [       PEND_W:0]                  pending;
  logic      [      ROW_W-1:0]                  first_row;
  logic      [     SLOT_W-1:0]                  arr_blk;
  logic      [     SLOT_W-1:0]                  arr_blk_nxt;
  logic      [        ROW_W:0]                  rows_left;
  logic      [            1:0]                  tick_rows;
  logic                                         ends;
  logic      [  ROW_POS_W-1:0]                  group_pos;
  logic                                         read_buffer;
  logic                                         deliver;
  logic      [            1:0]                  sf_cnt_nxt;
  logic      [  ARR_CNT_W-1:0]                  arr_cnt_nxt;
  logic      [EVT_TICKS_W-1:0]                  evt_ticks_nxt;
  logic                                         uncorr_nxt;
  syn_tick_t                                    tick1;

  // state of the tick's channel, never one past NUM_CH
  always_comb begin
    ch_rst          = 1'b0;
    ch_chain        = 1'b0;
    ch_drain        = 1'b0;
    ch_chain_epoch  = '0;
    ch_cycle        = '0;
    ch_group_parity = 1'b0;
    ch_pending      = '0;
    ch_next_row     = '0;
    ch_arr_blk      = '0;
    ch_sf_cnt       = '0;
    ch_arr_cnt      = '0;
    ch_evt_ticks    = '0;
    ch_uncorr       = 1'b0;
    ch_nzany        = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      ch_sel[c] = (NUM_CH == 1) || (in_tag_r.ch == ch_t'(c));
      if (ch_sel[c]) begin
        ch_rst          = rx_rst_r[c];
        ch_chain        = chain_r[c];
        ch_drain        = drain_r[c];
        ch_chain_epoch  = chain_epoch_r[c];
        ch_cycle        = cycle_r[c];
        ch_group_parity = group_parity_r[c];
        ch_pending      = pending_r[c];
        ch_next_row     = next_row_r[c];
        ch_arr_blk      = arr_blk_r[c];
        ch_sf_cnt       = sf_cnt_r[c];
        ch_arr_cnt      = arr_cnt_r[c];
        ch_evt_ticks    = evt_ticks_r[c];
        ch_uncorr       = uncorr_r[c];
        ch_nzany        = i_nzany[c];
      end
    end
  end

  // The rows of every channel's next tick and their banks are found from the
  // stored next row ahead of the channel select, to keep the division off the
  // path from the tag. P(r) is looked up in this stage too, so that S2 only
  // copies it into the accumulator controls of every bank. The restart choice
  // of P(r) is left to S2, to keep it off the fanout of the restart decision.
  logic [       NUM_CH-1:0][MAX_ROWS_TICK-1:0][    ROW_W-1:0] chan_rows;
  logic [       NUM_CH-1:0][MAX_ROWS_TICK-1:0][  CW_HI_W-1:0] chan_hi;
  logic [       NUM_CH-1:0][MAX_ROWS_TICK-1:0][CW_BANK_W-1:0] chan_bank;
  logic [MAX_ROWS_TICK-1:0][        ROW_W-1:0]                next_rows;
  logic [MAX_ROWS_TICK-1:0][      CW_HI_W-1:0]                next_hi;
  logic [MAX_ROWS_TICK-1:0][    CW_BANK_W-1:0]                next_bank;
  logic [MAX_ROWS_TICK-1:0][        SYN_W-1:0]                next_pos;

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      next_rows[k] = ROW_W'(k);
      next_hi[k]   = '0;
      next_bank[k] = CW_BANK_W'(k);
    end

    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < MAX_ROWS_TICK; k++) begin
        chan_rows[c][k] = next_row_r[c] + ROW_W'(k);
        chan_hi[c][k]   = div48(chan_rows[c][k]);
        chan_bank[c][k] = CW_BANK_W'(chan_rows[c][k] - ROW_W'(chan_hi[c][k]) * ROW_W'(BANKS));
      end
      if (ch_sel[c]) begin
        next_rows = chan_rows[c];
        next_hi   = chan_hi[c];
        next_bank = chan_bank[c];
      end
    end

    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      next_pos[k] = (next_rows[k] < ROW_W'(BLK_ROWS)) ? COL_POS[next_rows[k]] : '0;
    end
  end

  always_comb begin
    // verilog_format: off
    restart       = in_valid_r && in_tag_r.live && (in_tag_r.sf_pos == '0) && !ch_rst
                    && (!ch_chain || (in_tag_r.epoch != ch_chain_epoch));
    continue_tick = in_valid_r && !restart && ch_chain && in_tag_r.live
                    && (in_tag_r.epoch == ch_chain_epoch) && !ch_rst;
    owed          = ch_drain || (ch_chain && (ch_arr_cnt >= ARR_CNT_W'(DELIVER_FROM)));
    drain_tick    = in_valid_r && !continue_tick && !ch_rst && owed;
    live_tick     = restart || continue_tick;
    fresh         = restart && !owed;

    // schedule, a function of the channel cycle count alone
    cycle        = restart ? 2'd0 : ch_cycle;
    group_parity = restart ? 1'b0 : ch_group_parity;
    // verilog_format: on

    // A restart that meets the drain leaves the emission on the old schedule
    // for this tick, so the block in delivery still gets its last rows. The new
    // chain has no complete row group before its third tick.
    // verilog_format: off
    emit_cycle   = fresh ? 2'd0 : ch_cycle;
    emit_parity  = fresh ? 1'b0 : ch_group_parity;
    pending      = {1'b0, (fresh ? PEND_W'(0) : ch_pending)} + ((emit_cycle == 2'd2) ? (PEND_W+1)'(GRP_ROWS) : '0);
    first_row    = fresh ? '0 : ch_next_row;
    arr_blk      = fresh ? '0 : ch_arr_blk;
    rows_left    = (ROW_W+1)'(BLK_ROWS) - {1'b0, first_row};
    tick_rows    = 2'(MAX_ROWS_TICK);
    if (pending < (PEND_W+1)'(tick_rows)) tick_rows = 2'(pending);
    if (rows_left < (ROW_W+1)'(tick_rows)) tick_rows = 2'(rows_left);
    ends         = (tick_rows != 2'd0) && (rows_left == (ROW_W+1)'(tick_rows));
    group_pos    = ROW_POS_W'((PEND_W+1)'(GRP_ROWS) - pending);
    read_buffer  = (emit_cycle == 2'd2) ? emit_parity : !emit_parity;
    arr_blk_nxt  = ends ? slot_add(arr_blk, SLOT_W'(1)) : arr_blk;
    deliver      = drain_tick || (live_tick && (ch_arr_cnt >= ARR_CNT_W'(DELIVER_FROM)));
    chain_ends   = ends && live_tick && !drain_tick;
    // verilog_format: on

    sf_cnt_nxt = restart ? 2'd0 : ((ends && (arr_blk == SLOT_W'(WIN_SLOTS - 1))) ? ch_sf_cnt + 2'd1 : ch_sf_cnt);

    arr_cnt_nxt = restart ? '0 : ch_arr_cnt;
    if (chain_ends && (arr_cnt_nxt != '1)) arr_cnt_nxt = arr_cnt_nxt + 1'b1;

    if (restart) evt_ticks_nxt = EVT_TICKS_W'(FIRST_TICKS);
    else if (ends) evt_ticks_nxt = BLK_TICKS[arr_blk_nxt];
    else evt_ticks_nxt = ch_evt_ticks - 1'b1;

    // the exiting block's row codewords are in FROZEN, its column codewords in G1
    uncorr_nxt = ch_uncorr;
    if (chain_ends) begin
      uncorr_nxt = 1'b0;
      for (int s = 0; s < WIN_SLOTS; s++) begin
        // verilog_format: off
        if ((SLOT_W'(s) == slot_sub(arr_blk, SLOT_W'(ROLE_FROZEN)))
            || (SLOT_W'(s) == slot_sub(arr_blk, SLOT_W'(ROLE_G1)))) begin
        // verilog_format: on
          uncorr_nxt |= ch_nzany[s];
        end
      end
    end

    // tick record
    tick1       = '0;
    tick1.valid = in_valid_r;
    tick1.ch    = in_tag_r.ch;
    tick1.slot  = arr_blk;
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      tick1.row_valid[k] = (k < int'(tick_rows)) && (live_tick || drain_tick);
      tick1.row[k]       = fresh ? ROW_W'(k) : next_rows[k];
      tick1.hi[k]        = fresh ? '0 : next_hi[k];
      tick1.bank[k]      = fresh ? CW_BANK_W'(k) : next_bank[k];
    end
    tick1.wr          = live_tick && !drain_tick;
    tick1.rd          = live_tick || drain_tick;
    tick1.tag.blk     = arr_blk;
    tick1.tag.deliver = deliver;
    tick1.tag.uncorr  = ch_uncorr;
    tick1.tag.epoch   = fresh ? in_tag_r.epoch : ch_chain_epoch;
    tick1.evt         = chain_ends;
    tick1.wipe        = restart;
    tick1.live        = live_tick;
    tick1.arr_blk     = restart ? '0 : arr_blk_nxt;
    tick1.sf_cnt      = sf_cnt_nxt;
    tick1.nblk        = live_tick ? ((arr_cnt_nxt > ARR_CNT_W'(7)) ? 3'd7 : 3'(arr_cnt_nxt)) : 3'd0;
    tick1.epoch       = in_tag_r.epoch;
    tick1.evt_ticks   = evt_ticks_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r        <= '0;
      drain_r        <= '0;
      chain_epoch_r  <= '0;
      cycle_r        <= '0;
      group_parity_r <= '0;
      pending_r      <= '0;
      next_row_r     <= '0;
      arr_blk_r      <= '0;
      sf_cnt_r       <= '0;
      arr_cnt_r      <= '0;
      evt_ticks_r    <= '0;
      uncorr_r       <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (in_valid_r && ch_sel[c]) begin
          chain_r[c]        <= live_tick;
          drain_r[c]        <= drain_tick && !ends && !restart;
          chain_epoch_r[c]  <= restart ? in_tag_r.epoch : ch_chain_epoch;
          cycle_r[c]        <= (cycle == 2'd2) ? 2'd0 : cycle + 2'd1;
          group_parity_r[c] <= (cycle == 2'd2) ? !group_parity : group_parity;
          pending_r[c]      <= restart ? '0 : PEND_W'(pending - (PEND_W + 1)'(tick_rows));
          next_row_r[c]     <= (restart || ends) ? '0 : first_row + ROW_W'(tick_rows);
          arr_blk_r[c]      <= restart ? '0 : arr_blk_nxt;
          sf_cnt_r[c]       <= sf_cnt_nxt;
          arr_cnt_r[c]      <= arr_cnt_nxt;
          evt_ticks_r[c]    <= evt_ticks_nxt;
          uncorr_r[c]       <= uncorr_nxt;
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
  logic [NUM_CH-1:0][BUFFERS-1:0][GRP_BITS-1:0] group_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int y = 0; y < GRP_TICKS; y++) begin
          if (in_valid_r && ch_sel[c] && (group_parity == 1'(b)) && (cycle == 2'(y))) begin
            for (int j = 0; j < HAM_K; j++) begin
              group_r[c][b][GRP_TICKS*HAM_WORDS*j+HAM_WORDS*y+:HAM_WORDS] <= in_info_r[HAM_WORDS*j+:HAM_WORDS];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row select
  // ---------------------------------------------------------------------------
  syn_tick_t                                   tick2_r;
  logic      [       NUM_CH-1:0][ BUFFERS-1:0] read_buffer2_r;
  logic      [MAX_ROWS_TICK-1:0][GRP_ROWS-1:0] lane_row2_r;
  logic      [MAX_ROWS_TICK-1:0][   SYN_W-1:0] next_pos2_r;
  logic                                        fresh2_r;

  always_ff @(posedge i_clk) begin
    tick2_r     <= tick1;
    next_pos2_r <= next_pos;
    fresh2_r    <= fresh;
    if (!i_rst_n) tick2_r.valid <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFFERS; b++) read_buffer2_r[c][b] <= ch_sel[c] && (read_buffer == 1'(b));
    end
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      lane_row2_r[k] <= '0;
      for (int p = 0; p < GRP_ROWS; p++) begin
        lane_row2_r[k][p] <= (int'(group_pos) + k == p);
      end
    end
  end

  logic [     GRP_BITS-1:0]               group_bits;
  logic [     GRP_ROWS-1:0][ROW_BITS-1:0] group_rows;
  logic [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] lane_rows;

  always_comb begin
    group_bits = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        group_bits |= group_r[c][b] & {GRP_BITS{read_buffer2_r[c][b]}};
      end
    end
    for (int p = 0; p < GRP_ROWS; p++) begin
      group_rows[p] = {group_bits[INFO_ROWS+ROW_PAR*p+:ROW_PAR], group_bits[ROW_INFO*p+:ROW_INFO]};
    end
    for (int k = 0; k < MAX_ROWS_TICK; k++) begin
      lane_rows[k] = '0;
      for (int p = 0; p < GRP_ROWS; p++) begin
        lane_rows[k] |= group_rows[p] & {ROW_BITS{lane_row2_r[k][p]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Emitted rows
  // ---------------------------------------------------------------------------
  syn_tick_t                                   tick3_r;
  logic      [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] rows3_r;

  always_ff @(posedge i_clk) begin
    tick3_r <= tick2_r;
    rows3_r <= lane_rows;
    if (!i_rst_n) tick3_r.valid <= 1'b0;
  end

  assign o_tick = tick3_r;
  assign o_rows = rows3_r;

  // Each store bank gets its own register copy of the accumulator controls
  // and of P(r), kept apart in synthesis, to avoid one register driving every
  // entry of the 192 banks.
  acc_ctl_t acc_nxt;

  always_comb begin
    acc_nxt.ch = tick2_r.ch;
    for (int k = 0; k < MAX_ROWS_TICK; k++) acc_nxt.pos[k] = fresh2_r ? COL_POS[k] : next_pos2_r[k];
    for (int k = 0; k < MAX_ROWS_TICK; k++) acc_nxt.row_en[k] = tick2_r.valid && tick2_r.row_valid[k] && tick2_r.wr;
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

  // The store operations common to every bank are registered once for each
  // channel, kept apart in synthesis, so that no register of the tick drives
  // the bank copies of all channels.
  store_op_t op_nxt;

  always_comb begin
    op_nxt.wipe      = tick2_r.valid && tick2_r.wipe;
    op_nxt.load      = tick2_r.valid && tick2_r.evt;
    op_nxt.ch        = tick2_r.ch;
    op_nxt.slot      = tick2_r.slot;
    op_nxt.load_slot = slot_add(tick2_r.slot, SLOT_W'(1));
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_op_copy
    (* keep *) store_op_t op_r;

    always_ff @(posedge i_clk) begin
      op_r <= op_nxt;
      if (!i_rst_n) begin
        op_r.wipe <= 1'b0;
        op_r.load <= 1'b0;
      end
    end

    assign o_op[c] = op_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // a row group starts with every row of the previous one emitted
  a_group_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && (emit_cycle == 2'd2) |-> (pending == (PEND_W+1)'(GRP_ROWS)));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> (int'(in_tag_r.ch) < NUM_CH));

  a_restart_at_sf_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> (in_tag_r.sf_pos == '0));

  // the event of a live chain arrives exactly when the tick count runs out
  a_event_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && continue_tick && ends |-> (ch_evt_ticks == EVT_TICKS_W'(1)));

  // Loss of frame is taken only at a superframe start, where the block in
  // delivery owes at most its row 509 after that tick. A restart therefore
  // finds the drain in its last tick at the latest.
  a_drain_ends_at_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart && drain_tick |-> ends);

  // delivered rows of a channel, in order from row 0 to row 509
  logic [NUM_CH-1:0]            dlv_open_r;
  logic [NUM_CH-1:0][ROW_W-1:0] dlv_row_r;
  logic                         dlv_open;
  logic [ ROW_W-1:0]            dlv_row;
  logic                         rd_rows;

  always_comb begin
    dlv_open = 1'b0;
    dlv_row  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ch_sel[c]) begin
        dlv_open = dlv_open_r[c];
        dlv_row  = dlv_row_r[c];
      end
    end
    rd_rows = tick1.valid && tick1.rd && tick1.row_valid[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlv_open_r <= '0;
      dlv_row_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (rd_rows && ch_sel[c]) begin
          dlv_open_r[c] <= deliver && !ends;
          dlv_row_r[c]  <= first_row + ROW_W'(tick_rows);
        end
        if (rx_rst_r[c]) dlv_open_r[c] <= 1'b0;
      end
    end
  end

  // a block in delivery is read to its end before any other block of the channel
  a_delivery_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_rows && dlv_open |-> deliver && (first_row == dlv_row));
`endif

endmodule

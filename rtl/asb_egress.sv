// =============================================================================
// asb_egress.sv : client egress, overhead removal and beat packing
// =============================================================================

module asb_egress
  import asb_pkg::*;
#(
  parameter int NUM_CH     = MAX_CH,
  parameter int FIFO_DEPTH = 64
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input map_e              i_map,
  input logic [NUM_CH-1:0] i_rx_rst,

  // readout
  input logic                                      i_rd_tick,
  input ch_t                                       i_rd_ch,
  input logic    [MAX_ROWS_TICK-1:0]               i_rd_valid,
  input logic    [MAX_ROWS_TICK-1:0][   ROW_W-1:0] i_rd_row,
  input logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_rd_data,
  input logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_rd_tog,
  input rd_tag_t                                   i_rd_tag,

  // client stream
  output logic                   o_tvalid,
  input  logic                   i_tready,
  output logic [  LINE_BITS-1:0] o_tdata,
  output logic [LINE_BITS/8-1:0] o_tkeep,
  output logic                   o_tlast,
  output logic [       CH_W-1:0] o_tdest,
  output logic                   o_tuser,

  // statistics
  output logic [NUM_CH-1:0][CORR_W-1:0] o_corrected,
  output logic [NUM_CH-1:0]             o_uncorr_blk,
  output logic [NUM_CH-1:0]             o_drop,
  output logic                          o_map_busy
);

  // ---------------------------------------------------------------------------
  // Packet geometry
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 32;
  localparam int BEAT_WORDS = LINE_BITS / WORD_W;  // 40
  localparam int PKT_BEATS = 192;
  localparam int BEAT_IDX_W = 8;
  localparam int WPOS_W = 13;  // word position in a packet
  localparam int WORD_OFF_W = 6;
  localparam int ROW_WORDS = ROW_INFO / WORD_W;  // 15
  localparam int OH_ROW_WORDS = (ROW_INFO - OH_PER_ROW) / WORD_W;  // 14
  localparam int STG_SLOTS = 4;  // staging beats per channel
  localparam int STG_W = $clog2(STG_SLOTS);
  localparam int SEQ_W = 3;  // beat sequence, modulo 8
  localparam int USED_W = $clog2(FIFO_DEPTH + 1);
  localparam int DATA_LIMIT = FIFO_DEPTH - NUM_CH;  // one entry kept per channel for its closing beat

  localparam logic [KEEP_CODE_W-1:0] KEEP_FULL = 2'd0;
  localparam logic [KEEP_CODE_W-1:0] KEEP_TAIL = 2'd1;
  localparam logic [KEEP_CODE_W-1:0] KEEP_TAIL0 = 2'd2;
  localparam logic [KEEP_CODE_W-1:0] KEEP_NONE = 2'd3;

  typedef logic [WORD_W-1:0] word_t;

  // floor(w / 40) = floor((w / 8) * 205 / 1024), exact for w below 8192
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BEAT_IDX_W-1:0] div40(logic [WPOS_W-1:0] w);
    logic [19:0] prod;
    prod  = 20'(w[WPOS_W-1:3]) * 20'd205;
    div40 = BEAT_IDX_W'(prod >> 10);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Stage 1: input registers
  // ---------------------------------------------------------------------------
  logic                                      s1_tick_r;
  ch_t                                       s1_ch_r;
  logic                                      s1_rst_r;
  logic    [MAX_ROWS_TICK-1:0]               s1_valid_r;
  logic    [MAX_ROWS_TICK-1:0][   ROW_W-1:0] s1_row_r;
  logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] s1_data_r;
  logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] s1_tog_r;
  rd_tag_t                                   s1_tag_r;
  epoch_t                                    unused_epoch;

  logic                                      in_tick;
  logic                                      in_rst;

  // ticks of channels outside the build are dropped here
  always_comb begin
    in_tick = 1'b0;
    in_rst  = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_rd_ch == ch_t'(c)) begin
        in_tick = i_rd_tick;
        in_rst  = i_rx_rst[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_tick_r  <= 1'b0;
      s1_valid_r <= '0;
    end else begin
      s1_tick_r  <= in_tick;
      s1_valid_r <= in_tick ? i_rd_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ch_r   <= i_rd_ch;
    s1_rst_r  <= in_rst;
    s1_row_r  <= i_rd_row;
    s1_data_r <= i_rd_data;
    s1_tog_r  <= i_rd_tog;
    s1_tag_r  <= i_rd_tag;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: descrambling and geometry
  // ---------------------------------------------------------------------------
  logic [MAX_ROWS_TICK-1:0][ROW_INFO-1:0] s2_bits;
  logic [MAX_ROWS_TICK-1:0]               s1_oh;
  logic [              1:0]               s1_last_idx;
  logic [        ROW_W-1:0]               s1_last_row;
  logic [       WPOS_W-1:0]               s1_wfirst;
  logic [       WPOS_W-1:0]               s1_wend;
  logic [   BEAT_IDX_W-1:0]               s1_fb;
  logic [   BEAT_IDX_W-1:0]               s1_cc;
  logic                                   s1_blk0;

  for (genvar r = 0; r < MAX_ROWS_TICK; r++) begin : g_row
    asb_egress_row u_row (
      .i_clk (i_clk),
      .i_data(s1_data_r[r]),
      .i_tog (s1_tog_r[r]),
      .i_row (s1_row_r[r]),
      .i_blk (s1_tag_r.blk),
      .o_bits(s2_bits[r])
    );
  end

  assign s1_blk0      = (s1_tag_r.blk == '0);
  assign unused_epoch = s1_tag_r.epoch;

  // beat launch follows the ticks alone, whatever the map
  map_e unused_map;
  assign unused_map = i_map;

  always_comb begin
    logic [WPOS_W-1:0] oh_adj;
    logic [WPOS_W-1:0] words;

    for (int r = 0; r < MAX_ROWS_TICK; r++) begin
      s1_oh[r] = s1_blk0 && (s1_row_r[r] < ROW_W'(OH_ROWS));
    end

    s1_last_idx = s1_valid_r[2] ? 2'd2 : (s1_valid_r[1] ? 2'd1 : 2'd0);
    s1_last_row = s1_row_r[s1_last_idx];

    // word position of the first row: 15 r, less one word per earlier overhead row
    oh_adj = '0;
    if (s1_blk0) oh_adj = (s1_row_r[0] < ROW_W'(OH_ROWS)) ? WPOS_W'(s1_row_r[0]) : WPOS_W'(OH_ROWS);
    s1_wfirst = (WPOS_W'(s1_row_r[0]) << 4) - WPOS_W'(s1_row_r[0]) - oh_adj;

    words = '0;
    for (int r = 0; r < MAX_ROWS_TICK; r++) begin
      if (s1_valid_r[r]) words += s1_oh[r] ? WPOS_W'(OH_ROW_WORDS) : WPOS_W'(ROW_WORDS);
    end
    s1_wend = s1_wfirst + words;

    s1_fb   = div40(s1_wfirst);
    s1_cc   = (s1_last_row == ROW_W'(BLK_ROWS - 1)) ? BEAT_IDX_W'(PKT_BEATS) : div40(s1_wend);
  end

  logic                     s2_tick_r;
  ch_t                      s2_ch_r;
  logic                     s2_rst_r;
  logic [MAX_ROWS_TICK-1:0] s2_valid_r;
  logic [MAX_ROWS_TICK-1:0] s2_oh_r;
  logic                     s2_deliver_r;
  logic                     s2_uncorr_r;
  logic                     s2_blk0_r;
  logic                     s2_first_r;
  logic                     s2_end_r;
  logic [   BEAT_IDX_W-1:0] s2_fb_r;
  logic [   WORD_OFF_W-1:0] s2_off_r;
  logic [   BEAT_IDX_W-1:0] s2_cc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_tick_r  <= 1'b0;
      s2_valid_r <= '0;
    end else begin
      s2_tick_r  <= s1_tick_r;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ch_r    <= s1_ch_r;
    s2_rst_r   <= s1_rst_r;
    s2_oh_r    <= s1_oh;
    s2_deliver_r <= s1_tag_r.deliver;
    s2_uncorr_r  <= s1_tag_r.uncorr;
    s2_blk0_r    <= s1_blk0;
    s2_first_r <= (s1_row_r[0] == '0);
    s2_end_r   <= (s1_last_row == ROW_W'(BLK_ROWS - 1));
    s2_fb_r    <= s1_fb;
    s2_off_r   <= WORD_OFF_W'(s1_wfirst - WPOS_W'(s1_fb) * WPOS_W'(BEAT_WORDS));
    s2_cc_r    <= s1_cc;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: placement onto staging slots
  // ---------------------------------------------------------------------------
  word_t [STG_SLOTS-1:0][BEAT_WORDS-1:0] s5_slot_data;
  logic  [STG_SLOTS-1:0][BEAT_WORDS-1:0] s5_slot_wmask;
  logic  [   CORR_W-1:0]                 s4_count;

  asb_egress_align #(
    .SLOTS_STG(STG_SLOTS)
  ) u_align (
    .i_clk       (i_clk),
    .i_valid     (s2_valid_r),
    .i_oh        (s2_oh_r),
    .i_bits      (s2_bits),
    .i_off       (s2_off_r),
    .i_slot      (s2_fb_r[STG_W-1:0]),
    .o_slot_data (s5_slot_data),
    .o_slot_wmask(s5_slot_wmask)
  );

  asb_egress_popcnt u_popcnt (
    .i_clk  (i_clk),
    .i_valid(s1_valid_r),
    .i_tog  (s1_tog_r),
    .o_count(s4_count)
  );

  typedef struct packed {
    logic                  tick;
    ch_t                   ch;
    logic                  rst;
    logic                  rows;
    logic                  first;
    logic                  last_row;
    logic                  deliver;
    logic                  uncorr;
    logic                  blk0;
    logic [BEAT_IDX_W-1:0] fb;
    logic [BEAT_IDX_W-1:0] cc;
  } ctl_t;

  ctl_t              s2_ctl;
  ctl_t              s3_ctl_r;
  ctl_t              s4_ctl_r;
  ctl_t              s5_ctl_r;
  logic [CORR_W-1:0] s5_count_r;

  always_comb begin
    s2_ctl          = '0;
    s2_ctl.tick     = s2_tick_r;
    s2_ctl.ch       = s2_ch_r;
    s2_ctl.rst      = s2_rst_r;
    s2_ctl.rows     = s2_valid_r[0];
    s2_ctl.first    = s2_first_r;
    s2_ctl.last_row = s2_end_r;
    s2_ctl.deliver  = s2_deliver_r;
    s2_ctl.uncorr   = s2_uncorr_r;
    s2_ctl.blk0     = s2_blk0_r;
    s2_ctl.fb       = s2_fb_r;
    s2_ctl.cc       = s2_cc_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_ctl_r <= '0;
      s4_ctl_r <= '0;
      s5_ctl_r <= '0;
    end else begin
      s3_ctl_r <= s2_ctl;
      s4_ctl_r <= s3_ctl_r;
      s5_ctl_r <= s4_ctl_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_count_r <= s4_count;
  end

  // slot metadata: window beat j of the tick is beat fb + j of the packet
  logic [STG_SLOTS-1:0]                  s5_slot_last;
  logic [STG_SLOTS-1:0][KEEP_CODE_W-1:0] s5_slot_keep;

  always_comb begin
    for (int s = 0; s < STG_SLOTS; s++) begin
      logic [     STG_W-1:0] win;
      logic [BEAT_IDX_W-1:0] beat;
      win             = STG_W'(s) - s5_ctl_r.fb[STG_W-1:0];
      beat            = s5_ctl_r.fb + BEAT_IDX_W'(win);
      s5_slot_last[s] = (beat == BEAT_IDX_W'(PKT_BEATS - 1));
      s5_slot_keep[s] = !s5_slot_last[s] ? KEEP_FULL : (s5_ctl_r.blk0 ? KEEP_TAIL0 : KEEP_TAIL);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: staging and launch
  // ---------------------------------------------------------------------------
  typedef logic [NUM_CH == 1 ? 0 : $clog2(NUM_CH)-1:0] chi_t;

  word_t [     NUM_CH-1:0][  STG_SLOTS-1:0][ BEAT_WORDS-1:0] stg_r;
  logic  [     NUM_CH-1:0][  STG_SLOTS-1:0]                  stg_last_r;
  logic  [     NUM_CH-1:0][  STG_SLOTS-1:0][KEEP_CODE_W-1:0] stg_keep_r;
  logic  [     NUM_CH-1:0][  STG_SLOTS-1:0]                  stg_user_r;

  logic  [     NUM_CH-1:0]                                   act_r;
  logic  [     NUM_CH-1:0]                                   uncorr_r;
  logic  [     NUM_CH-1:0][      SEQ_W-1:0]                  wseq_r;
  logic  [     NUM_CH-1:0][      SEQ_W-1:0]                  lseq_r;
  logic  [     NUM_CH-1:0]                                   open_r;
  logic  [     NUM_CH-1:0]                                   cut_r;
  logic  [     NUM_CH-1:0]                                   close_r;
  logic  [     USED_W-1:0]                                   used_r;

  logic  [     NUM_CH-1:0]                                   act_nxt;
  logic  [     NUM_CH-1:0]                                   uncorr_nxt;
  logic  [     NUM_CH-1:0][      SEQ_W-1:0]                  wseq_nxt;
  logic  [     NUM_CH-1:0][      SEQ_W-1:0]                  lseq_nxt;
  logic  [     NUM_CH-1:0]                                   open_nxt;
  logic  [     NUM_CH-1:0]                                   cut_nxt;
  logic  [     NUM_CH-1:0]                                   close_nxt;

  chi_t                                                      ch;
  logic                                                      tick;
  logic                                                      flush_tick;
  logic                                                      start;
  logic                                                      abandon;
  logic                                                      act_now;
  logic                                                      accept;
  logic                                                      uncorr_now;
  logic  [      SEQ_W-1:0]                                   wseq_base;
  logic  [      SEQ_W-1:0]                                   wseq_after;
  logic                                                      ready;
  logic  [      STG_W-1:0]                                   head;
  logic                                                      head_touch;
  logic                                                      head_last;
  logic  [KEEP_CODE_W-1:0]                                   head_keep;
  logic                                                      head_user;
  word_t [ BEAT_WORDS-1:0]                                   head_data;

  logic                                                      push;
  logic  [  LINE_BITS-1:0]                                   push_data;
  logic  [KEEP_CODE_W-1:0]                                   push_keep;
  logic                                                      push_last;
  ch_t                                                       push_dest;
  logic                                                      push_user;
  logic  [     NUM_CH-1:0]                                   drop;
  logic                                                      close_sel_v;
  chi_t                                                      close_sel;

  // state of the tick's channel
  logic                                                      rst_cur;
  logic                                                      act_cur;
  logic                                                      uncorr_cur;
  logic  [      SEQ_W-1:0]                                   wseq_cur;
  logic  [      SEQ_W-1:0]                                   lseq_cur;
  logic                                                      open_cur;
  logic                                                      cut_cur;
  logic                                                      close_cur;
  logic  [  STG_SLOTS-1:0]                                   stg_last_cur;
  logic  [  STG_SLOTS-1:0][KEEP_CODE_W-1:0]                  stg_keep_cur;
  logic  [  STG_SLOTS-1:0]                                   stg_user_cur;
  word_t [  STG_SLOTS-1:0][ BEAT_WORDS-1:0]                  stg_cur;

  assign ch   = (NUM_CH == 1) ? '0 : chi_t'(s5_ctl_r.ch);
  assign tick = s5_ctl_r.tick;

  always_comb begin
    rst_cur      = 1'b0;
    act_cur      = 1'b0;
    uncorr_cur   = 1'b0;
    wseq_cur     = '0;
    lseq_cur     = '0;
    open_cur     = 1'b0;
    cut_cur      = 1'b0;
    close_cur    = 1'b0;
    stg_last_cur = '0;
    stg_keep_cur = '0;
    stg_user_cur = '0;
    stg_cur      = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ch == chi_t'(c)) begin
        rst_cur      = i_rx_rst[c];
        act_cur      = act_r[c];
        uncorr_cur   = uncorr_r[c];
        wseq_cur     = wseq_r[c];
        lseq_cur     = lseq_r[c];
        open_cur     = open_r[c];
        cut_cur      = cut_r[c];
        close_cur    = close_r[c];
        stg_last_cur = stg_last_r[c];
        stg_keep_cur = stg_keep_r[c];
        stg_user_cur = stg_user_r[c];
        stg_cur      = stg_r[c];
      end
    end
  end

  assign flush_tick = tick && (s5_ctl_r.rst || rst_cur);

  // block bookkeeping of the tick's channel
  assign start      = s5_ctl_r.rows && s5_ctl_r.first;
  assign act_now    = start ? s5_ctl_r.deliver : act_cur;
  assign accept     = tick && !flush_tick && s5_ctl_r.rows && act_now;
  assign uncorr_now = start ? s5_ctl_r.uncorr : uncorr_cur;

  // A block that starts before the last one has reached its row 509 ends the
  // open packet with a closing beat and drops the unlaunched beats, so that
  // the new block gets a packet of its own. Nothing is launched at that tick,
  // which keeps the restart of the sequence off the select of the head beat.
  assign abandon    = tick && !flush_tick && start && act_cur;
  assign wseq_base  = abandon ? '0 : wseq_cur;
  assign wseq_after = accept ? s5_ctl_r.cc[SEQ_W-1:0] : wseq_base;

  // head beat of the channel, merged with this tick's words
  assign ready      = tick && !flush_tick && !abandon && (wseq_after != lseq_cur);
  assign head       = lseq_cur[STG_W-1:0];
  assign head_touch = accept && (s5_slot_wmask[head] != '0);
  assign head_last  = head_touch ? s5_slot_last[head] : stg_last_cur[head];
  assign head_keep  = head_touch ? s5_slot_keep[head] : stg_keep_cur[head];
  assign head_user  = head_touch ? uncorr_now : stg_user_cur[head];

  always_comb begin
    for (int w = 0; w < BEAT_WORDS; w++) begin
      head_data[w] = (accept && s5_slot_wmask[head][w]) ? s5_slot_data[head][w] : stg_cur[head][w];
    end
  end

  // lowest channel with a closing beat waiting
  always_comb begin
    close_sel_v = 1'b0;
    close_sel   = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (close_r[c]) begin
        close_sel_v = 1'b1;
        close_sel   = chi_t'(c);
      end
    end
  end

  always_comb begin
    act_nxt    = act_r;
    uncorr_nxt = uncorr_r;
    wseq_nxt   = wseq_r;
    lseq_nxt   = lseq_r;
    open_nxt   = open_r;
    cut_nxt    = cut_r;
    close_nxt  = close_r;
    drop       = '0;

    push       = 1'b0;
    push_data  = '0;
    push_keep  = KEEP_NONE;
    push_last  = 1'b1;
    push_dest  = ch_t'(ch);
    push_user  = 1'b1;

    // readout of the tick
    if (tick && s5_ctl_r.rows && !flush_tick) begin
      act_nxt[ch]    = act_now && !s5_ctl_r.last_row;
      uncorr_nxt[ch] = uncorr_now;
      wseq_nxt[ch]   = wseq_after;
    end

    if (abandon) begin
      lseq_nxt[ch]  = '0;
      open_nxt[ch]  = 1'b0;
      cut_nxt[ch]   = 1'b0;
      close_nxt[ch] = close_cur || open_cur;
    end

    // launch of the head beat
    if (ready) begin
      if (close_cur) begin
        // the closing beat of a cut packet goes first and the launch waits
        push          = 1'b1;
        close_nxt[ch] = 1'b0;
      end else begin
        lseq_nxt[ch] = lseq_cur + SEQ_W'(1);
        if (cut_cur) begin
          cut_nxt[ch] = !head_last;
        end else if (used_r < USED_W'(DATA_LIMIT)) begin
          push         = 1'b1;
          push_data    = head_data;
          push_keep    = head_keep;
          push_last    = head_last;
          push_user    = head_user;
          open_nxt[ch] = !head_last;
        end else begin
          drop[ch]     = 1'b1;
          push         = open_cur;
          open_nxt[ch] = 1'b0;
          cut_nxt[ch]  = !head_last;
        end
      end
    end

    // closing beats after a receive soft reset take free cycles
    if (!push && close_sel_v) begin
      push                 = 1'b1;
      push_dest            = ch_t'(close_sel);
      close_nxt[close_sel] = 1'b0;
    end

    // receive soft reset
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_rx_rst[c] || (flush_tick && (ch == chi_t'(c)))) begin
        act_nxt[c]  = 1'b0;
        wseq_nxt[c] = '0;
        lseq_nxt[c] = '0;
        cut_nxt[c]  = 1'b0;
        if (open_r[c]) begin
          open_nxt[c]  = 1'b0;
          close_nxt[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r      <= '0;
      uncorr_r   <= '0;
      wseq_r     <= '0;
      lseq_r     <= '0;
      open_r     <= '0;
      cut_r      <= '0;
      close_r    <= '0;
      used_r     <= '0;
      stg_last_r <= '0;
      stg_keep_r <= '0;
      stg_user_r <= '0;
    end else begin
      act_r    <= act_nxt;
      uncorr_r <= uncorr_nxt;
      wseq_r   <= wseq_nxt;
      lseq_r   <= lseq_nxt;
      open_r   <= open_nxt;
      cut_r    <= cut_nxt;
      close_r  <= close_nxt;
      used_r   <= used_r + USED_W'(push) - USED_W'(o_tvalid && i_tready);
      if (accept) begin
        for (int s = 0; s < STG_SLOTS; s++) begin
          if (s5_slot_wmask[s] != '0) begin
            stg_last_r[ch][s] <= s5_slot_last[s];
            stg_keep_r[ch][s] <= s5_slot_keep[s];
            stg_user_r[ch][s] <= uncorr_now;
          end
        end
      end
    end
  end

  // staging words are written once per packet, so they need no clearing
  always_ff @(posedge i_clk) begin
    if (accept) begin
      for (int s = 0; s < STG_SLOTS; s++) begin
        for (int w = 0; w < BEAT_WORDS; w++) begin
          if (s5_slot_wmask[s][w]) stg_r[ch][s][w] <= s5_slot_data[s][w];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics and status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_corrected  <= '0;
      o_uncorr_blk <= '0;
      o_drop       <= '0;
      o_map_busy   <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        o_corrected[c]  <= (accept && (ch == chi_t'(c))) ? s5_count_r : '0;
        o_uncorr_blk[c] <= accept && start && uncorr_now && (ch == chi_t'(c));
      end
      o_drop     <= drop;
      o_map_busy <= |close_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  logic                   fifo_push_r;
  logic [  LINE_BITS-1:0] fifo_data_r;
  logic [KEEP_CODE_W-1:0] fifo_keep_r;
  logic                   fifo_last_r;
  ch_t                    fifo_dest_r;
  logic                   fifo_user_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_push_r <= 1'b0;
    end else begin
      fifo_push_r <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    fifo_data_r <= push_data;
    fifo_keep_r <= push_keep;
    fifo_last_r <= push_last;
    fifo_dest_r <= push_dest;
    fifo_user_r <= push_user;
  end

  asb_egress_fifo #(
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (fifo_push_r),
    .i_data  (fifo_data_r),
    .i_keep  (fifo_keep_r),
    .i_last  (fifo_last_r),
    .i_dest  (fifo_dest_r),
    .i_user  (fifo_user_r),
    .o_tvalid(o_tvalid),
    .i_tready(i_tready),
    .o_tdata (o_tdata),
    .o_tkeep (o_tkeep),
    .o_tlast (o_tlast),
    .o_tdest (o_tdest),
    .o_tuser (o_tuser)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic [SEQ_W-1:0] backlog;
  assign backlog = wseq_after - (abandon ? SEQ_W'(0) : lseq_cur);

  property p_rows_prefix;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rd_tick |-> (!i_rd_valid[1] || i_rd_valid[0]) && (!i_rd_valid[2] || i_rd_valid[1]);
  endproperty
  a_rows_prefix: assert property (p_rows_prefix);

  property p_rows_consecutive;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rd_tick |-> (!i_rd_valid[1] || (i_rd_row[1] == i_rd_row[0] + ROW_W'(1)))
                    && (!i_rd_valid[2] || (i_rd_row[2] == i_rd_row[1] + ROW_W'(1)));
  endproperty
  a_rows_consecutive: assert property (p_rows_consecutive);

  property p_rows_only_on_tick;
    @(posedge i_clk) disable iff (!i_rst_n) !i_rd_tick |-> (i_rd_valid == '0);
  endproperty
  a_rows_only_on_tick: assert property (p_rows_only_on_tick);

  // ticks of the old map can still be in flight after a map change
  property p_channel_in_build;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_tick |-> (32'(i_rd_ch) < NUM_CH);
  endproperty
  a_channel_in_build: assert property (p_channel_in_build);

  // the staging slots never hold more than their number of beats
  property p_staging_room;
    @(posedge i_clk) disable iff (!i_rst_n) (tick && !flush_tick) |-> (backlog <= SEQ_W'(STG_SLOTS));
  endproperty
  a_staging_room: assert property (p_staging_room);

  // blocks started per channel, and the block of each staged beat and open packet
  logic [NUM_CH-1:0][3:0]                blk_seq_r;
  logic [NUM_CH-1:0][STG_SLOTS-1:0][3:0] stg_blk_r;
  logic [NUM_CH-1:0][3:0]                pkt_blk_r;
  logic [3:0]                            blk_now;
  logic [3:0]                            head_blk;
  logic                                  data_push;

  assign blk_now   = blk_seq_r[ch] + 4'(start);
  assign head_blk  = head_touch ? blk_now : stg_blk_r[ch][head];
  assign data_push = ready && !close_cur && !cut_cur && (used_r < USED_W'(DATA_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_seq_r <= '0;
      stg_blk_r <= '0;
      pkt_blk_r <= '0;
    end else begin
      if (tick && s5_ctl_r.rows && !flush_tick) blk_seq_r[ch] <= blk_now;
      if (accept) begin
        for (int s = 0; s < STG_SLOTS; s++) begin
          if (s5_slot_wmask[s] != '0) stg_blk_r[ch][s] <= blk_now;
        end
      end
      if (data_push) pkt_blk_r[ch] <= head_blk;
    end
  end

  // no packet holds beats of two blocks
  property p_one_block;
    @(posedge i_clk) disable iff (!i_rst_n) data_push && open_cur |-> (head_blk == pkt_blk_r[ch]);
  endproperty
  a_one_block: assert property (p_one_block);

  property p_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> (used_r < USED_W'(FIFO_DEPTH));
  endproperty
  a_fifo_room: assert property (p_fifo_room);

  // closing beats always find their reserved entry
  property p_reserve;
    @(posedge i_clk) disable iff (!i_rst_n)
      (32'(used_r) + $countones(open_r) + $countones(close_r)) <= FIFO_DEPTH;
  endproperty
  a_reserve: assert property (p_reserve);
`endif
  // verilog_format: on

endmodule

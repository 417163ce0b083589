// =============================================================================
// asb_tx_ingress.sv : transmit stream intake, null-byte compaction
// =============================================================================

module asb_tx_ingress
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [NUM_CH-1:0] i_active,
  input logic [NUM_CH-1:0] i_room,

  // client stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [ LINE_BITS-1:0] i_tdata,
  input  logic [BEAT_BYTES-1:0] i_tkeep,
  input  logic [      CH_W-1:0] i_tdest,

  // per-channel events
  output logic [NUM_CH-1:0] o_accept,
  output logic [NUM_CH-1:0] o_discard,

  // compacted beat placed after the partial line of its channel
  output logic                   o_wr_valid,
  output logic [       CH_W-1:0] o_wr_ch,
  output logic [2*LINE_BITS-1:0] o_wr_win,
  output logic [      OFF_W-1:0] o_wr_fill,
  output logic [      CNT_W-1:0] o_wr_cnt
);

  localparam int NB = BEAT_BYTES;
  localparam int GRP = 16;  // bytes per popcount group
  localparam int NGRP = NB / GRP;
  localparam int LOC_W = 4;
  localparam int GCNT_W = 5;
  localparam int Z_W = 8;  // nulls before a byte, 0..159
  localparam int LO_STGS = 3;  // shift stages in the second cycle

  // ---------------------------------------------------------------------------
  // Accept or discard
  // ---------------------------------------------------------------------------
  logic dest_live;
  logic dest_room;
  logic take;

  always_comb begin
    dest_live = 1'b0;
    dest_room = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_tdest == CH_W'(c)) begin
        dest_live = i_active[c];
        dest_room = i_room[c];
      end
    end
  end

  // TREADY is gated by the reset input itself, so that no beat is taken at
  // an edge that resets the buffers behind the port, the first one included.
  assign o_tready = i_rst_n && (!dest_live || dest_room);
  assign take     = i_tvalid && o_tready && dest_live;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) o_accept[c] = take && (i_tdest == CH_W'(c));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_discard <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        o_discard[c] <= i_tvalid && !dest_live && (i_tdest == CH_W'(c));
      end
    end
  end

  // a beat in flight dies with its channel
  function automatic logic alive(logic [CH_W-1:0] ch, logic [NUM_CH-1:0] active);
    alive = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ch == CH_W'(c)) alive = active[c];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: input register
  // ---------------------------------------------------------------------------
  logic                 s0_valid_r;
  logic [     CH_W-1:0] s0_ch_r;
  logic [LINE_BITS-1:0] s0_data_r;
  logic [       NB-1:0] s0_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s0_ch_r   <= i_tdest;
      s0_data_r <= i_tdata;
      s0_keep_r <= i_tkeep;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: null counts per group and within each group
  // ---------------------------------------------------------------------------
  logic [  NB-1:0][ LOC_W-1:0] loc;
  logic [NGRP-1:0][GCNT_W-1:0] gcnt;

  always_comb begin
    for (int g = 0; g < NGRP; g++) begin
      logic [GCNT_W-1:0] run;
      run = '0;
      for (int b = 0; b < GRP; b++) begin
        loc[g*GRP+b] = LOC_W'(run);
        run          = run + GCNT_W'(!s0_keep_r[g*GRP+b]);
      end
      gcnt[g] = run;
    end
  end

  logic                             s1_valid_r;
  logic [     CH_W-1:0]             s1_ch_r;
  logic [LINE_BITS-1:0]             s1_data_r;
  logic [       NB-1:0]             s1_keep_r;
  logic [       NB-1:0][ LOC_W-1:0] s1_loc_r;
  logic [     NGRP-1:0][GCNT_W-1:0] s1_gcnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r && alive(s0_ch_r, i_active);
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ch_r   <= s0_ch_r;
    s1_data_r <= s0_data_r;
    s1_keep_r <= s0_keep_r;
    s1_loc_r  <= loc;
    s1_gcnt_r <= gcnt;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: nulls before each byte, first compaction stages
  //
  // Each kept byte moves down by the number of nulls before it, one binary
  // digit per stage starting from the least significant. Kept bytes never
  // collide on this order, so each stage is a 2:1 mux per position.
  // ---------------------------------------------------------------------------
  logic [NGRP-1:0][Z_W-1:0] gbase;
  logic [  NB-1:0][Z_W-1:0] zcnt;
  logic [ Z_W-1:0]          nulls;

  // prefix sums over the groups, log depth
  always_comb begin
    logic [NGRP-1:0][Z_W-1:0] sum;
    for (int g = 0; g < NGRP; g++) sum[g] = Z_W'(s1_gcnt_r[g]);
    for (int d = 1; d < NGRP; d = d * 2) begin
      for (int g = NGRP - 1; g >= d; g--) sum[g] = sum[g] + sum[g-d];
    end
    for (int g = 0; g < NGRP; g++) gbase[g] = (g == 0) ? '0 : sum[g-1];
    nulls = sum[NGRP-1];
    for (int i = 0; i < NB; i++) zcnt[i] = gbase[i/GRP] + Z_W'(s1_loc_r[i]);
  end

  typedef struct packed {
    logic           valid;
    logic [Z_W-1:0] shift;
    logic [7:0]     data;
  } elem_t;

  function automatic elem_t [NB-1:0] compact_stage(elem_t [NB-1:0] in, int k);
    for (int q = 0; q < NB; q++) begin
      compact_stage[q] = '0;
      if ((q + (1 << k) < NB) && in[q+(1<<k)].valid && in[q+(1<<k)].shift[k]) begin
        compact_stage[q] = in[q+(1<<k)];
      end else if (in[q].valid && !in[q].shift[k]) begin
        compact_stage[q] = in[q];
      end
    end
  endfunction

  elem_t [NB-1:0] lo_elem;

  always_comb begin
    elem_t [NB-1:0] e;
    for (int i = 0; i < NB; i++) begin
      e[i].valid = s1_keep_r[i];
      e[i].shift = zcnt[i];
      e[i].data  = s1_data_r[8*i +: 8];
    end
    for (int k = 0; k < LO_STGS; k++) e = compact_stage(e, k);
    lo_elem = e;
  end

  logic              s2_valid_r;
  logic  [ CH_W-1:0] s2_ch_r;
  elem_t [   NB-1:0] s2_elem_r;
  logic  [CNT_W-1:0] s2_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && alive(s1_ch_r, i_active);
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ch_r   <= s1_ch_r;
    s2_elem_r <= lo_elem;
    s2_cnt_r  <= CNT_W'(NB) - nulls;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: remaining compaction stages
  // ---------------------------------------------------------------------------
  logic [LINE_BITS-1:0] packed_data;

  always_comb begin
    elem_t [NB-1:0] e;
    e = s2_elem_r;
    for (int k = LO_STGS; k < Z_W; k++) e = compact_stage(e, k);
    for (int i = 0; i < NB; i++) packed_data[8*i +: 8] = e[i].valid ? e[i].data : 8'h00;
  end

  logic                 s3_valid_r;
  logic [     CH_W-1:0] s3_ch_r;
  logic [LINE_BITS-1:0] s3_data_r;
  logic [    CNT_W-1:0] s3_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && alive(s2_ch_r, i_active);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ch_r   <= s2_ch_r;
    s3_data_r <= packed_data;
    s3_cnt_r  <= s2_cnt_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: place after the channel's partial line
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][OFF_W-1:0] fill_r;
  logic [ OFF_W-1:0]            fill_cur;
  logic [   OFF_W:0]            fill_sum;
  logic                         s3_live;

  always_comb begin
    fill_cur = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (s3_ch_r == CH_W'(c)) fill_cur = fill_r[c];
    end
  end

  assign s3_live  = s3_valid_r && alive(s3_ch_r, i_active);
  assign fill_sum = {1'b0, fill_cur} + (OFF_W + 1)'(s3_cnt_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (!i_active[c]) begin
          fill_r[c] <= '0;
        end else if (s3_live && (s3_ch_r == CH_W'(c))) begin
          fill_r[c] <= (fill_sum >= (OFF_W + 1)'(NB)) ? OFF_W'(fill_sum - (OFF_W + 1)'(NB)) : fill_sum[OFF_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
    end else begin
      o_wr_valid <= s3_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_live) begin
      o_wr_ch   <= s3_ch_r;
      o_wr_win  <= (2 * LINE_BITS)'(s3_data_r) << {fill_cur, 3'b000};
      o_wr_fill <= fill_cur;
      o_wr_cnt  <= s3_cnt_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_count_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_cnt_r <= CNT_W'(NB)));
  a_discard_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tvalid && !dest_live) |-> o_tready);
  a_ready_in_reset: assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);
`endif
  // verilog_format: on

endmodule

// =============================================================================
// asb_tx.sv : transmit path, client stream to line symbols
// =============================================================================

module asb_tx
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int NUM_CH     = MAX_CH,
  parameter int REM_SLICES = ROW_BITS / REM_COLS  // reduced for layout only
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input map_e              i_map,
  input logic [NUM_CH-1:0] i_tx_rst,

  // client stream
  input  logic                               i_tvalid,
  output logic                               o_tready,
  input  logic [ LINE_BITS-1:0]              i_tdata,
  input  logic [BEAT_BYTES-1:0]              i_tkeep,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                               i_tlast,   // packets carry no meaning on transmit
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [      CH_W-1:0]              i_tdest,
  output logic [    NUM_CH-1:0][SPACE_W-1:0] o_space,

  // line symbols
  output logic     o_valid,
  input  logic     i_ready,
  output sym_bus_t o_sym,

  // events
  output logic [NUM_CH-1:0] o_underrun,
  output logic [NUM_CH-1:0] o_discard
);

  localparam int LVL_W = $clog2(OUT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Channel activity
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0] active;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      active[c] = !i_tx_rst[c] && (ch_weight(i_map, CH_W'(c)) != 3'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  logic [     NUM_CH-1:0] room;
  logic [     NUM_CH-1:0] accept;
  logic                   wr_valid;
  logic [       CH_W-1:0] wr_ch;
  logic [2*LINE_BITS-1:0] wr_win;
  logic [      OFF_W-1:0] wr_fill;
  logic [      CNT_W-1:0] wr_cnt;

  asb_tx_ingress #(
    .NUM_CH(NUM_CH)
  ) u_ingress (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_active  (active),
    .i_room    (room),
    .i_tvalid  (i_tvalid),
    .o_tready  (o_tready),
    .i_tdata   (i_tdata),
    .i_tkeep   (i_tkeep),
    .i_tdest   (i_tdest),
    .o_accept  (accept),
    .o_discard (o_discard),
    .o_wr_valid(wr_valid),
    .o_wr_ch   (wr_ch),
    .o_wr_win  (wr_win),
    .o_wr_fill (wr_fill),
    .o_wr_cnt  (wr_cnt)
  );

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic [       1:0]                cal_r;
  logic [NUM_CH-1:0]                fire_ch;
  logic [NUM_CH-1:0]                can_fire;
  logic [NUM_CH-1:0]                live;
  logic [NUM_CH-1:0][INFO_BITS-1:0] cyc;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    asb_tx_chan #(
      .CH        (c),
      .REM_SLICES(REM_SLICES)
    ) u_chan (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_active  (active[c]),
      .i_map     (i_map),
      .i_accept  (accept[c]),
      .i_wr_valid(wr_valid && (wr_ch == CH_W'(c))),
      .i_wr_win  (wr_win),
      .i_wr_fill (wr_fill),
      .i_wr_cnt  (wr_cnt),
      .o_space   (o_space[c]),
      .o_room    (room[c]),
      .i_cal_slot(cal_r),
      .i_fire    (fire_ch[c]),
      .o_can_fire(can_fire[c]),
      .o_live    (live[c]),
      .o_cyc     (cyc[c]),
      .o_underrun(o_underrun[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Line cycle sequencer
  //
  // Cycles are built in calendar order ahead of the output handshake, as far
  // as the output queue has room, so the calendar slot of each cycle is known
  // when it is built.
  // ---------------------------------------------------------------------------
  logic [    LVL_W-1:0] out_count;
  logic                 p1_valid_r;
  logic                 p2_valid_r;
  logic                 credit_ok;
  ch_t                  owner;
  logic                 owner_ok;
  logic                 owner_can;
  logic                 owner_live;
  logic                 fire;
  logic [INFO_BITS-1:0] owner_cyc;

  assign owner     = slot_owner(i_map, cal_r);
  assign owner_ok  = 32'(owner) < NUM_CH;
  assign credit_ok = (32'(out_count) + 32'(p1_valid_r) + 32'(p2_valid_r)) < OUT_DEPTH;

  always_comb begin
    owner_can  = 1'b1;
    owner_live = 1'b0;
    owner_cyc  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (owner == CH_W'(c)) begin
        owner_can  = can_fire[c];
        owner_live = live[c];
        owner_cyc  = cyc[c];
      end
    end
  end

  assign fire = credit_ok && owner_can;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) fire_ch[c] = fire && (owner == CH_W'(c));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_r <= 2'd0;
    end else if (fire) begin
      cal_r <= cal_r + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill
  // ---------------------------------------------------------------------------
  // A slot whose owner has no superframe under way carries the fill, so the
  // line never holds the constant symbols of an all-zero cycle.
  logic [INFO_BITS-1:0] fill_bits;

  asb_tx_fill u_fill (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_step (fire),
    .o_bits (fill_bits)
  );

  // ---------------------------------------------------------------------------
  // Hamming encoders and Gray mapper
  // ---------------------------------------------------------------------------
  logic [INFO_BITS-1:0] p1_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) p1_info_r <= (owner_ok && owner_live) ? owner_cyc : fill_bits;
  end

  logic [LINE_BITS-1:0] line;

  for (genvar w = 0; w < HAM_WORDS; w++) begin : g_ham
    asb_tx_ham u_ham (
      .i_info(p1_info_r[w*HAM_K +: HAM_K]),
      .o_word(line[w*HAM_N +: HAM_N])
    );
  end

  // each axis keeps its sign bit and the level bit of its sample
  logic [LINE_BITS-1:0] mapped;

  always_comb begin
    for (int a = 0; a < LINE_BITS / 2; a++) begin
      mapped[2*a]     = line[2*a];
      mapped[2*a + 1] = !(line[2*a] ^ line[2*a + 1]);
    end
  end

  logic [LINE_BITS-1:0] p2_mapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) p2_mapped_r <= mapped;
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  logic [LINE_BITS-1:0] out_mapped;

  asb_tx_out #(
    .DEPTH(OUT_DEPTH),
    .WIDTH(LINE_BITS)
  ) u_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(p2_valid_r),
    .i_data (p2_mapped_r),
    .o_count(out_count),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data (out_mapped)
  );

  // Gray levels +96, +32, -32, -96: sign, level bit, then a constant 1 and zeros
  always_comb begin
    for (int s = 0; s < SYMS; s++) begin
      for (int a = 0; a < 4; a++) begin
        o_sym[s][8*a +: 8] = {out_mapped[8*s + 2*a], out_mapped[8*s + 2*a + 1], 6'b100000};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // a started channel always has its next row group ready in its slot
  a_line_rate: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (credit_ok && owner_ok) |-> owner_can);
  a_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owner_ok);
`endif
  // verilog_format: on

endmodule

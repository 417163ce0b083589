// =============================================================================
// asb_tx_buf.sv : per-channel client byte buffer
// =============================================================================

module asb_tx_buf
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int LINES = 8,
  parameter int LANES = 3,
  parameter int WIN_W = LANES * ROW_INFO,
  parameter int AVL_W = 12
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_active,

  // ingress
  input  logic                   i_accept,
  input  logic                   i_wr_valid,
  input  logic [2*LINE_BITS-1:0] i_wr_win,
  input  logic [      OFF_W-1:0] i_wr_fill,
  input  logic [      CNT_W-1:0] i_wr_cnt,
  output logic [    SPACE_W-1:0] o_space,
  output logic                   o_room,

  // framer
  output logic [ AVL_W-1:0] o_avail,
  output logic [ WIN_W-1:0] o_win,
  input  logic              i_take,
  input  logic [WOFF_W-1:0] i_take_words
);

  // The stream is the full lines in order followed by the partial line. The
  // read offset counts words into the first of them, so every row starts on
  // a word because rows take 56 or 60 bytes.
  localparam int NB = BEAT_BYTES;
  localparam int LCNT_W = $clog2(LINES + 1);
  localparam int WIN_LINES = (LINE_WORDS - 1 + LANES * ROW_WORDS + LINE_WORDS - 1) / LINE_WORDS;

  logic [LINE_BITS-1:0] line_r    [LINES];
  logic [LINE_BITS-1:0] part_r;
  logic [   LCNT_W-1:0] nline_r;
  logic [    OFF_W-1:0] pfill_r;
  logic [   WOFF_W-1:0] roff_r;
  logic [   LCNT_W-1:0] commit_r;

  // ---------------------------------------------------------------------------
  // Write: merge into the partial line, push it when full
  // ---------------------------------------------------------------------------
  logic [LINE_BITS-1:0] keep_mask;
  logic [LINE_BITS-1:0] merged;
  logic [      OFF_W:0] fill_sum;
  logic                 push;

  assign keep_mask = ~({LINE_BITS{1'b1}} << {i_wr_fill, 3'b000});
  assign merged    = (part_r & keep_mask) | (i_wr_win[LINE_BITS-1:0] & ~keep_mask);
  assign fill_sum  = {1'b0, i_wr_fill} + (OFF_W + 1)'(i_wr_cnt);
  assign push      = i_wr_valid && (fill_sum >= (OFF_W + 1)'(NB));

  // ---------------------------------------------------------------------------
  // Read: advance the offset, drop the lines it leaves
  // ---------------------------------------------------------------------------
  logic [WOFF_W+1:0] roff_sum;
  logic [       1:0] pops;
  logic [WOFF_W-1:0] roff_nxt;

  always_comb begin
    roff_sum = {2'b00, roff_r} + (i_take ? (WOFF_W + 2)'(i_take_words) : '0);
    if (roff_sum >= (WOFF_W + 2)'(2 * LINE_WORDS)) begin
      pops     = 2'd2;
      roff_nxt = WOFF_W'(roff_sum - (WOFF_W + 2)'(2 * LINE_WORDS));
    end else if (roff_sum >= (WOFF_W + 2)'(LINE_WORDS)) begin
      pops     = 2'd1;
      roff_nxt = WOFF_W'(roff_sum - (WOFF_W + 2)'(LINE_WORDS));
    end else begin
      pops     = 2'd0;
      roff_nxt = roff_sum[WOFF_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [LCNT_W-1:0] push_idx;

  assign push_idx = nline_r - LCNT_W'(pops);

  for (genvar i = 0; i < LINES; i++) begin : g_line
    always_ff @(posedge i_clk) begin
      if (push && (push_idx == LCNT_W'(i))) begin
        line_r[i] <= merged;
      end else if (pops == 2'd2) begin
        if (i + 2 < LINES) line_r[i] <= line_r[(i+2)%LINES];
      end else if (pops == 2'd1) begin
        if (i + 1 < LINES) line_r[i] <= line_r[(i+1)%LINES];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      part_r <= i_wr_win[2*LINE_BITS-1:LINE_BITS];
    end else if (i_wr_valid) begin
      part_r <= merged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      nline_r  <= '0;
      pfill_r  <= '0;
      roff_r   <= '0;
      commit_r <= '0;
    end else begin
      nline_r  <= nline_r - LCNT_W'(pops) + LCNT_W'(push);
      roff_r   <= roff_nxt;
      commit_r <= commit_r + LCNT_W'(i_accept) - LCNT_W'(i_wr_valid && !push) - LCNT_W'(pops);
      if (i_wr_valid) begin
        pfill_r <= push ? OFF_W'(fill_sum - (OFF_W + 1)'(NB)) : fill_sum[OFF_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic [LCNT_W-1:0] free_lines;

  assign free_lines = LCNT_W'(LINES) - commit_r;
  assign o_room     = i_active && (commit_r < LCNT_W'(LINES));

  if (LINES > SPACE_MAX) begin : g_space_sat
    assign o_space = !i_active ? '0 : (free_lines > LCNT_W'(SPACE_MAX)) ? SPACE_W'(SPACE_MAX) : SPACE_W'(free_lines);
  end else begin : g_space
    assign o_space = !i_active ? '0 : SPACE_W'(free_lines);
  end

  assign o_avail = AVL_W'(nline_r) * AVL_W'(NB) + AVL_W'(pfill_r) - AVL_W'({roff_r, 2'b00});

  logic [WIN_LINES*LINE_BITS-1:0] win_lines;

  always_comb begin
    for (int i = 0; i < WIN_LINES; i++) begin
      if (LCNT_W'(i) < nline_r) begin
        win_lines[i*LINE_BITS +: LINE_BITS] = (i < LINES) ? line_r[i] : '0;
      end else if (LCNT_W'(i) == nline_r) begin
        win_lines[i*LINE_BITS +: LINE_BITS] = part_r;
      end else begin
        win_lines[i*LINE_BITS +: LINE_BITS] = '0;
      end
    end
  end

  assign o_win = WIN_W'(win_lines >> {roff_r, 5'b00000});

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_fill_match: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    i_wr_valid |-> (i_wr_fill == pfill_r));
  a_take_avail: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    i_take |-> (AVL_W'({i_take_words, 2'b00}) <= o_avail));
  a_pop_lines: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    LCNT_W'(pops) <= nline_r);
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    push |-> (push_idx < LCNT_W'(LINES)));
  a_commit_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    (commit_r <= LCNT_W'(LINES)) && (nline_r <= commit_r));
`endif
  // verilog_format: on

endmodule

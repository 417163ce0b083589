// =============================================================================
// asb_frm_rx_rot.sv : two-stage log shifter for the symbol rotation
// =============================================================================

module asb_frm_rx_rot
  import asb_pkg::*;
#(
  localparam int OFF_W = $clog2(SYMS)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                 i_valid,
  input llr_bus_t             i_prev,
  input llr_bus_t             i_cur,
  input logic     [OFF_W-1:0] i_rot,

  output logic     o_valid,
  output llr_bus_t o_llr
);

  // verilog_format: off
  localparam int SYM_W    = BITS_PER_SYM * LLR_W;
  localparam int BUS_W    = SYMS * SYM_W;
  localparam int WIN_W    = 2 * BUS_W;
  localparam int FINE_W   = 4;                           // low rotation bits, second stage
  localparam int MID_SYMS = SYMS + (1 << FINE_W) - 1;
  localparam int MID_W    = MID_SYMS * SYM_W;
  // verilog_format: on

  // Every level shifts by a constant number of symbols, so each level is one
  // row of 2:1 multiplexers and the selects fan out from one register.

  // ---------------------------------------------------------------------------
  // Stage 1: shift by multiples of 16 symbols
  // ---------------------------------------------------------------------------
  logic [ MID_W-1:0] mid_r;
  logic [FINE_W-1:0] fine_r;
  logic              mid_valid_r;

  // the top of each window falls off the end of the shifter
  /* verilator lint_off UNUSEDSIGNAL */
  for (genvar l = 0; l <= OFF_W - FINE_W; l++) begin : g_coarse
    logic [WIN_W-1:0] win;

    if (l == 0) begin : g_load
      assign win = {i_cur, i_prev};
    end else begin : g_shift
      localparam int SH = (1 << (OFF_W - l)) * SYM_W;
      assign win = i_rot[OFF_W-l] ? (g_coarse[l-1].win >> SH) : g_coarse[l-1].win;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r <= 1'b0;
    end else begin
      mid_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mid_r  <= g_coarse[OFF_W-FINE_W].win[MID_W-1:0];
    fine_r <= i_rot[FINE_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: shift by 0 to 15 symbols
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  for (genvar l = 0; l <= FINE_W; l++) begin : g_fine
    logic [MID_W-1:0] win;

    if (l == 0) begin : g_load
      assign win = mid_r;
    end else begin : g_shift
      localparam int SH = (1 << (FINE_W - l)) * SYM_W;
      assign win = fine_r[FINE_W-l] ? (g_fine[l-1].win >> SH) : g_fine[l-1].win;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= mid_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr <= g_fine[FINE_W].win[BUS_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_rot < OFF_W'(SYMS)));

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == ($past(mid_valid_r) && $past(i_rst_n)));
`endif

endmodule

// =============================================================================
// asb_demap.sv : max-log LLR demapper, Gray 16QAM
// =============================================================================

module asb_demap
  import asb_pkg::*;
#(
  parameter int SYMBOLS = SYMS  // reduced for layout only
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_valid,
  input  sym_t [             SYMBOLS-1:0] i_sym,
  input  logic [             SCALE_W-1:0] i_scale_x,
  input  logic [             SCALE_W-1:0] i_scale_y,
  output logic                            o_valid,
  output llr_t [SYMBOLS*BITS_PER_SYM-1:0] o_llr
);

  // verilog_format: off
  localparam int AXES     = 4;                           // XI, XQ, YI, YQ
  localparam int SAMPLE_W = 8;
  localparam int BOUNDARY = 64;                          // between inner and outer level
  localparam int OFFSET_W = $clog2(BOUNDARY) + 1;        // distance within a segment, 0..64
  localparam int PROD_W   = OFFSET_W + SCALE_W;
  localparam int FRAC_W   = 8;
  localparam int SUM_W    = PROD_W + 1;                  // up to 192 scale + 128
  localparam int MAG_W    = LLR_W - 1;
  localparam int HALF     = 1 << (FRAC_W - 1);
  // verilog_format: on

  logic                            valid_r;
  sym_t [             SYMBOLS-1:0] sym_r;
  logic [             SCALE_W-1:0] scale_x_r;
  logic [             SCALE_W-1:0] scale_y_r;
  logic [               SUM_W-1:0] rail_x_r;
  logic [               SUM_W-1:0] rail_y_r;
  llr_t [SYMBOLS*BITS_PER_SYM-1:0] llr;

  // ---------------------------------------------------------------------------
  // Rounding and clipping of one scaled metric plus one half
  // ---------------------------------------------------------------------------
  // the bits below the rounding point have done their part in the carry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic llr_t quantize(logic negative, logic [SUM_W-1:0] sum);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MAG_W-1:0] mag;

    mag = (|sum[SUM_W-1:FRAC_W+MAG_W]) ? MAG_W'(LLR_MAX) : sum[FRAC_W+:MAG_W];
    quantize = negative ? -llr_t'({1'b0, mag}) : llr_t'({1'b0, mag});
  endfunction

  // ---------------------------------------------------------------------------
  // Both label LLRs of one axis sample, {label 1, label 0}
  // ---------------------------------------------------------------------------
  // With d the distance of |v| from 0 or from 64, whichever is below it, and
  // rail = 64 scale + 128, the scaled metrics plus one half are:
  //   |v| <= 64:  |f0| scale + 128 = d scale + 128,    |f1| scale + 128 = rail - d scale
  //   |v| >  64:  |f0| scale + 128 = 2 d scale + rail,  |f1| scale + 128 = d scale + 128
  // so one multiplier serves both labels.
  function automatic logic [1:0][LLR_W-1:0] demap_axis(logic signed [SAMPLE_W-1:0] sample, logic [SCALE_W-1:0] scale,
                                                       logic [SUM_W-1:0] rail);
    logic [SAMPLE_W-1:0] level;
    logic                outer;
    logic [OFFSET_W-1:0] offset;
    logic [  PROD_W-1:0] prod;
    logic [   SUM_W-1:0] sign_sum;
    logic [   SUM_W-1:0] level_sum;

    level  = sample[SAMPLE_W-1] ? -sample : sample;
    outer  = (level > SAMPLE_W'(BOUNDARY));
    offset = OFFSET_W'(outer ? level - SAMPLE_W'(BOUNDARY) : level);
    prod   = PROD_W'(offset) * PROD_W'(scale);

    if (outer) begin
      sign_sum  = (SUM_W'(prod) << 1) + rail;
      level_sum = SUM_W'(prod) + SUM_W'(HALF);
    end else begin
      sign_sum  = SUM_W'(prod) + SUM_W'(HALF);
      level_sum = rail - SUM_W'(prod);
    end

    demap_axis[0] = quantize(sample[SAMPLE_W-1], sign_sum);
    demap_axis[1] = quantize(level < SAMPLE_W'(BOUNDARY), level_sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sym_r     <= i_sym;
    scale_x_r <= i_scale_x;
    scale_y_r <= i_scale_y;
    rail_x_r  <= (SUM_W'(i_scale_x) << $clog2(BOUNDARY)) + SUM_W'(HALF);
    rail_y_r  <= (SUM_W'(i_scale_y) << $clog2(BOUNDARY)) + SUM_W'(HALF);
  end

  // ---------------------------------------------------------------------------
  // Label LLRs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < SYMBOLS; s++) begin
      for (int a = 0; a < AXES; a++) begin
        {llr[BITS_PER_SYM*s+2*a+1], llr[BITS_PER_SYM*s+2*a]} =
            demap_axis(sym_r[s][SAMPLE_W*a+:SAMPLE_W], (a < 2) ? scale_x_r : scale_y_r, (a < 2) ? rail_x_r : rail_y_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr <= llr;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic llr_low;

  always_comb begin
    llr_low = 1'b0;
    for (int b = 0; b < SYMBOLS * BITS_PER_SYM; b++) begin
      llr_low = llr_low || (o_llr[b] == llr_t'(-(LLR_MAX + 1)));
    end
  end

  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !llr_low);

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##2 (o_valid == $past(i_valid, 2)));
`endif

endmodule

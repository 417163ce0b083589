// =============================================================================
// asb_chase.sv : inner decoder array, ten Hamming words per cycle
// =============================================================================

module asb_chase
  import asb_pkg::*;
  import asb_chase_pkg::*;
#(
  parameter bit CHASE_EN = 1'b1,
  parameter int LANES    = HAM_WORDS  // reduced for layout only
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_valid,
  input  llr_t    [LANES*HAM_N-1:0] i_llr,
  input  rx_tag_t                   i_tag,
  output logic                      o_valid,
  output logic    [LANES*HAM_K-1:0] o_info,
  output rx_tag_t                   o_tag,
  output logic    [   PREFEC_W-1:0] o_prefec
);

  // verilog_format: off
  localparam int LATENCY   = CHASE_EN ? SOFT_LAT : HARD_LAT;
  // verilog_format: on

  logic    [ LATENCY-1:0]                 valid_r;
  rx_tag_t [ LATENCY-1:0]                 tag_r;
  logic    [   LANES-1:0][FLIP_CNT_W-1:0] flips;
  logic    [PREFEC_W-1:0]                 flip_sum;
  logic    [PREFEC_W-1:0]                 prefec_r;

  // ---------------------------------------------------------------------------
  // Word lanes
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    if (CHASE_EN) begin : g_soft
      asb_chase_lane u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_llr  (i_llr[HAM_N*l+:HAM_N]),
        .o_info (o_info[HAM_K*l+:HAM_K]),
        .o_flips(flips[l])
      );
    end else begin : g_hard
      asb_chase_hard u_lane (
        .i_clk  (i_clk),
        .i_llr  (i_llr[HAM_N*l+:HAM_N]),
        .o_info (o_info[HAM_K*l+:HAM_K]),
        .o_flips(flips[l])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and tag
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[LATENCY-2:0], i_tag};
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_tag   = tag_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Bits changed in the cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    flip_sum = '0;
    for (int l = 0; l < LANES; l++) begin
      flip_sum = flip_sum + PREFEC_W'(flips[l]);
    end
  end

  // zero outside valid cycles, so that a counter may add it unqualified
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefec_r <= '0;
    end else begin
      prefec_r <= valid_r[LATENCY-2] ? flip_sum : '0;
    end
  end

  assign o_prefec = prefec_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic llr_low;

  always_comb begin
    llr_low = 1'b0;
    for (int b = 0; b < LANES * HAM_N; b++) begin
      llr_low = llr_low || (i_llr[b] == llr_t'(-(LLR_MAX + 1)));
    end
  end

  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !llr_low);

  a_prefec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_prefec <= PREFEC_W'(LANES * (LRP + 1))));
`endif

endmodule

// =============================================================================
// asb_chase_hard.sv : hard-decision SEC-DED decoder of one word
// =============================================================================

module asb_chase_hard
  import asb_pkg::*;
  import asb_chase_pkg::*;
(
  input  logic                  i_clk,
  input  llr_t [     HAM_N-1:0] i_llr,
  output logic [     HAM_K-1:0] o_info,
  output logic [FLIP_CNT_W-1:0] o_flips
);

  // Latency matches the soft lane, with o_info registered twice and o_flips
  // once.

  logic [HAM_N-1:0] hard;
  syn_t             syn;
  logic             par;
  fix_t             fix;

  logic [HAM_K-1:0] info_r;
  logic             fix_r;
  idx_t             pos_r;
  logic [HAM_K-1:0] mask;

  // ---------------------------------------------------------------------------
  // Cycle 1: syndrome and correction
  // ---------------------------------------------------------------------------
  always_comb begin
    syn = '0;
    for (int t = 0; t < HAM_N; t++) begin
      hard[t] = i_llr[t][LLR_W-1];
      if (hard[t]) syn = syn ^ COLUMN[t];
    end
    par = ^hard;
    fix = FIX[syn];
  end

  always_ff @(posedge i_clk) begin
    info_r <= hard[HAM_K-1:0];
    fix_r  <= par && fix.ok;
    pos_r  <= fix.pos;
  end

  // ---------------------------------------------------------------------------
  // Cycle 2: corrected word
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < HAM_K; j++) begin
      mask[j] = fix_r && (pos_r == idx_t'(j));
    end
  end

  always_ff @(posedge i_clk) begin
    o_info <= info_r ^ mask;
  end

  assign o_flips = FLIP_CNT_W'(fix_r);

endmodule

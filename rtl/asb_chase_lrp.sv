// =============================================================================
// asb_chase_lrp.sv : least reliable positions of one word
// =============================================================================

module asb_chase_lrp
  import asb_pkg::*;
  import asb_chase_pkg::*;
(
  input  logic                         i_clk,
  input  logic  [HAM_N-1:0][REL_W-1:0] i_rel,
  output list_t                        o_list
);

  // The last level is left to the caller's cycle. Index bits that are fixed
  // within a subtree are constant and drop out in synthesis.

  list_t [HAM_N-1:0]    leaf;
  list_t [HAM_N/2-1:0]  level1;
  list_t [HAM_N/4-1:0]  level2;
  list_t [HAM_N/4-1:0]  level2_r;
  list_t [HAM_N/8-1:0]  level3;
  list_t [HAM_N/16-1:0] level4;
  list_t [HAM_N/16-1:0] level4_r;
  list_t [HAM_N/32-1:0] level5;
  list_t [HAM_N/64-1:0] level6;
  list_t [HAM_N/64-1:0] level6_r;

  // ---------------------------------------------------------------------------
  // Levels 1 and 2
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < HAM_N; t++) begin
      leaf[t]        = '0;
      leaf[t][0].rel = i_rel[t];
      leaf[t][0].idx = idx_t'(t);
    end
    for (int p = 0; p < HAM_N / 2; p++) begin
      level1[p] = merge_lists(leaf[2*p], leaf[2*p+1], 1);
    end
    for (int p = 0; p < HAM_N / 4; p++) begin
      level2[p] = merge_lists(level1[2*p], level1[2*p+1], 2);
    end
  end

  always_ff @(posedge i_clk) begin
    level2_r <= level2;
  end

  // ---------------------------------------------------------------------------
  // Levels 3 and 4
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < HAM_N / 8; p++) begin
      level3[p] = merge_lists(level2_r[2*p], level2_r[2*p+1], LRP);
    end
    for (int p = 0; p < HAM_N / 16; p++) begin
      level4[p] = merge_lists(level3[2*p], level3[2*p+1], LRP);
    end
  end

  always_ff @(posedge i_clk) begin
    level4_r <= level4;
  end

  // ---------------------------------------------------------------------------
  // Levels 5 and 6
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < HAM_N / 32; p++) begin
      level5[p] = merge_lists(level4_r[2*p], level4_r[2*p+1], LRP);
    end
    for (int p = 0; p < HAM_N / 64; p++) begin
      level6[p] = merge_lists(level5[2*p], level5[2*p+1], LRP);
    end
  end

  always_ff @(posedge i_clk) begin
    level6_r <= level6;
  end

  // ---------------------------------------------------------------------------
  // Level 7
  // ---------------------------------------------------------------------------
  assign o_list = merge_lists(level6_r[0], level6_r[1], LRP);

endmodule

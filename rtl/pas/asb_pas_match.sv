// =============================================================================
// asb_pas_match.sv : CCDM unranking pipeline, L lanes
// =============================================================================

module asb_pas_match
  import asb_pas_pkg::*;
#(
  parameter int N     = asb_pas_pkg::N,
  parameter int LANES = asb_pas_pkg::L,
  parameter int TAG_W = $bits(pas_tx_tag_t)
) (
  input logic i_clk,
  input logic i_rst_n,

  // indices, one group a cycle
  input logic                    i_valid,
  input logic                    i_bypass,
  input logic [  W_W-1:0]        i_weight,
  input logic [LANES-1:0][N-1:0] i_index,
  input logic [TAG_W-1:0]        i_tag,

  // blocks, match_latency(N) cycles later
  output logic                    o_valid,
  output logic [LANES-1:0][N-1:0] o_block,
  output logic [TAG_W-1:0]        o_tag
);

  localparam int PARTS = 8;  // subtractor parts of one lane
  localparam int PART_W = (N + PARTS - 1) / PARTS;
  localparam int SUM_W = PARTS * PART_W;

  // ---------------------------------------------------------------------------
  // Stage contents
  // ---------------------------------------------------------------------------
  // Below position p a lane's word holds the index still to be unranked, and
  // above it the block bits already decided, so the word is N bits wide at
  // every stage. A bypass word passes through unchanged. Each array below
  // holds at p what leaves position p, and at N the input group.
  //
  // The fields are kept apart rather than packed into one structure, because
  // such a structure makes Verilator 5.052 run out of memory at N = 16 and
  // LANES = 1.
  logic [    N-1:0]          valid_a_r;
  logic [    N-1:0]          valid_b_r;

  logic                      bypass    [N+1];
  logic [TAG_W-1:0]          tag       [N+1];
  logic [LANES-1:0][W_W-1:0] weight    [N+1];  // remaining weight of each lane
  logic [LANES-1:0][  N-1:0] word      [N+1];

  // C(p, j) for the weights a lane can hold, zero past N / 2
  function automatic logic [N-1:0] coef_of(int p, logic [W_W-1:0] j);
    coef_of = '0;
    for (int w = 0; w <= N / 2; w++) begin
      if (int'(j) == w) coef_of = N'(binom(p, w));
    end
  endfunction

  assign bypass[N] = i_bypass;
  assign tag[N]    = i_tag;
  assign weight[N] = {LANES{i_weight}};
  assign word[N]   = i_index;

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a_r <= '0;
      valid_b_r <= '0;
    end else begin
      valid_a_r <= {i_valid, valid_b_r[N-1:1]};
      valid_b_r <= valid_a_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Positions, N - 1 down to 0
  // ---------------------------------------------------------------------------
  // Each lane's difference is split into PARTS parts of PART_W bits. Stage A
  // compares the parts apart, and stage B finds the borrow into each part
  // from those results before it subtracts, so that no borrow ripples
  // through more than one part in a cycle.
  for (genvar p = N - 1; p >= 0; p--) begin : g_pos
    localparam int COEF_W = p + 1;
    localparam logic [N-1:0] LOW = {N{1'b1}} >> (N - 1 - p);

    logic                         bypass_a_r;
    logic                         bypass_b_r;
    logic [TAG_W-1:0]             tag_a_r;
    logic [TAG_W-1:0]             tag_b_r;
    logic [LANES-1:0][   W_W-1:0] weight_a_r;
    logic [LANES-1:0][   W_W-1:0] weight_b_nxt;
    logic [LANES-1:0][   W_W-1:0] weight_b_r;
    logic [LANES-1:0][     N-1:0] word_a_r;
    logic [LANES-1:0][     N-1:0] word_b_nxt;
    logic [LANES-1:0][     N-1:0] word_b_r;
    logic [LANES-1:0][COEF_W-1:0] coef_nxt;
    logic [LANES-1:0][COEF_W-1:0] coef_r;
    logic [LANES-1:0][ PARTS-1:0] below_nxt;
    logic [LANES-1:0][ PARTS-1:0] below_r;
    logic [LANES-1:0][ PARTS-1:0] equal_nxt;
    logic [LANES-1:0][ PARTS-1:0] equal_r;
    logic [LANES-1:0][   PARTS:0] borrow;
    logic [LANES-1:0]             take;
    logic [LANES-1:0][COEF_W-1:0] low;
    logic [ PART_W:0]             part;
    logic [SUM_W-1:0]             rest_a;
    logic [SUM_W-1:0]             addend_a;
    logic [SUM_W-1:0]             rest_b;
    logic [SUM_W-1:0]             addend_b;
    logic [SUM_W-1:0]             diff;

    // Stage A: coefficient read and compare of each part
    // In bypass the coefficient is 2^p, so the compare takes bit p of the word
    // and the subtract clears it.
    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        if (bypass[p+1]) begin
          coef_nxt[l] = COEF_W'(1) << p;
        end else begin
          coef_nxt[l] = COEF_W'(coef_of(p, weight[p+1][l]));
        end

        rest_a   = SUM_W'(word[p+1][l] & LOW);
        addend_a = SUM_W'(coef_nxt[l]);
        for (int s = 0; s < PARTS; s++) begin
          part = {1'b0, rest_a[s*PART_W+:PART_W]} - {1'b0, addend_a[s*PART_W+:PART_W]};
          below_nxt[l][s] = part[PART_W];
          equal_nxt[l][s] = (part == '0);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      bypass_a_r <= bypass[p+1];
      tag_a_r    <= tag[p+1];
      weight_a_r <= weight[p+1];
      word_a_r   <= word[p+1];
      coef_r     <= coef_nxt;
      below_r    <= below_nxt;
      equal_r    <= equal_nxt;
    end

    // Stage B: borrow into each part and subtract
    // A borrow passes a part that equals its part of the coefficient.
    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        borrow[l][0] = 1'b0;
        for (int s = 0; s < PARTS; s++) begin
          borrow[l][s+1] = below_r[l][s] || (equal_r[l][s] && borrow[l][s]);
        end
        take[l]  = !borrow[l][PARTS];

        rest_b   = SUM_W'(word_a_r[l] & LOW);
        addend_b = SUM_W'(coef_r[l]);
        for (int s = 0; s < PARTS; s++) begin
          diff[s*PART_W+:PART_W] = rest_b[s*PART_W+:PART_W] - addend_b[s*PART_W+:PART_W] - PART_W'(borrow[l][s]);
        end

        low[l]          = COEF_W'(take[l] ? diff : rest_b);
        low[l][p]       = take[l];
        word_b_nxt[l]   = (word_a_r[l] & ~LOW) | N'(low[l]);
        weight_b_nxt[l] = weight_a_r[l] - W_W'(take[l]);
      end
    end

    always_ff @(posedge i_clk) begin
      bypass_b_r <= bypass_a_r;
      tag_b_r    <= tag_a_r;
      weight_b_r <= weight_b_nxt;
      word_b_r   <= word_b_nxt;
    end

    assign bypass[p] = bypass_b_r;
    assign tag[p]    = tag_b_r;
    assign weight[p] = weight_b_r;
    assign word[p]   = word_b_r;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_valid = valid_b_r[0];
  assign o_block = word[0];
  assign o_tag   = tag[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

`ifndef SYNTHESIS
  // The weight and whether each index lies below C(N, w) ride beside the
  // pipeline, so that every shaped block of a legal index is checked.
  typedef struct packed {
    logic [W_W-1:0]   weight;
    logic [LANES-1:0] legal;
  } shadow_t;

  localparam int LEGAL_W = N + RANK_W;

  logic    [match_latency(N)-1:0] shadow_valid_r;
  shadow_t                        shadow_in;
  shadow_t [match_latency(N)-1:0] shadow_r;

  always_comb begin
    shadow_in.weight = i_weight;
    for (int l = 0; l < LANES; l++) begin
      shadow_in.legal[l] = (i_weight >= W_W'(1)) && (int'(i_weight) <= N / 2)
          && (LEGAL_W'(i_index[l]) < LEGAL_W'(binom_full(N, int'(i_weight))));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      shadow_valid_r <= {shadow_valid_r[match_latency(N)-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    shadow_r <= {shadow_r[match_latency(N)-2:0], shadow_in};
  end

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == shadow_valid_r[match_latency(N)-1]);

  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_block_weight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !bypass[0] && shadow_r[match_latency(
        N
    )-1].legal[l] |-> ($countones(
        o_block[l]
    ) == int'(shadow_r[match_latency(
        N
    )-1].weight)));

    a_weight_spent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !bypass[0] && shadow_r[match_latency(
        N
    )-1].legal[l] |-> (weight[0][l] == '0));
  end
`endif

endmodule

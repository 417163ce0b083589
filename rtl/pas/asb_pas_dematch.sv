// =============================================================================
// asb_pas_dematch.sv : CCDM ranking pipeline with block checks, L lanes
// =============================================================================

module asb_pas_dematch
  import asb_pas_pkg::*;
#(
  parameter int N     = asb_pas_pkg::N,
  parameter int LANES = asb_pas_pkg::L,
  parameter int TAG_W = $bits(pas_rx_tag_t)
) (
  input logic i_clk,
  input logic i_rst_n,

  // blocks, one group a cycle
  input logic                    i_valid,
  input logic                    i_bypass,
  input logic [  W_W-1:0]        i_weight,
  input logic [  K_W-1:0]        i_k,
  input logic [LANES-1:0][N-1:0] i_block,
  input logic [TAG_W-1:0]        i_tag,

  // ranks, dematch_latency(N) cycles later
  output logic                    o_valid,
  output logic [LANES-1:0][N-1:0] o_bits,
  output logic [LANES-1:0]        o_invalid,
  output logic [LANES-1:0]        o_range,
  output logic [TAG_W-1:0]        o_tag
);

  localparam int COUNT_W = $clog2(N + 1);
  localparam int PARTS = 4;  // adder parts of one lane
  localparam int PART_W = (N + PARTS - 1) / PARTS;
  localparam int SUM_W = PARTS * PART_W;

  // ---------------------------------------------------------------------------
  // Stage contents
  // ---------------------------------------------------------------------------
  // The rank is built from position 0 upwards. With j the number of ones at
  // and below position p, a one at p adds C(p, j), which equals the term of
  // the top-down sum for every block of weight w. The rank below position p
  // then fits in p bits, and it shares each lane's word with the block bits
  // not yet ranked above it.
  typedef struct packed {
    logic                          bypass;
    logic [W_W-1:0]                weight;
    logic [K_W-1:0]                k;
    logic [TAG_W-1:0]              tag;
    logic [LANES-1:0][COUNT_W-1:0] count;   // ones ranked so far
    logic [LANES-1:0][N-1:0]       word;
  } stage_t;

  logic [N-1:0] valid_a_r;
  logic [N-1:0] valid_b_r;
  stage_t [N:0] link;  // link[p] enters position p, link[N] the checks
  logic [LANES-1:0][N-1:0] coef[N];  // coef[p] is added at position p

  // Addend of position p: C(p, count + 1) for a one, zero where the block
  // already holds N / 2 ones or more. In bypass a one adds 2^p, so the sum
  // puts the bit back in its place.
  function automatic logic [N-1:0] coef_of(int p, logic one, logic bypass, logic [COUNT_W-1:0] count);
    if (!one) begin
      coef_of = '0;
    end else if (bypass) begin
      coef_of = N'(1) << p;
    end else begin
      coef_of = '0;
      for (int j = 0; j < N / 2; j++) begin
        if (int'(count) == j) coef_of = N'(binom(p, j + 1));
      end
    end
  endfunction

  assign link[0] = '{bypass: i_bypass, weight: i_weight, k: i_k, tag: i_tag, count: '0, word: i_block};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      coef[0][l] = coef_of(0, i_block[l][0], i_bypass, '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a_r <= '0;
      valid_b_r <= '0;
      o_valid   <= 1'b0;
    end else begin
      valid_a_r <= {valid_b_r[N-2:0], i_valid};
      valid_b_r <= valid_a_r;
      o_valid   <= valid_b_r[N-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Positions, 0 up to N - 1
  // ---------------------------------------------------------------------------
  // Each lane's sum is split into PARTS parts of PART_W bits. Stage A adds
  // the parts apart and keeps their carries, and stage B hands each carry on
  // to the part above, so that no carry ripples through more than one part
  // in a cycle. Stage B also looks up the addend of the next position.
  for (genvar p = 0; p < N; p++) begin : g_pos
    localparam logic [N-1:0] SUM = {N{1'b1}} >> (N - 1 - p);  // rank bits once p is added
    localparam logic [N-1:0] RANK = SUM >> 1;  // rank bits before

    stage_t                        stage_a_nxt;
    stage_t                        stage_a_r;
    stage_t                        stage_b_nxt;
    stage_t                        stage_b_r;
    logic   [LANES-1:0][PARTS-2:0] carry_nxt;
    logic   [LANES-1:0][PARTS-2:0] carry_r;
    logic   [LANES-1:0][PARTS-1:0] carry_in;
    logic   [ PART_W:0]            part;
    logic   [SUM_W-1:0]            addend;
    logic   [SUM_W-1:0]            sum_a;
    logic   [SUM_W-1:0]            sum_b;

    // Stage A: add each part and count
    always_comb begin
      stage_a_nxt = link[p];
      for (int l = 0; l < LANES; l++) begin
        addend = SUM_W'(coef[p][l]);
        sum_a  = SUM_W'(link[p].word[l] & RANK);
        for (int s = 0; s < PARTS; s++) begin
          part = {1'b0, sum_a[s*PART_W+:PART_W]} + {1'b0, addend[s*PART_W+:PART_W]};
          sum_a[s*PART_W+:PART_W] = part[PART_W-1:0];
          if (s < PARTS - 1) carry_nxt[l][s] = part[PART_W];
        end
        stage_a_nxt.word[l]  = (link[p].word[l] & ~SUM) | (N'(sum_a) & SUM);
        stage_a_nxt.count[l] = link[p].count[l] + COUNT_W'(link[p].word[l][p]);
      end
    end

    always_ff @(posedge i_clk) begin
      stage_a_r <= stage_a_nxt;
      carry_r   <= carry_nxt;
    end

    // Stage B: carry into each part
    // A carry passes a part whose sum is all ones.
    always_comb begin
      stage_b_nxt = stage_a_r;
      for (int l = 0; l < LANES; l++) begin
        sum_b          = SUM_W'(stage_a_r.word[l] & SUM);
        carry_in[l][0] = 1'b0;
        for (int s = 1; s < PARTS; s++) begin
          carry_in[l][s] = carry_r[l][s-1] || (carry_in[l][s-1] && (&sum_b[(s-1)*PART_W+:PART_W]));
        end
        for (int s = 0; s < PARTS; s++) begin
          sum_b[s*PART_W+:PART_W] = sum_b[s*PART_W+:PART_W] + PART_W'(carry_in[l][s]);
        end
        stage_b_nxt.word[l] = (stage_a_r.word[l] & ~SUM) | (N'(sum_b) & SUM);
      end
    end

    always_ff @(posedge i_clk) begin
      stage_b_r <= stage_b_nxt;
    end

    assign link[p+1] = stage_b_r;

    // Stage B: addend of the next position
    if (p < N - 1) begin : g_next
      localparam int COEF_W = p + 2;

      logic [LANES-1:0][COEF_W-1:0] coef_nxt;
      logic [LANES-1:0][COEF_W-1:0] coef_r;

      always_comb begin
        for (int l = 0; l < LANES; l++) begin
          coef_nxt[l] = COEF_W'(coef_of(p + 1, stage_a_r.word[l][p+1], stage_a_r.bypass, stage_a_r.count[l]));
        end
      end

      always_ff @(posedge i_clk) begin
        coef_r <= coef_nxt;
      end

      always_comb begin
        for (int l = 0; l < LANES; l++) begin
          coef[p+1][l] = N'(coef_r[l]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight and range checks
  // ---------------------------------------------------------------------------
  logic [    N-1:0]        above_k;
  logic [LANES-1:0]        invalid;
  logic [LANES-1:0]        range;
  logic [LANES-1:0][N-1:0] bits;

  always_comb begin
    for (int b = 0; b < N; b++) begin
      above_k[b] = (b >= int'(link[N].k));
    end

    for (int l = 0; l < LANES; l++) begin
      invalid[l] = !link[N].bypass && (int'(link[N].count[l]) != int'(link[N].weight));
      range[l]   = !link[N].bypass && !invalid[l] && (|(link[N].word[l] & above_k));
      bits[l]    = (invalid[l] || range[l]) ? '0 : link[N].word[l];
    end
  end

  always_ff @(posedge i_clk) begin
    o_bits    <= bits;
    o_invalid <= invalid;
    o_range   <= range;
    o_tag     <= link[N].tag;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_one_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !(o_invalid[l] && o_range[l]));

    a_flagged_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && (o_invalid[l] || o_range[l]) |-> (o_bits[l] == '0));
  end

`ifndef SYNTHESIS
  // Mode and the weight test of each input block ride beside the pipeline.
  typedef struct packed {
    logic             bypass;
    logic [LANES-1:0] invalid;
  } shadow_t;

  logic    [dematch_latency(N)-1:0] shadow_valid_r;
  shadow_t                          shadow_in;
  shadow_t [dematch_latency(N)-1:0] shadow_r;

  always_comb begin
    shadow_in.bypass = i_bypass;
    for (int l = 0; l < LANES; l++) begin
      shadow_in.invalid[l] = !i_bypass && ($countones(i_block[l]) != int'(i_weight));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      shadow_valid_r <= {shadow_valid_r[dematch_latency(N)-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    shadow_r <= {shadow_r[dematch_latency(N)-2:0], shadow_in};
  end

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == shadow_valid_r[dematch_latency(N)-1]);

  a_weight_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_invalid == shadow_r[dematch_latency(
      N
  )-1].invalid));

  a_bypass_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && shadow_r[dematch_latency(
      N
  )-1].bypass |-> (o_range == '0));
`endif

endmodule

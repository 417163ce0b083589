// =============================================================================
// asb_frm_rx_cmp.sv : marker and descriptor compare at every symbol offset
// =============================================================================

module asb_frm_rx_cmp
  import asb_pkg::*;
#(
  localparam int OFF_W    = $clog2(SYMS),
  localparam int OH_SYMS  = (HAM_N + 64) / BITS_PER_SYM,  // marker to end of descriptor
  localparam int WIN_SYMS = SYMS + OH_SYMS - 1,
  localparam int WIN_BITS = WIN_SYMS * BITS_PER_SYM
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                 i_valid,
  input logic [ WIN_BITS-1:0] i_hard,
  input map_e                 i_map,
  input logic [FRM_CFG_W-1:0] i_sync_thr,
  input logic [   MAX_CH-1:0] i_search,    // channels whose candidates may be taken

  output logic             o_valid,
  output logic [ SYMS-1:0] o_cand,
  output ch_t  [ SYMS-1:0] o_cand_ch,
  output logic             o_found,
  output logic [OFF_W-1:0] o_off,
  output ch_t              o_ch
);

  // verilog_format: off
  localparam int MK_BITS   = 64;
  localparam int COPIES    = 8;                          // descriptor copies of a field, each polarity
  localparam int DESC_SYM  = HAM_N / BITS_PER_SYM;
  localparam int FIELDS    = 4;
  localparam int VOTE_W    = 5;
  localparam int HALF_W    = 6;
  localparam int TREE_N    = 256;
  localparam int TREE_LV   = 8;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Popcount trees
  // ---------------------------------------------------------------------------
  // Each step adds neighbouring fields in place. The operand bits above every
  // partial sum are constant zero, so no carry crosses a field and each step
  // is a row of small independent adders.
  function automatic logic [HALF_W-1:0] ones32(logic [31:0] x);
    /* verilator no_inline_task */
    logic [31:0] p1;
    logic [31:0] p2;
    logic [31:0] p3;
    logic [31:0] p4;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] p5;
    /* verilator lint_on UNUSEDSIGNAL */
    p1 = (x & 32'h5555_5555) + ((x >> 1) & 32'h5555_5555);
    p2 = (p1 & 32'h3333_3333) + ((p1 >> 2) & 32'h3333_3333);
    p3 = (p2 & 32'h0F0F_0F0F) + ((p2 >> 4) & 32'h0F0F_0F0F);
    p4 = (p3 & 32'h00FF_00FF) + ((p3 >> 8) & 32'h00FF_00FF);
    p5 = (p4 & 32'h0000_FFFF) + ((p4 >> 16) & 32'h0000_FFFF);
    return p5[HALF_W-1:0];
  endfunction

  function automatic logic [VOTE_W-1:0] ones16(logic [15:0] x);
    /* verilator no_inline_task */
    logic [15:0] p1;
    logic [15:0] p2;
    logic [15:0] p3;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [15:0] p4;
    /* verilator lint_on UNUSEDSIGNAL */
    p1 = (x & 16'h5555) + ((x >> 1) & 16'h5555);
    p2 = (p1 & 16'h3333) + ((p1 >> 2) & 16'h3333);
    p3 = (p2 & 16'h0F0F) + ((p2 >> 4) & 16'h0F0F);
    p4 = (p3 & 16'h00FF) + ((p3 >> 8) & 16'h00FF);
    return p4[VOTE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: half mismatch counts and descriptor vote
  // ---------------------------------------------------------------------------
  logic                                  s1_valid_r;
  logic [      HALF_W-1:0]               s1_mis_lo_nxt  [SYMS];
  logic [      HALF_W-1:0]               s1_mis_hi_nxt  [SYMS];
  logic [        SYMS-1:0]               s1_desc_ok_nxt;
  ch_t  [        SYMS-1:0]               s1_desc_ch_nxt;
  logic [      HALF_W-1:0]               s1_mis_lo_r    [SYMS];
  logic [      HALF_W-1:0]               s1_mis_hi_r    [SYMS];
  logic [        SYMS-1:0]               s1_desc_ok_r;
  ch_t  [        SYMS-1:0]               s1_desc_ch_r;

  // Bit lanes of the window: lane k holds field k of every symbol, so the
  // eight copies of a descriptor field are eight adjacent lane bits.
  logic [BITS_PER_SYM-1:0][WIN_SYMS-1:0] lane;

  for (genvar s = 0; s < WIN_SYMS; s++) begin : g_lane
    for (genvar k = 0; k < BITS_PER_SYM; k++) begin : g_bit
      assign lane[k][s] = i_hard[s*BITS_PER_SYM+k];
    end
  end

  for (genvar o = 0; o < SYMS; o++) begin : g_off
    logic [MK_BITS-1:0] diff;
    logic [ FIELDS-1:0] field;
    logic [ FIELDS-1:0] tie;

    assign diff             = i_hard[o*BITS_PER_SYM+:MK_BITS] ^ FRAME_MARKER;
    assign s1_mis_lo_nxt[o] = ones32(diff[31:0]);
    assign s1_mis_hi_nxt[o] = ones32(diff[63:32]);

    // field f is carried direct in field f and inverted in field f+4 of the
    // eight descriptor symbols
    for (genvar f = 0; f < FIELDS; f++) begin : g_field
      logic [VOTE_W-1:0] votes;
      assign votes    = ones16({lane[f][o+DESC_SYM +: COPIES], ~lane[f+FIELDS][o+DESC_SYM +: COPIES]});
      assign field[f] = (votes > VOTE_W'(COPIES));
      assign tie[f]   = (votes == VOTE_W'(COPIES));
    end

    assign s1_desc_ch_nxt[o] = field[3:2];
    assign s1_desc_ok_nxt[o] = ~|tie && (field[1:0] == i_map) && (ch_weight(i_map, field[3:2]) != 3'd0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_mis_lo_r  <= s1_mis_lo_nxt;
    s1_mis_hi_r  <= s1_mis_hi_nxt;
    s1_desc_ok_r <= s1_desc_ok_nxt;
    s1_desc_ch_r <= s1_desc_ch_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: threshold
  // ---------------------------------------------------------------------------
  logic            s2_valid_r;
  logic [SYMS-1:0] s2_cand_nxt;
  logic [SYMS-1:0] s2_cand_r;
  ch_t  [SYMS-1:0] s2_cand_ch_r;

  for (genvar o = 0; o < SYMS; o++) begin : g_thr
    logic [HALF_W:0] mis;
    assign mis            = {1'b0, s1_mis_lo_r[o]} + {1'b0, s1_mis_hi_r[o]};
    assign s2_cand_nxt[o] = s1_desc_ok_r[o] && (mis <= (HALF_W + 1)'(i_sync_thr));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_cand_r    <= s2_cand_nxt;
    s2_cand_ch_r <= s1_desc_ch_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: lowest candidate offset of a searching channel
  // ---------------------------------------------------------------------------
  // Candidates of channels that are not searching are dropped at the leaves,
  // so they can never hide a higher candidate of a searching channel.
  logic [SYMS-1:0] s3_take;

  for (genvar o = 0; o < SYMS; o++) begin : g_take
    assign s3_take[o] = s2_cand_r[o] && i_search[s2_cand_ch_r[o]];
  end

  // Binary tree over 256 leaves, the lower half winning at every node
  for (genvar l = 0; l <= TREE_LV; l++) begin : g_tree
    localparam int NODES = TREE_N >> l;
    logic [NODES-1:0]            hit;
    logic [NODES-1:0][OFF_W-1:0] off;
    ch_t  [NODES-1:0]            ch;

    for (genvar i = 0; i < NODES; i++) begin : g_node
      if (l > 0) begin : g_merge
        assign hit[i] = g_tree[l-1].hit[2*i] | g_tree[l-1].hit[2*i+1];
        assign off[i] = g_tree[l-1].hit[2*i] ? g_tree[l-1].off[2*i] : g_tree[l-1].off[2*i+1];
        assign ch[i]  = g_tree[l-1].hit[2*i] ? g_tree[l-1].ch[2*i] : g_tree[l-1].ch[2*i+1];
      end else if (i < SYMS) begin : g_leaf
        assign hit[i] = s3_take[i];
        assign off[i] = OFF_W'(i);
        assign ch[i]  = s2_cand_ch_r[i];
      end else begin : g_pad
        assign hit[i] = 1'b0;
        assign off[i] = '0;
        assign ch[i]  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_found   <= g_tree[TREE_LV].hit[0];
    o_off     <= g_tree[TREE_LV].off[0];
    o_ch      <= g_tree[TREE_LV].ch[0];
    o_cand    <= s2_cand_r;
    o_cand_ch <= s2_cand_ch_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [SYMS-1:0] take_r;

  always_ff @(posedge i_clk) begin
    take_r <= s3_take;
  end

  a_off_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_found |-> (o_off < OFF_W'(SYMS)) && o_cand[o_off] && take_r[o_off]);

  a_found_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_found == |take_r));

  a_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_found |-> (take_r & ~({SYMS{1'b1}} << o_off)) == '0);

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == ($past(s2_valid_r) && $past(i_rst_n)));
`endif

endmodule

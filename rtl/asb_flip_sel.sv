// =============================================================================
// asb_flip_sel.sv : merge key selection of one bank
// =============================================================================

module asb_flip_sel
  import asb_pkg::*;
  import asb_flip_pkg::*;
(
  input logic   [BANK_W-1:0] i_bank,
  input logic                i_live,
  input logic                i_cv_ok,
  input pkeys_t              i_pend,
  input logic   [ FLIPS-1:0] i_fv,
  input flip_t  [ FLIPS-1:0] i_flip,
  input logic                i_tog_pend,
  input logic   [       1:0] i_tog_room,
  input logic   [       1:0] i_syn_room,

  output logic                         o_push_tog,
  output logic   [1:0]                 o_push,
  output logic   [1:0][     KEY_W-1:0] o_key,
  output logic   [1:0][POOL_LANES-1:0] o_lm,
  output pkeys_t                       o_pend,
  output logic   [1:0]                 o_tog_rsv,
  output logic   [1:0]                 o_syn_rsv,
  output logic                         o_drained
);

  // ---------------------------------------------------------------------------
  // Lowest and highest pending key
  // ---------------------------------------------------------------------------
  // The pending keys are kept as a bitmap indexed by the key value, so the
  // selection is a priority pick over 22 bits and never compares the flips.
  logic [KEY_N-1:0] pend;
  logic [KEY_N-1:0] lo;
  logic [KEY_N-1:0] hi;
  logic [KEY_W-1:0] key1;
  logic [KEY_W-1:0] key2;
  logic             v1;
  logic             v2;
  logic             v3;

  always_comb begin
    pend = '0;
    for (int h = 0; h < HI_N; h++) begin
      pend[h]           = i_pend.col[h];
      pend[KEY_N/2 + h] = i_pend.row[h];
    end
  end

  // one-hot picks by log-depth prefix OR
  always_comb begin
    logic [KEY_N-1:0] below;
    logic [KEY_N-1:0] above;
    below = pend;
    above = pend;
    for (int s = 1; s < KEY_N; s = s * 2) begin
      below = below | (below << s);
      above = above | (above >> s);
    end
    lo = pend & ~(below << 1);
    hi = pend & ~(above >> 1);
  end

  // pairwise pick tree and counts
  always_comb begin
    logic [KEY_N-1:0]            any;
    logic [KEY_N-1:0]            two;
    logic [KEY_N-1:0]            three;
    logic [KEY_N-1:0][KEY_W-1:0] first;
    logic [KEY_N-1:0][KEY_W-1:0] last;
    for (int k = 0; k < KEY_N; k++) begin
      any[k]   = pend[k];
      two[k]   = 1'b0;
      three[k] = 1'b0;
      first[k] = KEY_W'(k);
      last[k]  = KEY_W'(k);
    end
    for (int w = KEY_N / 2; w >= 1; w = w / 2) begin
      for (int i = 0; i < w; i++) begin
        first[i] = any[2*i] ? first[2*i] : first[2*i+1];
        last[i]  = any[2*i+1] ? last[2*i+1] : last[2*i];
        three[i] = three[2*i] || three[2*i+1] || (two[2*i] && any[2*i+1]) || (any[2*i] && two[2*i+1]);
        two[i]   = two[2*i] || two[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    key1 = first[0];
    key2 = last[0];
    v1   = any[0];
    v2   = two[0];
    v3   = three[0];
  end

  // ---------------------------------------------------------------------------
  // Lane masks of the two keys
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < POOL_LANES; l++) begin
      o_lm[0][l] = 1'b0;
      o_lm[1][l] = 1'b0;
      for (int k = 0; k < BCH_T; k++) begin
        logic             hit;
        logic [KEY_W-1:0] key;
        hit = i_fv[l*BCH_T + k] && (i_flip[l*BCH_T + k].bank == i_bank);
        key = {i_flip[l*BCH_T + k].row, i_flip[l*BCH_T + k].hi};
        o_lm[0][l] |= hit && (key == key1);
        o_lm[1][l] |= hit && (key == key2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue space
  // ---------------------------------------------------------------------------
  // A column key takes a toggle and an update entry, a row key an update
  // entry, and the lane's own row-half toggle a toggle entry. A queue takes at
  // most two writes.
  logic       col1;
  logic       col2;
  logic       push1;
  logic       push2;
  logic       room2;
  logic [1:0] t_used;

  // key halves
  always_comb begin
    col1 = |i_pend.col;
    col2 = ~|i_pend.row;
    o_push_tog = i_live && i_tog_pend && i_tog_room[0];
    push1 = i_live && v1 && i_syn_room[0] && (!col1 || (i_cv_ok && (o_push_tog ? i_tog_room[1] : i_tog_room[0])));
    t_used = 2'(o_push_tog) + 2'(push1 && col1);
    room2      = i_live && v1 && (push1 ? i_syn_room[1] : i_syn_room[0])
                 && (!col2 || (i_cv_ok && ((t_used == 2'd0) ? i_tog_room[0]
                                          : ((t_used == 2'd1) && i_tog_room[1]))));
    push2 = v2 && room2;
  end

  // ---------------------------------------------------------------------------
  // Keys left after this turn
  // ---------------------------------------------------------------------------
  logic [KEY_N-1:0] left;

  always_comb begin
    left = pend & ~({KEY_N{push1}} & lo) & ~({KEY_N{push2}} & hi);
    for (int h = 0; h < HI_N; h++) begin
      o_pend.col[h] = left[h];
      o_pend.row[h] = left[KEY_N/2 + h];
    end
  end

  // The bank is drained when the turn takes its last keys, as the counts and
  // the pushes tell, not the bitmap left behind.
  assign o_drained = !v1 || (push1 && (!v2 || (push2 && !v3)));
  assign o_push    = {push2, push1};
  assign o_key     = {key2, key1};
  assign o_tog_rsv = 2'(o_push_tog) + 2'(push1 && col1) + 2'(push2 && col2);
  assign o_syn_rsv = 2'(push1) + 2'(push2);

endmodule

// =============================================================================
// asb_flip_sel.sv : merge key selection of one bank
// =============================================================================

module asb_flip_sel
  import asb_pkg::*;
  import asb_flip_pkg::*;
(
  input  logic [BANK_W-1:0]                i_bank,
  input  logic                             i_live,
  input  logic                             i_cv_ok,
  input  logic [FLIPS-1:0]                 i_pend,
  input  flip_t [FLIPS-1:0]                i_flip,
  input  logic                             i_tog_pend,
  input  logic [1:0]                       i_tog_room,
  input  logic [1:0]                       i_syn_room,

  output logic                             o_push_tog,
  output logic [1:0]                       o_push,
  output logic [1:0][KEY_W-1:0]            o_key,
  output logic [1:0][POOL_LANES-1:0]       o_lm,
  output logic [FLIPS-1:0]                 o_clr,
  output logic [1:0]                       o_tog_rsv,
  output logic [1:0]                       o_syn_rsv,
  output logic                             o_drained
);

  // ---------------------------------------------------------------------------
  // First and last pending flip of the bank, and every flip sharing their keys
  // ---------------------------------------------------------------------------
  keys_t             keys;
  logic [KEY_W-1:0]  key1;
  logic [KEY_W-1:0]  key2;
  logic [FLIPS-1:0]  m1;
  logic [FLIPS-1:0]  m2;
  logic              v1;
  logic              v2;

  assign keys = bank_keys(i_bank, i_pend, i_flip);
  assign key1 = keys.key1;
  assign key2 = keys.key2;
  assign m1   = keys.m1;
  assign m2   = keys.m2;
  assign v1   = keys.v1;
  assign v2   = keys.v2;

  always_comb begin
    for (int l = 0; l < POOL_LANES; l++) begin
      o_lm[0][l] = |m1[l*BCH_T +: BCH_T];
      o_lm[1][l] = |m2[l*BCH_T +: BCH_T];
    end
  end

  // ---------------------------------------------------------------------------
  // Space: a column key takes a toggle and an update entry, a row key an
  // update entry, the lane's own row-half toggle a toggle entry; at most two
  // writes per queue
  // ---------------------------------------------------------------------------
  logic       col1;
  logic       col2;
  logic       push1;
  logic       push2;
  logic       room2;
  logic [1:0] t_used;

  always_comb begin
    col1       = !key1[KEY_W-1];
    col2       = !key2[KEY_W-1];
    o_push_tog = i_live && i_tog_pend && i_tog_room[0];
    push1      = i_live && v1 && i_syn_room[0]
                 && (!col1 || (i_cv_ok && (o_push_tog ? i_tog_room[1] : i_tog_room[0])));
    t_used     = 2'(o_push_tog) + 2'(push1 && col1);
    room2      = i_live && v1 && (push1 ? i_syn_room[1] : i_syn_room[0])
                 && (!col2 || (i_cv_ok && ((t_used == 2'd0) ? i_tog_room[0]
                                          : ((t_used == 2'd1) && i_tog_room[1]))));
    push2      = v2 && room2;
  end

  // Every pending flip of the bank leaves in this cycle. The merge ends a
  // record on the AND of these, which is shallower than a test of the
  // cleared flip vector.
  assign o_drained = !v1 || (push1 && (!v2 || push2) && ((keys.hit & ~m1 & ~m2) == '0));

  assign o_push    = {push2, push1};
  assign o_key     = {key2, key1};
  // The clears skip the compare of the two keys. With one key, m2 equals m1
  // and room2 never holds without push1, so the result is the same.
  assign o_clr     = (push1 ? m1 : '0) | (room2 ? m2 : '0);
  assign o_tog_rsv = 2'(o_push_tog) + 2'(push1 && col1) + 2'(push2 && col2);
  assign o_syn_rsv = 2'(push1) + 2'(push2);

endmodule

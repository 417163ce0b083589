// =============================================================================
// asb_flip_form.sv : toggle and update entries of one bank
// =============================================================================

// one netlist for all 48 banks
(* keep_hierarchy *)
module asb_flip_form
  import asb_pkg::*;
  import asb_flip_pkg::*;
(
  input logic                                 i_valid,
  input logic   [    SLOT_W-1:0]              i_slot,
  input stamp_t                               i_stamp,
  input logic   [      CV_W-1:0]              i_cv,
  input logic   [POOL_LANES-1:0][CW_HI_W-1:0] i_lane_hi,
  input logic   [POOL_LANES-1:0][  SYN_W-1:0] i_p_row,
  input logic   [POOL_LANES-1:0][  SYN_W-1:0] i_p_col,

  // own row-half toggle
  input logic                           i_tog,
  input logic [CW_HI_W-1:0]             i_tog_hi,
  input logic [  BCH_T-1:0]             i_tog_v,
  input logic [  BCH_T-1:0][PAIR_W-1:0] i_tog_pair,

  // merged keys
  input logic [1:0]                 i_push,
  input logic [1:0][     KEY_W-1:0] i_key,
  input logic [1:0][POOL_LANES-1:0] i_lm,

  output logic     [WR_PORTS-1:0] o_tog_wr,
  output tog_ent_t [WR_PORTS-1:0] o_tog_ent,
  output logic     [WR_PORTS-1:0] o_syn_wr,
  output syn_ent_t [WR_PORTS-1:0] o_syn_ent,
  output logic     [         1:0] o_lanes_wr,
  output logic     [         1:0] o_row_wr,
  output logic     [         1:0] o_col_wr
);

  tog_ent_t [2:0] tog_c;
  logic     [2:0] tog_v;
  syn_ent_t [1:0] syn_c;
  logic     [1:0] wide;

  // ---------------------------------------------------------------------------
  // Own row-half toggle as sparse pairs
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [1:0] n;
    tog_c[0]       = '0;
    tog_c[0].slot  = i_slot;
    tog_c[0].hi    = i_tog_hi;
    tog_c[0].stamp = i_stamp;
    n              = '0;
    for (int k = 0; k < BCH_T; k++) begin
      if (i_tog_v[k]) begin
        tog_c[0].payload[int'(n)*PAIR_W +: PAIR_W] = i_tog_pair[k];
        n = n + 1'b1;
      end
    end
    tog_c[0].cnt = n;
    tog_v[0]     = i_valid && i_tog;
  end

  // ---------------------------------------------------------------------------
  // Merged keys
  // ---------------------------------------------------------------------------
  // A column key toggles one row of the older block. Up to two lanes go as
  // sparse pairs, and more as a lane mask over the column vector.
  for (genvar j = 0; j < 2; j++) begin : g_key
    key_form_t kf;
    logic      col;

    assign col     = !i_key[j][KEY_W-1];
    assign kf      = key_form(i_lm[j], col, i_lane_hi, i_p_row, i_p_col);
    assign wide[j] = kf.wide;

    always_comb begin
      tog_c[j+1]       = '0;
      tog_c[j+1].slot  = slot_sub(i_slot, SLOT_W'(1));
      tog_c[j+1].hi    = i_key[j][CW_HI_W-1:0];
      tog_c[j+1].stamp = i_stamp;
      tog_c[j+1].cv    = i_cv;
      if (kf.wide) begin
        tog_c[j+1].lanes   = 1'b1;
        tog_c[j+1].payload = i_lm[j];
      end else begin
        tog_c[j+1].payload[PAIR_W-1:0]        = kf.pair_lo;
        tog_c[j+1].payload[2*PAIR_W-1:PAIR_W] = kf.pair_hi;
        tog_c[j+1].cnt                        = kf.one ? 2'd1 : 2'd2;
      end
      tog_v[j+1] = i_valid && i_push[j] && col;

      syn_c[j].slot  = col ? slot_sub(i_slot, SLOT_W'(1)) : slot_add(i_slot, SLOT_W'(1));
      syn_c[j].hi    = i_key[j][CW_HI_W-1:0];
      syn_c[j].val   = kf.val;
      syn_c[j].stamp = i_stamp;
    end

    assign o_lanes_wr[j] = tog_v[j+1] && wide[j];
    assign o_row_wr[j]   = i_valid && i_push[j] && !col;
    assign o_col_wr[j]   = i_valid && i_push[j] && col;
  end

  // ---------------------------------------------------------------------------
  // Write ports
  // ---------------------------------------------------------------------------
  // Toggles are packed in order, and the second update moves down when the
  // first key waits.
  always_comb begin
    logic [1:0] n;
    o_tog_wr = '0;
    o_tog_ent = {tog_c[1], tog_c[0]};
    n = '0;
    for (int k = 0; k < 3; k++) begin
      if (tog_v[k] && (n < 2'd2)) begin
        o_tog_wr[n[0]] = 1'b1;
        o_tog_ent[n[0]] = tog_c[k];
        n = n + 1'b1;
      end
    end

    o_syn_wr  = '0;
    o_syn_ent = syn_c;
    if (i_valid && i_push[0]) begin
      o_syn_wr[0] = 1'b1;
      o_syn_wr[1] = i_push[1];
    end else if (i_valid && i_push[1]) begin
      o_syn_wr[0]  = 1'b1;
      o_syn_ent[0] = syn_c[1];
    end
  end

endmodule

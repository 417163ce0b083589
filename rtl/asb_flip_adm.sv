// =============================================================================
// asb_flip_adm.sv : landing-time admission of pool records
// =============================================================================

module asb_flip_adm
  import asb_pkg::*;
  import asb_flip_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input epoch_t [NUM_CH-1:0] i_epoch,
  input logic   [NUM_CH-1:0] i_flush,

  // record one cycle after the pool result
  input logic                    i_valid,
  input logic [NUM_CH-1:0][WIN_SLOTS-1:0] i_pend_a,
  input iss_t                    i_iss,
  input logic                    i_ops,
  input logic       [       1:0] i_share,
  input logic       [       4:0] i_dist,
  input slack_t     [   E_MAX:1] i_dl,
  input logic                    i_has_col,
  input logic                    i_has_row,
  input bank_keys_t [ BANKS-1:0] i_keys,
  input logic       [STAT_W-1:0] i_cw,

  // entries leaving the queues and freed column vectors
  input logic [ BANKS-1:0][NUM_CH-1:0] i_tog_pop,
  input logic [ BANKS-1:0][NUM_CH-1:0] i_syn_pop,
  input logic [NUM_CH-1:0]             i_cv_free,
  input logic [NUM_CH-1:0]             i_merged,

  // decision, registered
  output logic                          o_acc,
  output logic                          o_rej,
  output logic [NUM_CH-1:0][STAT_W-1:0] o_late_reject,

  // entries left at an epoch change
  output logic [NUM_CH-1:0][STALE_W-1:0] o_flush_ops,

  // records in the two stages
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0] o_pend,
  output logic [NUM_CH-1:0]                o_busy
);

  // ---------------------------------------------------------------------------
  // Stage A
  // ---------------------------------------------------------------------------
  logic                   a_passed;
  bank_chk_t [ BANKS-1:0] a_chk;
  logic      [   K_W-1:0] a_m_k;
  logic      [   K_W-1:0] a_m_x;
  logic      [   K_W-1:0] a_g_k;
  logic      [   K_W-1:0] a_g_x;
  logic      [   K_W-1:0] a_u_k;
  logic      [   K_W-1:0] a_u_x;
  logic      [NKEY_W-1:0] a_u_n;
  logic      [  TIME_W:0] a_g_m1;
  logic      [  TIME_W:0] a_u_m1;
  logic      [     K_W:0] a_g_c;
  logic      [     K_W:0] a_g_cw;
  logic      [     K_W:0] a_u_c;
  logic      [     K_W:0] a_u_cw;
  logic      [NKEY_W-1:0] a_nt_max;
  logic      [ OPS_W-1:0] a_ops_n;

  asb_flip_adm_a u_a (
    .i_share  (i_share),
    .i_dist   (i_dist),
    .i_dl     (i_dl),
    .i_has_col(i_has_col),
    .i_has_row(i_has_row),
    .i_keys   (i_keys),
    .o_passed (a_passed),
    .o_chk    (a_chk),
    .o_m_k    (a_m_k),
    .o_m_x    (a_m_x),
    .o_g_k    (a_g_k),
    .o_g_x    (a_g_x),
    .o_u_k    (a_u_k),
    .o_u_x    (a_u_x),
    .o_u_n    (a_u_n),
    .o_g_m1   (a_g_m1),
    .o_u_m1   (a_u_m1),
    .o_g_c    (a_g_c),
    .o_g_cw   (a_g_cw),
    .o_u_c    (a_u_c),
    .o_u_cw   (a_u_cw),
    .o_nt_max (a_nt_max),
    .o_ops_n  (a_ops_n)
  );

  // ---------------------------------------------------------------------------
  // Stage D
  // ---------------------------------------------------------------------------
  asb_flip_adm_d #(
    .NUM_CH(NUM_CH)
  ) u_d (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_epoch      (i_epoch),
    .i_flush      (i_flush),
    .i_valid      (i_valid),
    .i_pend_a     (i_pend_a),
    .i_iss        (i_iss),
    .i_ops        (i_ops),
    .i_share      (i_share),
    .i_has_col    (i_has_col),
    .i_has_row    (i_has_row),
    .i_cw         (i_cw),
    .i_passed     (a_passed),
    .i_chk        (a_chk),
    .i_m_k        (a_m_k),
    .i_m_x        (a_m_x),
    .i_g_k        (a_g_k),
    .i_g_x        (a_g_x),
    .i_u_k        (a_u_k),
    .i_u_x        (a_u_x),
    .i_u_n        (a_u_n),
    .i_g_m1       (a_g_m1),
    .i_u_m1       (a_u_m1),
    .i_g_c        (a_g_c),
    .i_g_cw       (a_g_cw),
    .i_u_c        (a_u_c),
    .i_u_cw       (a_u_cw),
    .i_nt_max     (a_nt_max),
    .i_ops_n      (a_ops_n),
    .i_tog_pop    (i_tog_pop),
    .i_syn_pop    (i_syn_pop),
    .i_cv_free    (i_cv_free),
    .i_merged     (i_merged),
    .o_acc        (o_acc),
    .o_rej        (o_rej),
    .o_late_reject(o_late_reject),
    .o_flush_ops  (o_flush_ops),
    .o_pend       (o_pend),
    .o_busy       (o_busy)
  );

endmodule

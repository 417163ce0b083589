// =============================================================================
// asb_sched_prog_miter.sv : decode program against its faulty copy
// =============================================================================

module asb_sched_prog_miter
  import asb_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_en,
  input  logic                               i_evt,
  input  logic [SLOT_W-1:0]                  i_arr_blk,
  input  epoch_t                             i_epoch,
  input  logic [2:0]                         i_nblk,
  input  logic [WIN_SLOTS-1:0][BLK_ROWS-1:0] i_nz,
  input  logic [WIN_SLOTS-1:0]               i_busy,
  input  logic [WIN_SLOTS-1:0]               i_pend,
  input  logic                               i_share_ok,
  input  logic                               i_fwd_valid,
  input  logic [SLOT_W-1:0]                  i_fwd_slot,
  input  logic                               i_grant
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, then free
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = i_rst_n && !init_r;

  // ---------------------------------------------------------------------------
  // Product and fault
  // ---------------------------------------------------------------------------
  logic                                 can        [2];
  logic [SLOT_W-1:0]                    slot       [2];
  role_e                                role       [2];
  logic [POOL_LANES-1:0]                lane_valid [2];
  logic [POOL_LANES-1:0][CW_HI_W-1:0]   lane_hi    [2];
  logic [BLK_ROWS-1:0]                  snap_zero  [2];
  logic                                 abandon    [2];
  logic                                 hist_valid [2];
  logic [9:0]                           hist_slots [2];

  asb_sched_prog u_gold (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_en         (i_en),
    .i_evt        (i_evt),
    .i_arr_blk    (i_arr_blk),
    .i_epoch      (i_epoch),
    .i_nblk       (i_nblk),
    .i_nz         (i_nz),
    .i_busy       (i_busy),
    .i_pend       (i_pend),
    .i_share_ok   (i_share_ok),
    .i_fwd_valid  (i_fwd_valid),
    .i_fwd_slot   (i_fwd_slot),
    .o_can        (can[0]),
    .o_slot       (slot[0]),
    .o_role       (role[0]),
    .o_lane_valid (lane_valid[0]),
    .o_lane_hi    (lane_hi[0]),
    .i_grant      (i_grant),
    .o_snap_zero  (snap_zero[0]),
    .o_abandon    (abandon[0]),
    .o_hist_valid (hist_valid[0]),
    .o_hist_slots (hist_slots[0])
  );

  asb_sched_prog_fault u_fault (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_en         (i_en),
    .i_evt        (i_evt),
    .i_arr_blk    (i_arr_blk),
    .i_epoch      (i_epoch),
    .i_nblk       (i_nblk),
    .i_nz         (i_nz),
    .i_busy       (i_busy),
    .i_pend       (i_pend),
    .i_share_ok   (i_share_ok),
    .i_fwd_valid  (i_fwd_valid),
    .i_fwd_slot   (i_fwd_slot),
    .o_can        (can[1]),
    .o_slot       (slot[1]),
    .o_role       (role[1]),
    .o_lane_valid (lane_valid[1]),
    .o_lane_hi    (lane_hi[1]),
    .i_grant      (i_grant),
    .o_snap_zero  (snap_zero[1]),
    .o_abandon    (abandon[1]),
    .o_hist_valid (hist_valid[1]),
    .o_hist_slots (hist_slots[1])
  );

  // ---------------------------------------------------------------------------
  // Every port equal, for every input
  // ---------------------------------------------------------------------------
  logic same;

  assign same = (can[0] == can[1]) && (slot[0] == slot[1]) && (role[0] == role[1])
                && (lane_valid[0] == lane_valid[1]) && (lane_hi[0] == lane_hi[1])
                && (snap_zero[0] == snap_zero[1]) && (abandon[0] == abandon[1])
                && (hist_valid[0] == hist_valid[1]) && (hist_slots[0] == hist_slots[1]);

  // the state of both copies stays equal, which makes the proof inductive
  logic same_state;

  assign same_state = (u_gold.visit_r == u_fault.visit_r)
                      && (u_gold.role_r == u_fault.role_r) && (u_gold.work_r == u_fault.work_r)
                      && (u_gold.snap_zero_r == u_fault.snap_zero_r) && (u_gold.epoch_r == u_fault.epoch_r)
                      && (u_gold.hist_r == u_fault.hist_r);

  f_same  : assert property (@(posedge i_clk) !rst_n || same);
  f_state : assert property (@(posedge i_clk) !rst_n || same_state);

endmodule

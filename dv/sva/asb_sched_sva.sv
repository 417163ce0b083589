// =============================================================================
// asb_sched_sva.sv : scheduler issue rule, owner and progress checks
// =============================================================================

// -----------------------------------------------------------------------------
// Per channel program
// -----------------------------------------------------------------------------
module asb_sched_prog_sva
  import asb_pkg::*;
#(
  parameter int WAIT_BOUND = 6
) (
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
  input  logic [SLOT_W-1:0]                  o_slot,
  input  role_e                              o_role,
  input  logic                               i_grant,
  input  logic                               active,
  input  logic [3:0]                         visit_r,
  input  epoch_t                             epoch_r
);

  // group start and the issue rule as it must hold at that moment
  logic                 start;
  logic [WIN_SLOTS-1:0] busy_seen;
  logic                 snap_ok;
  logic                 rule_open;

  assign start = i_grant && !active;

  always_comb begin
    busy_seen = i_busy;
    if (i_fwd_valid) busy_seen[i_fwd_slot] = 1'b1;
  end

  always_comb begin
    unique case (o_role)
      ROLE_G1: snap_ok = !i_pend[slot_sub(i_arr_blk, SLOT_W'(ROLE_FROZEN))];
      ROLE_G2: snap_ok = !i_pend[slot_sub(i_arr_blk, SLOT_W'(ROLE_G1))];
      default: snap_ok = 1'b1;
    endcase
  end

  assign rule_open = !busy_seen[o_slot] && !busy_seen[slot_add(o_slot, SLOT_W'(1))]
                     && !busy_seen[slot_sub(o_slot, SLOT_W'(1))] && !i_pend[o_slot] && snap_ok
                     && (o_slot == slot_sub(i_arr_blk, SLOT_W'(o_role)));

  // a decodable nonzero group left in the program
  logic work_left;

  always_comb begin
    work_left = active;
    for (int v = 0; v < PASSES * GROUPS_DEC; v++) begin
      logic [2:0]        r;
      logic [SLOT_W-1:0] gs;
      unique case (v % GROUPS_DEC)
        0:       r = 3'd5;
        1:       r = 3'd3;
        2:       r = 3'd1;
        3:       r = 3'd4;
        default: r = 3'd2;
      endcase
      gs = slot_sub(i_arr_blk, r);
      if ((4'(v) >= visit_r) && (i_nblk >= r + 3'd1) && (|i_nz[gs])) begin
        work_left = 1'b1;
      end
    end
  end

  logic ready;

  assign ready = i_en && !i_evt && (i_epoch == epoch_r) && i_share_ok
                 && (i_busy == '0) && (i_pend == '0) && work_left;

  a_rule     : assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> rule_open);
  a_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    not ((ready && !i_grant) [*WAIT_BOUND]));

endmodule

// -----------------------------------------------------------------------------
// Pool calendar
// -----------------------------------------------------------------------------
module asb_sched_sva
  import asb_pkg::*;
#(
  parameter int NUM_CH   = MAX_CH,
  parameter bit SCHED_EN = 1'b1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  map_e              i_map,
  input  logic [NUM_CH-1:0] can,
  input  logic [NUM_CH-1:0] grant
);

  // own copy of the calendar, started by the reset
  logic [1:0] cal_r;
  ch_t        owner;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cal_r <= '0;
    else          cal_r <= cal_r + 1'b1;
  end

  assign owner = SCHED_EN ? slot_owner(i_map, cal_r) : '0;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(owner) == c) && can[c] |-> grant[c]);
  end

endmodule

bind asb_sched_prog asb_sched_prog_sva u_sva (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_en        (i_en),
  .i_evt       (i_evt),
  .i_arr_blk   (i_arr_blk),
  .i_epoch     (i_epoch),
  .i_nblk      (i_nblk),
  .i_nz        (i_nz),
  .i_busy      (i_busy),
  .i_pend      (i_pend),
  .i_share_ok  (i_share_ok),
  .i_fwd_valid (i_fwd_valid),
  .i_fwd_slot  (i_fwd_slot),
  .o_slot      (o_slot),
  .o_role      (o_role),
  .i_grant     (i_grant),
  .active      (active),
  .visit_r     (visit_r),
  .epoch_r     (epoch_r)
);

bind asb_sched asb_sched_sva #(
  .NUM_CH   (NUM_CH),
  .SCHED_EN (SCHED_EN)
) u_sva (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_map   (i_map),
  .can     (can),
  .grant   (grant)
);

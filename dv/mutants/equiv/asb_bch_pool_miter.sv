// =============================================================================
// asb_bch_pool_miter.sv : one-lane decoder pool against its faulty copy
// =============================================================================

module asb_bch_pool_miter
  import asb_pkg::*;
  import asb_bch_pkg::*;
#(
  parameter int LANES  = 1,
  parameter int NUM_CH = 2
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_valid,
  input  iss_t                            i_iss,
  input  logic [LANES-1:0]                i_lane_valid,
  input  logic [LANES-1:0][CW_HI_W-1:0]   i_lane_hi,
  input  logic [LANES-1:0][SYN_W-1:0]     i_syn,
  input  logic [NUM_CH-1:0][BLK_ROWS-1:0] i_snap_zero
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
  logic                                   valid      [2];
  iss_t                                   iss        [2];
  logic [LANES-1:0]                       lane_valid [2];
  logic [LANES-1:0][CW_HI_W-1:0]          lane_hi    [2];
  logic [LANES-1:0]                       accept     [2];
  logic [LANES-1:0]                       fail       [2];
  logic [LANES-1:0]                       reject     [2];
  logic [LANES-1:0][1:0]                  nerr       [2];
  logic [LANES-1:0][BCH_T-1:0][POS_W-1:0] pos        [2];

  asb_bch_pool #(
    .LANES  (LANES),
    .NUM_CH (NUM_CH)
  ) u_gold (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_valid      (i_valid),
    .i_iss        (i_iss),
    .i_lane_valid (i_lane_valid),
    .i_lane_hi    (i_lane_hi),
    .i_syn        (i_syn),
    .i_snap_zero  (i_snap_zero),
    .o_valid      (valid[0]),
    .o_iss        (iss[0]),
    .o_lane_valid (lane_valid[0]),
    .o_lane_hi    (lane_hi[0]),
    .o_accept     (accept[0]),
    .o_fail       (fail[0]),
    .o_reject     (reject[0]),
    .o_nerr       (nerr[0]),
    .o_pos        (pos[0])
  );

  asb_bch_pool_fault #(
    .LANES  (LANES),
    .NUM_CH (NUM_CH)
  ) u_fault (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_valid      (i_valid),
    .i_iss        (i_iss),
    .i_lane_valid (i_lane_valid),
    .i_lane_hi    (i_lane_hi),
    .i_syn        (i_syn),
    .i_snap_zero  (i_snap_zero),
    .o_valid      (valid[1]),
    .o_iss        (iss[1]),
    .o_lane_valid (lane_valid[1]),
    .o_lane_hi    (lane_hi[1]),
    .o_accept     (accept[1]),
    .o_fail       (fail[1]),
    .o_reject     (reject[1]),
    .o_nerr       (nerr[1]),
    .o_pos        (pos[1])
  );

  // ---------------------------------------------------------------------------
  // Equal ports; the issue and lane fields count only where they are valid
  // ---------------------------------------------------------------------------
  logic same;

  always_comb begin
    same = (valid[0] == valid[1]) && (!valid[0] || (iss[0] == iss[1]))
           && (lane_valid[0] == lane_valid[1]) && (accept[0] == accept[1]) && (fail[0] == fail[1])
           && (reject[0] == reject[1]) && (nerr[0] == nerr[1]) && (pos[0] == pos[1]);
    for (int l = 0; l < LANES; l++) begin
      if (lane_valid[0][l] && (lane_hi[0][l] != lane_hi[1][l])) same = 1'b0;
    end
  end

  // The snapshot of both copies is equal wherever a lane reads it, and the
  // rest of the state is equal wherever it is valid.
  logic same_state;

  always_comb begin
    same_state = (u_gold.valid_r == u_fault.valid_r) && (u_gold.snap_en_r == u_fault.snap_en_r)
                 && (!(u_gold.valid_r[SNAP_STAGE] && u_gold.snap_en_r)
                     || (u_gold.snap_zero_r == u_fault.snap_zero_r));
    for (int s = 1; s <= LANE_STAGES; s++) begin
      if (u_gold.valid_r[s] && (u_gold.iss_r[s] != u_fault.iss_r[s])) same_state = 1'b0;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic same_lane;

    assign same_lane = (u_gold.g_lane[l].u_lane.valid1_r == u_fault.g_lane[l].u_lane.valid1_r)
                       && (u_gold.g_lane[l].u_lane.valid2_r == u_fault.g_lane[l].u_lane.valid2_r)
                       && (u_gold.g_lane[l].u_lane.valid3_r == u_fault.g_lane[l].u_lane.valid3_r)
                       && (u_gold.g_lane[l].u_lane.valid4_r == u_fault.g_lane[l].u_lane.valid4_r)
                       && (!u_gold.g_lane[l].u_lane.valid1_r
                           || (u_gold.g_lane[l].u_lane.st1_r == u_fault.g_lane[l].u_lane.st1_r))
                       && (!u_gold.g_lane[l].u_lane.valid2_r
                           || (u_gold.g_lane[l].u_lane.st2_r == u_fault.g_lane[l].u_lane.st2_r))
                       && (!u_gold.g_lane[l].u_lane.valid3_r
                           || (u_gold.g_lane[l].u_lane.st3_r == u_fault.g_lane[l].u_lane.st3_r))
                       && (!u_gold.g_lane[l].u_lane.valid1_r || u_gold.valid_r[SNAP_STAGE-1])
                       && (!u_gold.g_lane[l].u_lane.valid2_r || u_gold.valid_r[SNAP_STAGE]);

    f_lane : assert property (@(posedge i_clk) !rst_n || same_lane);
  end

  f_same  : assert property (@(posedge i_clk) !rst_n || same);
  f_state : assert property (@(posedge i_clk) !rst_n || same_state);

endmodule

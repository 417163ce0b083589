// =============================================================================
// asb_bch_pool.sv : pool of BCH(1020,990) component decoders
// =============================================================================

module asb_bch_pool
  import asb_pkg::*;
  import asb_bch_pkg::*;
#(
  parameter int LANES  = POOL_LANES,
  parameter int NUM_CH = MAX_CH
) (
  input logic i_clk,
  input logic i_rst_n,

  // issue with its syndromes
  input logic                            i_valid,
  input iss_t                            i_iss,
  input logic [ LANES-1:0]               i_lane_valid,
  input logic [ LANES-1:0][ CW_HI_W-1:0] i_lane_hi,
  input logic [ LANES-1:0][   SYN_W-1:0] i_syn,
  input logic [NUM_CH-1:0][BLK_ROWS-1:0] i_snap_zero,

  // results, LANE_STAGES cycles later
  output logic                                     o_valid,
  output iss_t                                     o_iss,
  output logic [LANES-1:0]                         o_lane_valid,
  output logic [LANES-1:0][CW_HI_W-1:0]            o_lane_hi,
  output logic [LANES-1:0]                         o_accept,
  output logic [LANES-1:0]                         o_fail,
  output logic [LANES-1:0]                         o_reject,
  output logic [LANES-1:0][ NERR_W-1:0]            o_nerr,
  output logic [LANES-1:0][  BCH_T-1:0][POS_W-1:0] o_pos
);

  // ---------------------------------------------------------------------------
  // Issue pipeline
  // ---------------------------------------------------------------------------
  logic [LANE_STAGES:1] valid_r;
  iss_t [LANE_STAGES:1] iss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LANE_STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) iss_r[1] <= i_iss;
    for (int s = 2; s <= LANE_STAGES; s++) begin
      if (valid_r[s-1]) iss_r[s] <= iss_r[s-1];
    end
  end

  assign o_valid = valid_r[LANE_STAGES];
  assign o_iss   = iss_r[LANE_STAGES];

  // ---------------------------------------------------------------------------
  // Snapshot of the crossing group
  // ---------------------------------------------------------------------------
  // Taken one stage ahead of its use. The scheduler holds the zero flags of a
  // channel steady while a G1 or G2 decode of that channel is in the pool.
  ch_t                  snap_ch;
  role_e                snap_role;
  logic                 snap_en_nxt;
  logic                 snap_en_r;
  logic  [BLK_ROWS-1:0] snap_zero_nxt;
  logic  [BLK_ROWS-1:0] snap_zero_r;

  assign snap_ch     = iss_r[SNAP_STAGE-1].ch;
  assign snap_role   = iss_r[SNAP_STAGE-1].role;
  assign snap_en_nxt = (snap_role == ROLE_G1) || (snap_role == ROLE_G2);

  always_comb begin
    snap_zero_nxt = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (snap_ch == ch_t'(c)) snap_zero_nxt = i_snap_zero[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_en_r <= 1'b0;
    end else if (valid_r[SNAP_STAGE-1]) begin
      snap_en_r <= snap_en_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[SNAP_STAGE-1] && snap_en_nxt) snap_zero_r <= snap_zero_nxt;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    asb_bch_lane u_lane (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid && i_lane_valid[l]),
      .i_hi       (i_lane_hi[l]),
      .i_syn      (i_syn[l]),
      .i_snap_en  (snap_en_r),
      .i_snap_zero(snap_zero_r),
      .o_valid    (o_lane_valid[l]),
      .o_hi       (o_lane_hi[l]),
      .o_accept   (o_accept[l]),
      .o_fail     (o_fail[l]),
      .o_reject   (o_reject[l]),
      .o_nerr     (o_nerr[l]),
      .o_pos      (o_pos[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LANE_STAGES));

  a_lane_in_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> (o_lane_valid == '0));

  a_reject_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_reject != '0) |-> (o_iss.role == ROLE_G1) || (o_iss.role == ROLE_G2));

  // the zero flags of a tail decode do not move before they are sampled
  // verilog_format: off
  property p_snap_steady;
    ch_t                 ch;
    logic [BLK_ROWS-1:0] flags;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && ((i_iss.role == ROLE_G1) || (i_iss.role == ROLE_G2)) && (int'(i_iss.ch) < NUM_CH),
     ch = i_iss.ch, flags = i_snap_zero[i_iss.ch])
      |-> ##(SNAP_STAGE - 1) (i_snap_zero[ch] == flags);
  endproperty
  // verilog_format: on

  a_snap_steady :
  assert property (p_snap_steady);

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    a_one_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_accept[l], o_fail[l], o_reject[l]}));

    a_result_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_accept[l] || o_fail[l] || o_reject[l]) |-> o_lane_valid[l]);

    a_nerr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept[l] |-> (o_nerr[l] != 2'd0));

    a_no_pos :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_accept[l] |-> (o_nerr[l] == 2'd0) && (o_pos[l] == '0));

    a_pos_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept[l] |-> (o_pos[l][0] < POS_W'(BCH_N))
                   && ((o_nerr[l] < 2'd2) ? (o_pos[l][1] == '0) : (o_pos[l][1] < POS_W'(BCH_N)))
                   && ((o_nerr[l] < 2'd3) ? (o_pos[l][2] == '0) : (o_pos[l][2] < POS_W'(BCH_N))));

    a_pos_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept[l] |-> ((o_nerr[l] < 2'd2) || (o_pos[l][0] != o_pos[l][1]))
                   && ((o_nerr[l] < 2'd3) || ((o_pos[l][0] != o_pos[l][2])
                                              && (o_pos[l][1] != o_pos[l][2]))));
  end
`endif

endmodule

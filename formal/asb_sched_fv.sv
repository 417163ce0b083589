// =============================================================================
// asb_sched_fv.sv : scheduler proof harness at two channels
// =============================================================================

module asb_sched_fv
  import asb_pkg::*;
(
  input  logic                                  i_clk,
  input  map_e                                  i_map,
  input  logic [1:0]                            i_evt,
  input  logic [1:0][SLOT_W-1:0]                i_arr_blk,
  input  logic [1:0][1:0]                       i_sf_cnt,
  input  epoch_t [1:0]                          i_epoch,
  input  logic [1:0][2:0]                       i_nblk,
  input  logic [1:0][WIN_SLOTS-1:0][3:0]        i_nz_few,
  input  logic [1:0][WIN_SLOTS-1:0]             i_busy,
  input  logic [1:0][WIN_SLOTS-1:0]             i_pend,
  input  logic [1:0]                            i_share_ok
);

  localparam int NUM_CH     = 2;
  localparam int WAIT_BOUND = 6;

  // ---------------------------------------------------------------------------
  // Reset and environment
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;
  map_e map_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    map_r  <= i_map;
  end

  assign rst_n = !init_r;

  // Only rows 0, 1, 48 and 49 carry nonzero flags, so two lanes see two
  // codewords each and a group decode lasts one or two issue cycles.
  logic [1:0][WIN_SLOTS-1:0][BLK_ROWS-1:0] nz;

  always_comb begin
    nz = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < WIN_SLOTS; s++) begin
        nz[c][s][0]  = i_nz_few[c][s][0];
        nz[c][s][1]  = i_nz_few[c][s][1];
        nz[c][s][48] = i_nz_few[c][s][2];
        nz[c][s][49] = i_nz_few[c][s][3];
      end
    end
  end

  always_comb begin
    if (!init_r) assume (i_map == map_r);
    for (int c = 0; c < NUM_CH; c++) assume (i_arr_blk[c] < SLOT_W'(WIN_SLOTS));
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                                    iss_valid;
  iss_t                                    iss;
  logic [POOL_LANES-1:0]                   iss_lane_valid;
  logic [POOL_LANES-1:0][CW_HI_W-1:0]      iss_lane_hi;
  logic [NUM_CH-1:0][BLK_ROWS-1:0]         snap_zero;
  logic [NUM_CH-1:0]                       used;
  logic [NUM_CH-1:0]                       lent;
  logic [NUM_CH-1:0]                       borrowed;
  logic [NUM_CH-1:0]                       abandon;
  logic [NUM_CH-1:0]                       hist_valid;
  logic [NUM_CH-1:0][9:0]                  hist_slots;

  asb_sched #(
    .NUM_CH   (NUM_CH),
    .SCHED_EN (1'b1)
  ) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_map            (i_map),
    .i_evt            (i_evt),
    .i_arr_blk        (i_arr_blk),
    .i_sf_cnt         (i_sf_cnt),
    .i_epoch          (i_epoch),
    .i_nblk           (i_nblk),
    .i_nz             (nz),
    .i_busy           (i_busy),
    .i_pend           (i_pend),
    .i_share_ok       (i_share_ok),
    .o_iss_valid      (iss_valid),
    .o_iss            (iss),
    .o_iss_lane_valid (iss_lane_valid),
    .o_iss_lane_hi    (iss_lane_hi),
    .o_snap_zero      (snap_zero),
    .o_used           (used),
    .o_lent           (lent),
    .o_borrowed       (borrowed),
    .o_abandon        (abandon),
    .o_hist_valid     (hist_valid),
    .o_hist_slots     (hist_slots)
  );

  // ---------------------------------------------------------------------------
  // Observed decisions
  // ---------------------------------------------------------------------------
  logic [1:0] cal_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) cal_r <= '0;
    else        cal_r <= cal_r + 1'b1;
  end

  ch_t               owner;
  logic [1:0]        start;
  logic [1:0]        rule_open;
  logic [1:0]        owner_kept;
  logic [1:0][WIN_SLOTS-1:0] busy_seen;

  assign owner = slot_owner(map_r, cal_r);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_obs
    logic [SLOT_W-1:0] s;
    role_e             role;
    logic              snap_ok;

    assign start[c] = u_dut.grant[c] && !u_dut.g_prog[c].u_prog.active;
    assign s        = u_dut.cand_slot[c];
    assign role     = u_dut.cand_role[c];

    // busy as the rule must see it: the flip path state and the issue on the bus
    always_comb begin
      busy_seen[c] = i_busy[c];
      if (iss_valid && (iss.ch == ch_t'(c))) busy_seen[c][iss.slot] = 1'b1;
    end

    always_comb begin
      unique case (role)
        ROLE_G1: snap_ok = !i_pend[c][slot_sub(i_arr_blk[c], SLOT_W'(ROLE_FROZEN))];
        ROLE_G2: snap_ok = !i_pend[c][slot_sub(i_arr_blk[c], SLOT_W'(ROLE_G1))];
        default: snap_ok = 1'b1;
      endcase
    end

    assign rule_open[c] = !busy_seen[c][s] && !busy_seen[c][slot_add(s, SLOT_W'(1))]
                          && !busy_seen[c][slot_sub(s, SLOT_W'(1))] && !i_pend[c][s] && snap_ok
                          && (s == slot_sub(i_arr_blk[c], SLOT_W'(role)));
    assign owner_kept[c] = !((int'(owner) == c) && u_dut.can[c]) || u_dut.grant[c];
  end

  // ---------------------------------------------------------------------------
  // Progress: a channel whose flip path state is clear and whose program has
  // a decodable nonzero group left is granted within WAIT_BOUND cycles
  // ---------------------------------------------------------------------------
  logic [1:0]       ready;
  logic [1:0][3:0]  wait_r;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_prog
    logic work_left;

    always_comb begin
      work_left = u_dut.g_prog[c].u_prog.active;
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
        gs = slot_sub(i_arr_blk[c], r);
        if ((4'(v) >= u_dut.g_prog[c].u_prog.visit_r) && (i_nblk[c] >= r + 3'd1) && (|nz[c][gs])) begin
          work_left = 1'b1;
        end
      end
    end

    assign ready[c] = rst_n && (ch_weight(map_r, ch_t'(c)) != '0) && !i_evt[c]
                      && (i_epoch[c] == u_dut.g_prog[c].u_prog.epoch_r)
                      && i_share_ok[c] && (i_busy[c] == '0) && (i_pend[c] == '0) && work_left;

    always_ff @(posedge i_clk) begin
      if (!ready[c] || u_dut.grant[c]) wait_r[c] <= '0;
      else if (wait_r[c] != '1)        wait_r[c] <= wait_r[c] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Proof properties, one expression each
  // ---------------------------------------------------------------------------
  f_rule_0     : assert property (@(posedge i_clk) !rst_n || !start[0] || rule_open[0]);
  f_rule_1     : assert property (@(posedge i_clk) !rst_n || !start[1] || rule_open[1]);
  f_owner_0    : assert property (@(posedge i_clk) !rst_n || owner_kept[0]);
  f_owner_1    : assert property (@(posedge i_clk) !rst_n || owner_kept[1]);
  f_progress_0 : assert property (@(posedge i_clk) !rst_n || (wait_r[0] < 4'(WAIT_BOUND)));
  f_progress_1 : assert property (@(posedge i_clk) !rst_n || (wait_r[1] < 4'(WAIT_BOUND)));

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  for (genvar c = 0; c < NUM_CH; c++) begin : g_sva
    a_rule     : assert property (@(posedge i_clk) disable iff (!rst_n) start[c] |-> rule_open[c]);
    a_owner    : assert property (@(posedge i_clk) disable iff (!rst_n)
      (int'(owner) == c) && u_dut.can[c] |-> u_dut.grant[c]);
    a_progress : assert property (@(posedge i_clk) disable iff (!rst_n)
      not ((ready[c] && !u_dut.grant[c]) [*WAIT_BOUND]));
  end
`endif

endmodule

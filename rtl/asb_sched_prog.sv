// =============================================================================
// asb_sched_prog.sv : decode program of one channel
// =============================================================================

module asb_sched_prog
  import asb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_en,

  // channel state
  input logic                                 i_evt,
  input logic   [   SLOT_W-1:0]               i_arr_blk,
  input epoch_t                               i_epoch,
  input logic   [   NBLK_W-1:0]               i_nblk,
  input logic   [WIN_SLOTS-1:0][BLK_ROWS-1:0] i_nz,

  // flip path state
  input logic [WIN_SLOTS-1:0] i_busy,
  input logic [WIN_SLOTS-1:0] i_pend,
  input logic                 i_share_ok,
  input logic                 i_fwd_valid,  // own issue now on the bus
  input logic [   SLOT_W-1:0] i_fwd_slot,

  // candidate issue and grant
  output logic                                o_can,
  output logic  [    SLOT_W-1:0]              o_slot,
  output role_e                               o_role,
  output logic  [POOL_LANES-1:0]              o_lane_valid,
  output logic  [POOL_LANES-1:0][CW_HI_W-1:0] o_lane_hi,
  input  logic                                i_grant,

  output logic [    BLK_ROWS-1:0] o_snap_zero,
  output logic                    o_abandon,
  output logic                    o_hist_valid,
  output logic [HIST_SLOTS_W-1:0] o_hist_slots
);

  // verilog_format: off
  localparam int VISITS  = PASSES * GROUPS_DEC;          // 15
  localparam int VISIT_W = 4;
  localparam int HI_N    = (BLK_ROWS - 1) / POOL_LANES + 1;
  // verilog_format: on

  // group order of a pass: G1, G3, G5, G2, G4
  function automatic role_e visit_role(int v);
    unique case (v % GROUPS_DEC)
      0:       visit_role = ROLE_G1;
      1:       visit_role = ROLE_G3;
      2:       visit_role = ROLE_G5;
      3:       visit_role = ROLE_G2;
      default: visit_role = ROLE_G4;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic   [     VISIT_W-1:0] visit_r;  // next visit; VISITS when finished
  logic                      active;  // group decode in progress
  role_e                     role_r;
  logic   [    BLK_ROWS-1:0] work_r;  // codewords not yet issued
  logic   [    BLK_ROWS-1:0] snap_zero_r;
  epoch_t                    epoch_r;
  logic   [HIST_SLOTS_W-1:0] hist_r;

  logic                      restart;

  assign restart = i_evt || (i_epoch != epoch_r);

  // ---------------------------------------------------------------------------
  // Group roles: slot, decodability, issue rule, work
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int SLOT_N = 1 << SLOT_W;
  localparam int ROLE_N = 1 << $bits(role_e);
  // verilog_format: on

  // Slot and role vectors are widened to every value of their index. Slot 7
  // never occurs. It reads as busy, pending and empty, so it never starts a
  // decode.
  logic [SLOT_N-1:0]               busy_eff;
  logic [SLOT_N-1:0]               pend_pad;
  logic [SLOT_N-1:0][BLK_ROWS-1:0] nz_pad;
  logic [SLOT_N-1:0]               slot_any;
  logic [ROLE_N-1:0]               decodable;
  logic [ROLE_N-1:0]               rule;
  logic [ROLE_N-1:0]               nonempty;
  logic [ROLE_N-1:0]               skip;

  assign pend_pad = {{(SLOT_N - WIN_SLOTS) {1'b1}}, i_pend};
  assign nz_pad   = (SLOT_N * BLK_ROWS)'(i_nz);

  // Each slot is reduced before the role select, so that the block index
  // selects single bits rather than the rows of a slot.
  for (genvar s = 0; s < SLOT_N; s++) begin : g_slot_any
    assign slot_any[s] = |nz_pad[s];
  end

  always_comb begin
    busy_eff = {{(SLOT_N - WIN_SLOTS) {1'b1}}, i_busy};
    if (i_fwd_valid) busy_eff[i_fwd_slot] = 1'b1;
    decodable = '0;
    rule      = '0;
    nonempty  = '0;
    skip      = '1;
    for (int r = 1; r <= GROUPS_DEC; r++) begin
      logic [SLOT_W-1:0] s;
      logic              snap_ok;
      s = slot_sub(i_arr_blk, SLOT_W'(r));
      unique case (r)
        int'(ROLE_G1): snap_ok = !pend_pad[slot_sub(i_arr_blk, SLOT_W'(ROLE_FROZEN))];
        int'(ROLE_G2): snap_ok = !pend_pad[slot_sub(i_arr_blk, SLOT_W'(ROLE_G1))];
        default:       snap_ok = 1'b1;
      endcase
      decodable[r] = (i_nblk >= NBLK_W'(r + 1));
      rule[r] = !busy_eff[s] && !busy_eff[slot_add(s, SLOT_W'(1))] && !busy_eff[slot_sub(s, SLOT_W'(1))] &&
          !pend_pad[s] && snap_ok;
      nonempty[r] = slot_any[s];
      skip[r] = !decodable[r] || (rule[r] && !nonempty[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Program scan: skip undecodable and empty groups, stop at the first group
  // that has work or must wait for the issue rule
  // ---------------------------------------------------------------------------
  // The scan result is kept one-hot, by visit, by role and by slot, so that
  // no encoder, modulo or slot subtraction follows it on the way to the
  // start-slot select.
  logic  [ VISITS-1:0]             hit;
  logic  [ VISITS-1:0]             first;
  logic  [VISIT_W-1:0]             stop;
  logic                            stop_found;
  logic  [ ROLE_N-1:0]             stop_oh;
  role_e                           stop_role;
  logic                            start_ok;
  logic  [ ROLE_N-1:0][SLOT_N-1:0] role_slot;
  logic  [ SLOT_N-1:0]             start_oh;

  always_comb begin
    logic seen;
    seen     = 1'b0;
    stop     = '0;
    stop_oh  = '0;
    start_ok = 1'b0;
    for (int v = 0; v < VISITS; v++) begin
      hit[v]   = (VISIT_W'(v) >= visit_r) && !skip[int'(visit_role(v))];
      first[v] = hit[v] && !seen;
      seen     = seen || hit[v];
      if (first[v]) stop |= VISIT_W'(v);
      stop_oh[int'(visit_role(v))] |= first[v];
      start_ok |= first[v] && rule[int'(visit_role(v))];
    end
    stop_found = seen;

    // nothing found: visit VISITS, whose role is that of visit 0
    if (!stop_found) begin
      stop                         = VISIT_W'(VISITS);
      stop_oh[int'(visit_role(0))] = 1'b1;
    end

    stop_role = role_e'(0);
    for (int r = 0; r < ROLE_N; r++) begin
      if (stop_oh[r]) stop_role = role_e'(r);
    end
  end

  always_comb begin
    role_slot = '0;
    start_oh  = '0;
    for (int r = 1; r <= GROUPS_DEC; r++) begin
      role_slot[r][slot_sub(i_arr_blk, SLOT_W'(r))] = 1'b1;
      start_oh |= role_slot[r] & {SLOT_N{stop_oh[r]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Issue candidate: lane l takes its lowest remaining codeword l + 48 hi
  // ---------------------------------------------------------------------------
  // The lane search is made for every slot and for the work register beside
  // the scan, which splits each codeword set into the lowest codeword of every
  // lane and the rest. Only the start-slot select follows the scan.
  function automatic logic [BLK_ROWS-1:0] lane_rest(logic [BLK_ROWS-1:0] rows);
    logic [POOL_LANES-1:0] seen;
    seen      = '0;
    lane_rest = '0;
    for (int i = 0; i < BLK_ROWS; i++) begin
      lane_rest[i] = rows[i] && seen[i%POOL_LANES];
      seen[i%POOL_LANES] |= rows[i];
    end
  endfunction

  logic [  SLOT_N-1:0][BLK_ROWS-1:0] slot_rest;
  logic [  SLOT_N-1:0][BLK_ROWS-1:0] slot_first;
  logic [BLK_ROWS-1:0]               work_rest;
  logic [BLK_ROWS-1:0]               pick;
  logic [BLK_ROWS-1:0]               left;
  logic [  SLOT_W-1:0]               start_slot;

  for (genvar s = 0; s < SLOT_N; s++) begin : g_slot_split
    assign slot_rest[s]  = lane_rest(nz_pad[s]);
    assign slot_first[s] = nz_pad[s] & ~slot_rest[s];
  end

  assign work_rest = lane_rest(work_r);

  always_comb begin
    pick = '0;
    left = '0;
    for (int t = 0; t < SLOT_N; t++) begin
      pick |= slot_first[t] & {BLK_ROWS{start_oh[t]}};
      left |= slot_rest[t] & {BLK_ROWS{start_oh[t]}};
    end
    if (active) begin
      pick = work_r & ~work_rest;
      left = work_rest;
    end
  end

  // a lane holds at most one picked codeword, so its index is an OR
  always_comb begin
    for (int l = 0; l < POOL_LANES; l++) begin
      o_lane_valid[l] = 1'b0;
      o_lane_hi[l]    = '0;
      for (int h = 0; h < HI_N; h++) begin
        if (l + h * POOL_LANES < BLK_ROWS) begin
          o_lane_valid[l] |= pick[l+h*POOL_LANES];
          o_lane_hi[l] |= CW_HI_W'(h) & {CW_HI_W{pick[l+h*POOL_LANES]}};
        end
      end
    end
  end

  assign start_slot = slot_sub(i_arr_blk, SLOT_W'(stop_role));

  // A decode is in progress while codewords of its group wait in the work
  // register. The flag is reduced from the register rather than kept beside
  // it, because its next value would follow the scan, the select and the lane
  // search in one cycle.
  assign active = (work_r != '0);

  assign o_can = i_en && !restart && i_share_ok && (active || start_ok);
  assign o_role = active ? role_r : stop_role;
  assign o_slot = active ? slot_sub(i_arr_blk, SLOT_W'(role_r)) : start_slot;

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  logic unfinished;

  assign unfinished = active || (visit_r != VISIT_W'(VISITS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r      <= '0;
      role_r       <= ROLE_G1;
      work_r       <= '0;
      snap_zero_r  <= '0;
      epoch_r      <= '0;
      hist_r       <= '0;
      o_abandon    <= 1'b0;
      o_hist_valid <= 1'b0;
      o_hist_slots <= '0;
    end else begin
      epoch_r      <= i_epoch;
      o_abandon    <= i_en && i_evt && unfinished;
      o_hist_valid <= i_en && i_evt;
      if (i_evt) o_hist_slots <= hist_r;

      if (restart) begin
        visit_r <= '0;
        work_r  <= '0;
      end else if (active) begin
        if (i_grant) work_r <= left;
      end else if (i_grant) begin
        visit_r <= stop + 1'b1;
        role_r  <= stop_role;
        work_r  <= left;
        if (stop_role == ROLE_G1) snap_zero_r <= ~nz_pad[slot_sub(i_arr_blk, SLOT_W'(ROLE_FROZEN))];
        if (stop_role == ROLE_G2) snap_zero_r <= ~nz_pad[slot_sub(i_arr_blk, SLOT_W'(ROLE_G1))];
      end else if (i_en) begin
        visit_r <= stop;
      end

      if (i_evt) begin
        hist_r <= '0;
      end else if (i_grant && (hist_r != '1)) begin
        hist_r <= hist_r + 1'b1;
      end
    end
  end

  assign o_snap_zero = snap_zero_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // grant finds work
  a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_can && (|o_lane_valid));

  // start under the issue rule
  a_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant && !active |-> rule[stop_role] && decodable[stop_role]);
`endif

endmodule

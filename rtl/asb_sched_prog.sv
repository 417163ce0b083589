// =============================================================================
// asb_sched_prog.sv : decode program of one channel
// =============================================================================

module asb_sched_prog
  import asb_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_en,

  // channel state
  input  logic                                  i_evt,
  input  logic [SLOT_W-1:0]                     i_arr_blk,
  input  epoch_t                                i_epoch,
  input  logic [2:0]                            i_nblk,
  input  logic [WIN_SLOTS-1:0][BLK_ROWS-1:0]    i_nz,

  // flip path state
  input  logic [WIN_SLOTS-1:0]                  i_busy,
  input  logic [WIN_SLOTS-1:0]                  i_pend,
  input  logic                                  i_share_ok,
  input  logic                                  i_fwd_valid,       // own issue now on the bus
  input  logic [SLOT_W-1:0]                     i_fwd_slot,

  // candidate issue and grant
  output logic                                  o_can,
  output logic [SLOT_W-1:0]                     o_slot,
  output role_e                                 o_role,
  output logic [POOL_LANES-1:0]                 o_lane_valid,
  output logic [POOL_LANES-1:0][CW_HI_W-1:0]    o_lane_hi,
  input  logic                                  i_grant,

  output logic [BLK_ROWS-1:0]                   o_snap_zero,
  output logic                                  o_abandon,
  output logic                                  o_hist_valid,
  output logic [9:0]                            o_hist_slots
);

  localparam int VISITS  = PASSES * GROUPS_DEC;          // 15
  localparam int VISIT_W = 4;
  localparam int HI_N    = (BLK_ROWS - 1) / POOL_LANES + 1;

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
  logic [VISIT_W-1:0]  visit_r;                          // next visit; VISITS when finished
  logic                active_r;                         // group decode in progress
  role_e               role_r;
  logic [BLK_ROWS-1:0] work_r;                           // codewords not yet issued
  logic [BLK_ROWS-1:0] snap_zero_r;
  epoch_t              epoch_r;
  logic [9:0]          hist_r;

  logic restart;

  assign restart = i_evt || (i_epoch != epoch_r);

  // ---------------------------------------------------------------------------
  // Group roles: slot, decodability, issue rule, work
  // ---------------------------------------------------------------------------
  localparam int SLOT_N = 1 << SLOT_W;
  localparam int ROLE_N = 1 << $bits(role_e);

  // Slot and role vectors are widened to every value of their index. Slot 7
  // never occurs; it reads as busy, pending and empty, so it can never start a decode.
  logic [SLOT_N-1:0]               busy_eff;
  logic [SLOT_N-1:0]               pend_pad;
  logic [SLOT_N-1:0][BLK_ROWS-1:0] nz_pad;
  logic [ROLE_N-1:0]               decodable;
  logic [ROLE_N-1:0]               rule;
  logic [ROLE_N-1:0]               nonempty;
  logic [ROLE_N-1:0]               skip;

  assign pend_pad = {{(SLOT_N-WIN_SLOTS){1'b1}}, i_pend};
  assign nz_pad   = (SLOT_N*BLK_ROWS)'(i_nz);

  always_comb begin
    busy_eff = {{(SLOT_N-WIN_SLOTS){1'b1}}, i_busy};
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
      decodable[r] = (i_nblk >= 3'(r + 1));
      rule[r]      = !busy_eff[s] && !busy_eff[slot_add(s, SLOT_W'(1))]
                     && !busy_eff[slot_sub(s, SLOT_W'(1))] && !pend_pad[s] && snap_ok;
      nonempty[r]  = |nz_pad[s];
      skip[r]      = !decodable[r] || (rule[r] && !nonempty[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Program scan: skip undecodable and empty groups, stop at the first group
  // that has work or must wait for the issue rule
  // ---------------------------------------------------------------------------
  logic [VISIT_W-1:0] stop;
  logic               stop_found;
  role_e              stop_role;
  logic               start_ok;

  always_comb begin
    stop       = VISIT_W'(VISITS);
    stop_found = 1'b0;
    for (int v = 0; v < VISITS; v++) begin
      if (!stop_found && (VISIT_W'(v) >= visit_r) && !skip[int'(visit_role(v))]) begin
        stop       = VISIT_W'(v);
        stop_found = 1'b1;
      end
    end
    stop_role = visit_role(int'(stop));
    start_ok  = stop_found && rule[stop_role];
  end

  // ---------------------------------------------------------------------------
  // Issue candidate: lane l takes its lowest remaining codeword l + 48 hi
  // ---------------------------------------------------------------------------
  logic [BLK_ROWS-1:0] src;
  logic [BLK_ROWS-1:0] taken;
  logic [SLOT_W-1:0]   start_slot;

  assign start_slot = slot_sub(i_arr_blk, SLOT_W'(stop_role));

  always_comb begin
    src   = active_r ? work_r : nz_pad[start_slot];
    taken = '0;
    for (int l = 0; l < POOL_LANES; l++) begin
      o_lane_valid[l] = 1'b0;
      o_lane_hi[l]    = '0;
      for (int h = HI_N - 1; h >= 0; h--) begin
        if ((l + h * POOL_LANES < BLK_ROWS) && src[l + h * POOL_LANES]) begin
          o_lane_valid[l] = 1'b1;
          o_lane_hi[l]    = CW_HI_W'(h);
        end
      end
      for (int h = 0; h < HI_N; h++) begin
        if (l + h * POOL_LANES < BLK_ROWS) begin
          taken[l + h * POOL_LANES] = o_lane_valid[l] && (o_lane_hi[l] == CW_HI_W'(h));
        end
      end
    end
  end

  assign o_can  = i_en && !restart && i_share_ok && (active_r || start_ok);
  assign o_role = active_r ? role_r : stop_role;
  assign o_slot = active_r ? slot_sub(i_arr_blk, SLOT_W'(role_r)) : start_slot;

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  logic [BLK_ROWS-1:0] left;
  logic                unfinished;

  assign left       = src & ~taken;
  assign unfinished = active_r || (visit_r != VISIT_W'(VISITS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r      <= '0;
      active_r     <= 1'b0;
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
        visit_r  <= '0;
        active_r <= 1'b0;
        work_r   <= '0;
      end else if (active_r) begin
        if (i_grant) begin
          work_r   <= left;
          active_r <= (left != '0);
        end
      end else if (i_grant) begin
        visit_r  <= stop + 1'b1;
        role_r   <= stop_role;
        work_r   <= left;
        active_r <= (left != '0);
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
  // a grant always finds work
  a_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> o_can && (|o_lane_valid));

  // a decode starts only under the issue rule
  a_rule : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant && !active_r |-> rule[stop_role] && decodable[stop_role]);
`endif

endmodule

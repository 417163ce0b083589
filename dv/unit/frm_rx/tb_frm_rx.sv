// =============================================================================
// tb_frm_rx.sv : line stream generator and output digest around asb_frm_rx
// =============================================================================

// The Python side writes only narrow controls per cycle. The line LLRs are
// expanded here from a seed, and the output bus is reduced to a 64-bit digest,
// because every access to a wide bus through the simulator interface costs
// far more than a clock. Every aligner input is registered here, so the
// aligners evaluate once per clock and not at every write from Python. The
// status is registered as well.
module tb_frm_rx
  import asb_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_tb_single,              // 1: single-channel build

  // stream
  input  logic              i_tb_valid,
  input  logic [63:0]       i_tb_seed,
  input  logic [7:0]        i_tb_offset,
  input  logic              i_ovl0_en,
  input  logic [7:0]        i_ovl0_pos,
  input  logic [191:0]      i_ovl0_bits,
  input  logic              i_ovl1_en,
  input  logic [7:0]        i_ovl1_pos,
  input  logic [191:0]      i_ovl1_bits,

  // configuration
  input  logic [1:0]        i_map,
  input  logic [MAX_CH-1:0] i_rx_rst,
  input  logic [3:0]        i_sync_thr,
  input  logic [3:0]        i_lock_cnt,
  input  logic [3:0]        i_unlock_cnt,

  // {digest, locked, lock, lof, tag, valid}
  output logic [127:0]      o_status
);

  localparam int SYM_W    = BITS_PER_SYM * LLR_W;
  localparam int BUS_W    = SYMS * SYM_W;
  localparam int OVL_SYMS = 24;
  localparam logic [63:0] K_CYCLE = 64'h9E37_79B9_7F4A_7C15;
  localparam logic [63:0] K_SYM   = 64'hD1B5_4A32_D192_ED03;

  function automatic logic [63:0] mix64(logic [63:0] x);
    logic [63:0] z;
    z = x;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LLR_W-1:0] ovl_llr(logic [LLR_W-1:0] raw, logic bit_value);
    logic [LLR_W-1:0] mag;
    mag = {1'b0, raw[3:0]};
    if (mag == '0) mag = LLR_W'(1);
    return bit_value ? (~mag + LLR_W'(1)) : mag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Aligned stream: one seeded cycle per valid cycle, with two overlays
  // ---------------------------------------------------------------------------
  function automatic logic [BUS_W-1:0] gen_cycle(logic [31:0] cycle);
    logic [BUS_W-1:0] gen;
    for (int s = 0; s < SYMS; s++) begin
      logic [63:0] h;
      logic        in0;
      logic        in1;
      logic [7:0]  bits0;
      logic [7:0]  bits1;

      h     = mix64(i_tb_seed + 64'(cycle) * K_CYCLE + 64'(s) * K_SYM);
      in0   = i_ovl0_en && (s >= int'(i_ovl0_pos)) && (s < int'(i_ovl0_pos) + OVL_SYMS);
      in1   = i_ovl1_en && (s >= int'(i_ovl1_pos)) && (s < int'(i_ovl1_pos) + OVL_SYMS);
      bits0 = i_ovl0_bits[BITS_PER_SYM*((s - int'(i_ovl0_pos)) % OVL_SYMS) +: BITS_PER_SYM];
      bits1 = i_ovl1_bits[BITS_PER_SYM*((s - int'(i_ovl1_pos)) % OVL_SYMS) +: BITS_PER_SYM];
      for (int k = 0; k < BITS_PER_SYM; k++) begin
        logic [LLR_W-1:0] raw;
        logic [LLR_W-1:0] llr;
        raw = h[LLR_W*k +: LLR_W];
        if (in1) begin
          llr = ovl_llr(raw, bits1[k]);
        end else if (in0) begin
          llr = ovl_llr(raw, bits0[k]);
        end else begin
          llr = (raw == 5'b10000) ? '0 : raw;
        end
        gen[s*SYM_W + LLR_W*k +: LLR_W] = llr;
      end
    end
    return gen;
  endfunction

  // ---------------------------------------------------------------------------
  // Line: the aligned stream delayed by i_tb_offset symbols
  // ---------------------------------------------------------------------------
  logic [31:0]        cycle_r;
  logic [BUS_W-1:0]   gen_r;
  logic [BUS_W-1:0]   gen_prev_r;
  logic [7:0]         offset_r;
  logic               valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*BUS_W-1:0] pair;
  /* verilator lint_on UNUSEDSIGNAL */
  llr_bus_t           line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r    <= '0;
      gen_r      <= '0;
      gen_prev_r <= '0;
      valid_r    <= 1'b0;
    end else begin
      valid_r <= i_tb_valid;
      if (i_tb_valid) begin
        gen_r      <= gen_cycle(cycle_r);
        gen_prev_r <= gen_r;
        offset_r   <= i_tb_offset;
        cycle_r    <= cycle_r + 32'd1;
      end
    end
  end

  assign pair = {gen_r, gen_prev_r} >> (SYM_W * (SYMS - int'(offset_r)));
  assign line = pair[BUS_W-1:0];

  // ---------------------------------------------------------------------------
  // Devices under test: the four-channel and the single-channel build
  // ---------------------------------------------------------------------------
  // Each build runs on its own gated clock behind one more input register, so
  // the build not selected is never evaluated. i_tb_single changes only after
  // a low i_rst_n has reached rst_n_q.
  logic [1:0]        dut_clk;
  // both reset registers start low, so no build leaves reset from a random state
  /* verilator lint_off PROCASSINIT */
  logic              rst_n_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [1:0]        map_q;
  logic [MAX_CH-1:0] rx_rst_q;
  logic [3:0]        sync_thr_q;
  logic [3:0]        lock_cnt_q;
  logic [3:0]        unlock_cnt_q;

  assign dut_clk[0] = i_clk & ~i_tb_single;
  assign dut_clk[1] = i_clk & i_tb_single;

  // same delay as the line
  always_ff @(posedge i_clk) begin
    rst_n_q      <= i_rst_n;
    map_q        <= i_map;
    rx_rst_q     <= i_rx_rst;
    sync_thr_q   <= i_sync_thr;
    lock_cnt_q   <= i_lock_cnt;
    unlock_cnt_q <= i_unlock_cnt;
  end

  logic [1:0]             dut_valid;
  llr_bus_t [1:0]         dut_llr;
  rx_tag_t [1:0]          dut_tag;
  logic [1:0][MAX_CH-1:0] dut_locked;
  logic [1:0][MAX_CH-1:0] dut_lof;
  logic [1:0][MAX_CH-1:0] dut_lock;

  for (genvar d = 0; d < 2; d++) begin : g_dut
    localparam int NUM_CH = (d == 0) ? MAX_CH : 1;

    /* verilator lint_off PROCASSINIT */
    logic              rst_n_r = 1'b0;
    /* verilator lint_on PROCASSINIT */
    logic              valid_in_r;
    llr_bus_t          llr_in_r;
    logic [1:0]        map_r;
    logic [NUM_CH-1:0] rx_rst_r;
    logic [3:0]        sync_thr_r;
    logic [3:0]        lock_cnt_r;
    logic [3:0]        unlock_cnt_r;

    always_ff @(posedge dut_clk[d]) begin
      rst_n_r      <= rst_n_q;
      valid_in_r   <= valid_r;
      llr_in_r     <= line;
      map_r        <= map_q;
      rx_rst_r     <= rx_rst_q[NUM_CH-1:0];
      sync_thr_r   <= sync_thr_q;
      lock_cnt_r   <= lock_cnt_q;
      unlock_cnt_r <= unlock_cnt_q;
    end

    asb_frm_rx #(
      .NUM_CH (NUM_CH)
    ) u_dut (
      .i_clk        (dut_clk[d]),
      .i_rst_n      (rst_n_r),
      .i_valid      (valid_in_r),
      .i_llr        (llr_in_r),
      .i_map        (map_e'(map_r)),
      .i_rx_rst     (rx_rst_r),
      .i_sync_thr   (sync_thr_r),
      .i_lock_cnt   (lock_cnt_r),
      .i_unlock_cnt (unlock_cnt_r),
      .o_valid      (dut_valid[d]),
      .o_llr        (dut_llr[d]),
      .o_tag        (dut_tag[d]),
      .o_locked     (dut_locked[d][NUM_CH-1:0]),
      .o_lof        (dut_lof[d][NUM_CH-1:0]),
      .o_lock       (dut_lock[d][NUM_CH-1:0])
    );

    if (NUM_CH < MAX_CH) begin : g_pad
      assign dut_locked[d][MAX_CH-1:NUM_CH] = '0;
      assign dut_lof[d][MAX_CH-1:NUM_CH]    = '0;
      assign dut_lock[d][MAX_CH-1:NUM_CH]   = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output digest and status of the selected build, registered
  // ---------------------------------------------------------------------------
  llr_bus_t sel_llr;
  /* verilator lint_off UNUSEDSIGNAL */
  llr_bus_t out_llr_r;                                   // read by the testbench
  /* verilator lint_on UNUSEDSIGNAL */

  assign sel_llr = dut_llr[i_tb_single];

  function automatic logic [63:0] digest(llr_bus_t llr);
    logic [63:0] acc;
    acc = '0;
    for (int s = 0; s < SYMS; s++) begin
      acc = acc ^ mix64({24'(s), llr[s*BITS_PER_SYM +: BITS_PER_SYM]});
    end
    return acc;
  endfunction

  always_ff @(posedge i_clk) begin
    out_llr_r        <= sel_llr;
    o_status         <= '0;
    o_status[0]      <= dut_valid[i_tb_single];
    o_status[20:1]   <= dut_tag[i_tb_single];
    o_status[24:21]  <= dut_lof[i_tb_single];
    o_status[28:25]  <= dut_lock[i_tb_single];
    o_status[32:29]  <= dut_locked[i_tb_single];
    o_status[127:64] <= digest(sel_llr);
  end

endmodule

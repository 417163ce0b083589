// =============================================================================
// asb_csr_fv.sv : register file crossing proof harness, two clocks
// =============================================================================

// The two clocks are free inputs, allowed at most three core edges between
// two APB edges and at most two APB edges between two core edges, which
// every APB period from 1.3 ns to 7.3 ns meets against 2.5 ns. The second
// limit is the running core clock of the simulation checker, so these
// properties, like its bounds, say nothing of a stopped core clock. The
// synchronizers are the model of two or three cycles. The payload is
// narrowed to a mapped and an unmapped address and one data bit, because the
// crossing never looks at it, and every write strobes all bytes.
module asb_csr_fv
  import asb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_pclk,
  input  logic        i_rst_n,
  input  logic        i_presetn,
  input  logic        i_sel,
  input  logic        i_write,
  input  logic        i_unmapped,
  input  logic        i_wbit
);

  localparam int CORE_PER_APB = 3;                       // core edges between APB edges, at most
  localparam int APB_PER_CORE = 2;                       // APB edges between core edges, at most
  localparam int BOOT_EDGES   = 1;                       // edges of each clock before resets may come
  localparam int DONE_BOUND   = 48;                      // APB cycles from access to PREADY
  localparam int HUNG_BOUND   = 34;                      // APB cycles with the crossing closed
  localparam int RESET_BOUND  = 34;                      // APB cycles of an access in core reset

  localparam logic [11:0] SCALE    = 12'h018;
  localparam logic [11:0] UNMAPPED = 12'h300;

  // ---------------------------------------------------------------------------
  // Start-up and clock ratio
  // ---------------------------------------------------------------------------
  logic [2:0] boot_core_r = '0;
  logic [2:0] boot_apb_r  = '0;
  logic       booted;

  assign booted = (boot_core_r == 3'(BOOT_EDGES)) && (boot_apb_r == 3'(BOOT_EDGES));

  always_ff @(posedge i_clk) begin
    if (boot_core_r != 3'(BOOT_EDGES)) boot_core_r <= boot_core_r + 1'b1;
  end

  always_ff @(posedge i_pclk) begin
    if (boot_apb_r != 3'(BOOT_EDGES)) boot_apb_r <= boot_apb_r + 1'b1;
  end

  // each side counts its own edges since it last saw the other side's mark
  logic       core_mark_r = 1'b0;
  logic       apb_mark_r  = 1'b0;
  logic       core_seen_r = 1'b0;
  logic       apb_seen_r  = 1'b0;
  logic [1:0] core_run_r  = '0;
  logic [1:0] apb_run_r   = '0;

  always_ff @(posedge i_clk) begin
    core_mark_r <= !core_mark_r;
    core_seen_r <= apb_mark_r;
    core_run_r  <= (core_seen_r != apb_mark_r) ? 2'd1 : ((core_run_r == '1) ? core_run_r : core_run_r + 1'b1);
  end

  always_ff @(posedge i_pclk) begin
    apb_mark_r <= !apb_mark_r;
    apb_seen_r <= core_mark_r;
    apb_run_r  <= (apb_seen_r != core_mark_r) ? 2'd1 : ((apb_run_r == '1) ? apb_run_r : apb_run_r + 1'b1);
  end

  always_comb begin
    assume (core_run_r <= 2'(CORE_PER_APB));
    assume (apb_run_r <= 2'(APB_PER_CORE));
    if (!booted) assume (i_rst_n && i_presetn);
    // one reset comes at any time, the other at start-up only
`ifdef STEADY
    if (booted) assume (i_rst_n && i_presetn);
`elsif CORE_RESET
    if (booted) assume (i_presetn);
`elsif APB_RESET
    if (booted) assume (i_rst_n);
`endif
  end

  // ---------------------------------------------------------------------------
  // APB master: setup, then access until PREADY
  // ---------------------------------------------------------------------------
  logic        psel_r    = 1'b0;
  logic        penable_r = 1'b0;
  logic        pwrite_r;
  logic [11:0] paddr_r;
  logic [31:0] pwdata_r;
  logic [3:0]  pstrb_r;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      psel_r    <= 1'b0;
      penable_r <= 1'b0;
    end else if (psel_r && !penable_r) begin
      penable_r <= 1'b1;
    end else if (!(psel_r && penable_r && !pready)) begin
      psel_r    <= i_sel;
      penable_r <= 1'b0;
      pwrite_r  <= i_write;
      paddr_r   <= i_unmapped ? UNMAPPED : SCALE;
      pwdata_r  <= {31'd0, i_wbit};
      pstrb_r   <= 4'hF;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit, smallest build
  // ---------------------------------------------------------------------------
  cfg_t        cfg;
  logic        irq;
  stat_t [0:0] stat;

  assign stat = '0;

  asb_csr #(
    .NUM_CH   (1),
    .CHASE_EN (1'b0),
    .SCHED_EN (1'b0),
    .HIST_EN  (1'b0)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_pclk       (i_pclk),
    .i_presetn    (i_presetn),
    .i_psel       (psel_r),
    .i_penable    (penable_r),
    .i_pwrite     (pwrite_r),
    .i_paddr      (paddr_r),
    .i_pwdata     (pwdata_r),
    .i_pstrb      (pstrb_r),
    .i_pprot      (3'd0),
    .o_prdata     (prdata),
    .o_pready     (pready),
    .o_pslverr    (pslverr),
    .o_cfg        (cfg),
    .i_stat       (stat),
    .i_locked     (1'b0),
    .i_hist_valid (1'b0),
    .i_hist_slots (10'd0),
    .i_map_busy   (1'b0),
    .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Requests sent against accesses applied
  // ---------------------------------------------------------------------------
  logic [2:0] applied_r  = '0;
  logic [2:0] req_base_r = '0;
  logic [2:0] acc_base_r = '0;
  logic       sent_r     = 1'b0;
  logic       ok_r       = 1'b0;
  logic [2:0] req_since;
  logic [2:0] acc_since;
  logic       setup;
  logic       access;

  assign setup     = psel_r && !penable_r;
  assign access    = psel_r && penable_r && !pready;
  assign req_since = applied_r - req_base_r;
  assign acc_since = applied_r - acc_base_r;

  always_ff @(posedge i_clk) begin
    if (u_dut.exec) applied_r <= applied_r + 1'b1;
  end

  // the access window opens at the first request of the access
  always_ff @(posedge i_pclk) begin
    if (!i_presetn || setup) begin
      sent_r <= 1'b0;
    end else if (u_dut.u_crossing.u_apb.start) begin
      req_base_r <= applied_r;
      if (!sent_r) acc_base_r <= applied_r;
      sent_r <= 1'b1;
    end
    ok_r <= i_presetn && u_dut.u_crossing.u_apb.done_ok;
  end

  // ---------------------------------------------------------------------------
  // Resets seen since the setup phase
  // ---------------------------------------------------------------------------
  // The APB side toggles a mark at each setup edge. The core side opens a
  // new window at its first edge after a new mark, and records whether the
  // core reset was low (dirty) or high (not held) at any edge of the window.
  logic setup_mark_r     = 1'b0;
  logic core_mark_seen_r = 1'b0;
  logic core_dirty_r     = 1'b1;
  logic core_hi_r        = 1'b1;
  logic apb_dirty_r      = 1'b1;
  logic new_window;
  logic dirty;
  logic held;

  always_ff @(posedge i_pclk) begin
    if (setup) setup_mark_r <= !setup_mark_r;
    apb_dirty_r <= setup ? !i_presetn : (apb_dirty_r || !i_presetn);
  end

  assign new_window = (core_mark_seen_r != setup_mark_r);

  always_ff @(posedge i_clk) begin
    core_mark_seen_r <= setup_mark_r;
    core_dirty_r     <= (new_window ? 1'b0 : core_dirty_r) || !i_rst_n;
    core_hi_r        <= (new_window ? 1'b0 : core_hi_r) || i_rst_n;
  end

  // A core edge in the same step as the setup edge falls in the old window,
  // which makes both checks slightly stronger than the rule.
  assign dirty = apb_dirty_r || (!new_window && core_dirty_r);
  assign held  = new_window || !core_hi_r;

  // ---------------------------------------------------------------------------
  // Waits in APB cycles
  // ---------------------------------------------------------------------------
  logic [5:0] wait_r      = '0;
  logic [5:0] hung_r      = '0;
  logic [5:0] held_wait_r = '0;

  always_ff @(posedge i_pclk) begin
    if (!i_rst_n || !i_presetn || !access) wait_r <= '0;
    else if (wait_r != '1)                 wait_r <= wait_r + 1'b1;

    if (!i_rst_n || !i_presetn || u_dut.u_crossing.u_apb.ready) hung_r <= '0;
    else if (hung_r != '1)                          hung_r <= hung_r + 1'b1;

    if (!access) held_wait_r <= '0;
    else if (held && (held_wait_r != '1)) held_wait_r <= held_wait_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Idle start
  // ---------------------------------------------------------------------------
  // The proofs start from an idle crossing with the link open, the state
  // that start-up and every completed access lead to, rather than from
  // reset. Start-up from unknown flops is left to simulation.
  logic start;

  assign start = (boot_core_r == '0) && (boot_apb_r == '0);

  always_comb begin
    if (start) begin
      assume (!psel_r && !penable_r && !setup_mark_r && !core_mark_seen_r);
      assume ((u_dut.u_crossing.u_apb.state_r == 2'd0) && !u_dut.u_crossing.u_apb.pready_r && (u_dut.u_crossing.u_apb.grace_r == '0));
      assume (!u_dut.u_crossing.u_apb.link_rst_r && u_dut.u_crossing.u_apb.link_up_r);
      assume ((u_dut.u_crossing.u_apb.o_tag == u_dut.u_crossing.u_apb.o_req) && (u_dut.u_crossing.core_ack_r == u_dut.u_crossing.u_apb.o_req));
      assume ((u_dut.u_crossing.cs_r == 1'b0) && !u_dut.u_crossing.link_echo_r && !u_dut.u_crossing.core_busy_r);
      assume (u_dut.u_crossing.u_apb.u_sync.history_r == {3{u_dut.u_crossing.core_ack_r, 2'b00}});
      assume (u_dut.u_crossing.u_sync.history_r == {3{u_dut.u_crossing.u_apb.o_req, 1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Proof properties, one expression each, read at APB edges
  // ---------------------------------------------------------------------------
  f_at_most   : assert property (@(posedge i_clk) !booted || (req_since <= 3'd1));
  f_okay_once : assert property (@(posedge i_pclk) !booted || !(pready && !pslverr)
                                 || (sent_r && (acc_since == 3'd1)));
  f_err_none  : assert property (@(posedge i_pclk) !booted || !(pready && pslverr && !ok_r)
                                 || !sent_r || (acc_since == 3'd0));
  f_err_once  : assert property (@(posedge i_pclk) !booted || !(pready && pslverr && ok_r)
                                 || (acc_since == 3'd1));
`ifdef CORE_RESET
  f_reset_err : assert property (@(posedge i_pclk) !booted || !(pready && held) || (pslverr && !ok_r));
`endif
  f_clean_ok  : assert property (@(posedge i_pclk) !booted || !(pready && !dirty && i_rst_n) || ok_r);
  f_not_hung  : assert property (@(posedge i_pclk) hung_r < 6'(HUNG_BOUND));
`ifdef STEADY
  f_complete  : assert property (@(posedge i_pclk) wait_r < 6'(DONE_BOUND));
`endif
`ifdef CORE_RESET
  f_reset_wait: assert property (@(posedge i_pclk) held_wait_r < 6'(RESET_BOUND));
`endif

endmodule

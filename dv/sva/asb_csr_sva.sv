// =============================================================================
// asb_csr_sva.sv : register crossing outcome, bound and reset checks
// =============================================================================

module asb_csr_sva #(
  parameter int DONE_BOUND   = 48,                       // APB cycles from access to PREADY
  parameter int HUNG_BOUND   = 48,                       // APB cycles with the crossing closed
  parameter int RESET_BOUND  = 34,                       // APB cycles of an access in core reset
  parameter int APB_PER_CORE = 2                         // APB edges per core cycle while it runs
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_pclk,
  input  logic       i_presetn,
  input  logic       i_psel,
  input  logic       i_penable,
  input  logic       o_pready,
  input  logic       o_pslverr,
  input  logic       apb_start,
  input  logic       apb_done_ok,
  input  logic       apb_ready,
  input  logic       exec
);

  // ---------------------------------------------------------------------------
  // Core clock seen from the APB side
  // ---------------------------------------------------------------------------
  // The core side counts its edges and the APB side compares the count at
  // every pclk edge with the one it saw at the last. The core clock counts
  // as running while a change is seen within APB_PER_CORE pclk edges, which
  // holds for every allowed pair of clocks (core period at most twice the
  // pclk period) and for any number of core edges between two pclk edges:
  // the count, not its parity, is compared, and 32 bits wrap only after
  // 2^32 core edges. The completion bounds and the reopening after a reset
  // need core edges, so the checks that rest on them hold only while the
  // clock runs, and a_clean_ok and a_reset_wait only for an access during
  // which it ran throughout. The formal harness assumes the same limit on
  // the clocks.
  logic [31:0] core_edges_r = '0;
  logic [31:0] core_seen_r  = '0;
  logic [1:0]  core_quiet_r = '1;
  logic        core_running;
  logic        core_stalled_r = 1'b1;

  always_ff @(posedge i_clk) begin
    core_edges_r <= core_edges_r + 32'd1;
  end

  always_ff @(posedge i_pclk) begin
    core_seen_r <= core_edges_r;
    if (core_seen_r != core_edges_r) core_quiet_r <= '0;
    else if (core_quiet_r != '1) core_quiet_r <= core_quiet_r + 1'b1;
  end

  assign core_running = (core_quiet_r < 2'(APB_PER_CORE));

  // ---------------------------------------------------------------------------
  // Requests sent against accesses applied
  // ---------------------------------------------------------------------------
  // Neither reset clears these counts, because a request may be applied
  // after the APB side was reset and must still be counted once.
  logic [3:0] applied_r  = '0;
  logic [3:0] req_base_r = '0;
  logic [3:0] acc_base_r = '0;
  logic       sent_r     = 1'b0;
  logic       ok_r       = 1'b0;
  logic [3:0] req_since;
  logic [3:0] acc_since;
  logic       setup;
  logic       access;

  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable && !o_pready;

  always_ff @(posedge i_clk) begin
    if (exec) applied_r <= applied_r + 1'b1;
  end

  // the access window opens at the first request of the access
  always_ff @(posedge i_pclk) begin
    if (!i_presetn || setup) begin
      sent_r <= 1'b0;
    end else if (apb_start) begin
      req_base_r <= applied_r;
      if (!sent_r) acc_base_r <= applied_r;
      sent_r <= 1'b1;
    end
    ok_r <= i_presetn && apb_done_ok;
  end

  assign req_since = applied_r - req_base_r;
  assign acc_since = applied_r - acc_base_r;

  // ---------------------------------------------------------------------------
  // Resets seen since the setup phase
  // ---------------------------------------------------------------------------
  // Free-running counts of the edges at which each reset is low, and of the
  // core edges at which the core reset is high.
  logic [15:0] core_low_r  = '0;
  logic [15:0] core_high_r = '0;
  logic [15:0] apb_low_r   = '0;
  logic [15:0] core_low_base_r;
  logic [15:0] core_high_base_r;
  logic [15:0] apb_low_base_r;
  logic        clean;
  logic        held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) core_low_r <= core_low_r + 1'b1;
    else          core_high_r <= core_high_r + 1'b1;
  end

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) apb_low_r <= apb_low_r + 1'b1;
    if (setup) begin
      core_low_base_r  <= core_low_r;
      core_high_base_r <= core_high_r;
      apb_low_base_r   <= apb_low_r + (i_presetn ? 16'd0 : 16'd1);
    end
  end

  // no reset from the setup phase on, and none held into it
  assign clean = (core_low_r == core_low_base_r) && (apb_low_r == apb_low_base_r) && i_rst_n;

  // the core reset low at every core edge since the setup phase
  assign held = (core_high_r == core_high_base_r) && !i_rst_n;

  logic [5:0] held_wait_r = '0;

  always_ff @(posedge i_pclk) begin
    if (!i_presetn || !access) held_wait_r <= '0;
    else if (held && (held_wait_r != '1)) held_wait_r <= held_wait_r + 1'b1;
  end

  // the core clock stopped at a pclk edge since the setup phase
  always_ff @(posedge i_pclk) begin
    core_stalled_r <= (core_stalled_r && !setup) || !core_running;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_complete   : assert property (@(posedge i_pclk) disable iff (!i_rst_n || !i_presetn || !core_running)
    i_psel && i_penable |-> ##[0:DONE_BOUND] o_pready);
  a_not_hung   : assert property (@(posedge i_pclk) disable iff (!i_rst_n || !i_presetn || !core_running)
    !apb_ready |-> ##[0:HUNG_BOUND] apb_ready);
  a_at_most    : assert property (@(posedge i_clk) req_since <= 4'd1);
  a_okay_once  : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready && !o_pslverr |-> sent_r && (acc_since == 4'd1));
  a_error_none : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready && o_pslverr && !ok_r |-> !sent_r || (acc_since == 4'd0));
  a_error_once : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready && o_pslverr && ok_r |-> (acc_since == 4'd1));
  a_clean_ok   : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready && clean && !core_stalled_r && core_running |-> ok_r);
  a_reset_wait : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    !core_stalled_r && core_running |-> held_wait_r < 6'(RESET_BOUND));
  a_reset_err  : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready && held |-> o_pslverr && !ok_r);

endmodule

bind asb_csr asb_csr_sva u_sva (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_pclk      (i_pclk),
  .i_presetn   (i_presetn),
  .i_psel      (i_psel),
  .i_penable   (i_penable),
  .o_pready    (o_pready),
  .o_pslverr   (o_pslverr),
  .apb_start   (u_crossing.u_apb.start),
  .apb_done_ok (u_crossing.u_apb.done_ok),
  .apb_ready   (u_crossing.u_apb.ready),
  .exec        (exec)
);

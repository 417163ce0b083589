// =============================================================================
// asb_csr_sva.sv : register crossing once-only, bound and reset checks
// =============================================================================

module asb_csr_sva #(
  parameter int DONE_BOUND  = 48,                        // APB cycles from access to PREADY
  parameter int HUNG_BOUND  = 48,                        // APB cycles with the link not open
  parameter int RESET_BOUND = 34                         // APB cycles of an access in core reset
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
  input  logic [1:0] apb_state,
  input  logic       apb_ready,
  input  logic       exec
);

  localparam logic [1:0] ST_DONE = 2'd2;

  // ---------------------------------------------------------------------------
  // Requests taken against accesses applied
  // ---------------------------------------------------------------------------
  // Neither reset clears these counts, because a request may be applied
  // after the APB side was reset and must still be counted once.
  logic [3:0] applied_r = '0;
  logic [3:0] base_r    = '0;
  logic [3:0] since;
  logic       ack_done;

  always_ff @(posedge i_pclk) begin
    if (i_presetn && apb_start) base_r <= applied_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && exec) applied_r <= applied_r + 1'b1;
  end

  assign since    = applied_r - base_r;
  assign ack_done = o_pready && (apb_state == ST_DONE);

  // core reset cycles since the request was taken
  logic [7:0] resets_r   = '0;
  logic [7:0] rst_base_r = '0;
  logic       clean;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resets_r <= resets_r + 1'b1;
  end

  always_ff @(posedge i_pclk) begin
    if (i_presetn && apb_start) rst_base_r <= resets_r;
  end

  assign clean = (resets_r == rst_base_r) && i_rst_n;

  // ---------------------------------------------------------------------------
  // Accesses made in core reset
  // ---------------------------------------------------------------------------
  // The flag holds while the core reset has been seen low at every APB edge
  // of the access, and is kept through the PREADY cycle where it is read.
  logic       held_r      = 1'b0;
  logic [5:0] held_wait_r = '0;

  always_ff @(posedge i_pclk) begin
    if (!i_presetn || !(i_psel && i_penable)) begin
      held_r      <= 1'b1;
      held_wait_r <= '0;
    end else if (!o_pready) begin
      if (i_rst_n) held_r <= 1'b0;
      if (held_r && !i_rst_n && (held_wait_r != '1)) held_wait_r <= held_wait_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_complete   : assert property (@(posedge i_pclk) disable iff (!i_rst_n || !i_presetn)
    i_psel && i_penable |-> ##[0:DONE_BOUND] o_pready);
  a_not_hung   : assert property (@(posedge i_pclk) disable iff (!i_rst_n || !i_presetn)
    !apb_ready |-> ##[0:HUNG_BOUND] apb_ready);
  a_at_most    : assert property (@(posedge i_clk) since <= 4'd1);
  a_exactly    : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    ack_done && (clean || !o_pslverr) |-> (since == 4'd1));
  a_reset_wait : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    held_wait_r < 6'(RESET_BOUND));
  a_reset_err  : assert property (@(posedge i_pclk) disable iff (!i_presetn)
    i_psel && i_penable && o_pready && held_r |-> o_pslverr);

endmodule

bind asb_csr asb_csr_sva u_sva (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_pclk     (i_pclk),
  .i_presetn  (i_presetn),
  .i_psel     (i_psel),
  .i_penable  (i_penable),
  .o_pready   (o_pready),
  .o_pslverr  (o_pslverr),
  .apb_start  (u_apb.start),
  .apb_state  (u_apb.state_r),
  .apb_ready  (u_apb.ready),
  .exec       (exec)
);

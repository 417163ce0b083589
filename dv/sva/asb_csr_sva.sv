// =============================================================================
// asb_csr_sva.sv : register crossing once-only and bound checks
// =============================================================================

module asb_csr_sva #(
  parameter int DONE_BOUND = 48,                         // APB cycles from access to PREADY
  parameter int HUNG_BOUND = 48                          // core cycles with the core not ready
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_pclk,
  input  logic       i_presetn,
  input  logic       i_psel,
  input  logic       i_penable,
  input  logic       o_pready,
  input  logic       apb_start,
  input  logic [2:0] apb_state,
  input  logic       exec,
  input  logic       core_rdy_r
);

  localparam logic [2:0] ST_DONE = 3'd4;

  // ---------------------------------------------------------------------------
  // Requests taken on the APB side against accesses applied in the core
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

  // An access that meets a core reset ends with no effect, so the count of
  // one is checked only for accesses that no core reset cycle overlapped.
  logic [7:0] resets_r    = '0;
  logic [7:0] rst_base_r  = '0;
  logic       clean;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resets_r <= resets_r + 1'b1;
  end

  always_ff @(posedge i_pclk) begin
    if (i_presetn && apb_start) rst_base_r <= resets_r;
  end

  assign clean = (resets_r == rst_base_r) && i_rst_n;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_complete : assert property (@(posedge i_pclk) disable iff (!i_rst_n || !i_presetn)
    i_psel && i_penable |-> ##[0:DONE_BOUND] o_pready);
  a_not_hung : assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_presetn)
    !core_rdy_r |-> ##[0:HUNG_BOUND] core_rdy_r);
  a_at_most  : assert property (@(posedge i_clk) since <= 4'd1);
  a_exactly  : assert property (@(posedge i_pclk) ack_done && clean |-> (since == 4'd1));

endmodule

bind asb_csr asb_csr_sva u_sva (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_pclk     (i_pclk),
  .i_presetn  (i_presetn),
  .i_psel     (i_psel),
  .i_penable  (i_penable),
  .o_pready   (o_pready),
  .apb_start  (u_apb.start),
  .apb_state  (u_apb.state_r),
  .exec       (exec),
  .core_rdy_r (core_rdy_r)
);

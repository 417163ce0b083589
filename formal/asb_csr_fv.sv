// =============================================================================
// asb_csr_fv.sv : register file crossing proof harness, two clocks
// =============================================================================

// Both clocks are derived from the formal base clock through enables, so
// every ratio between 1:2 and 2:1 is covered. Synchronizer flops sample
// ideally, without metastability.
module asb_csr_fv
  import asb_pkg::*;
(
  input  logic        i_base,
  input  logic        i_core_en,
  input  logic        i_apb_en,
  input  logic        i_rst_n,
  input  logic        i_presetn,
  input  logic        i_sel,
  input  logic        i_write,
  input  logic [11:0] i_addr,
  input  logic [31:0] i_wdata,
  input  logic [3:0]  i_strb
);

  localparam int FAIR       = 2;                         // base cycles per clock phase, at most
  localparam int BOOT       = 14;
  localparam int DONE_BOUND = 48;                        // base cycles from access to PREADY
  localparam int HUNG_BOUND = 96;                        // base cycles with the link not open
  localparam int RESET_BOUND = 34;                       // APB cycles of an access during a core reset

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic       clk_r    = 1'b0;
  logic       pclk_r   = 1'b0;
  logic [1:0] core_idle_r = '0;
  logic [1:0] apb_idle_r  = '0;
  logic [3:0] boot_r   = '0;
  logic       booted;

  assign booted = (boot_r == 4'(BOOT));

  always_ff @(posedge i_base) begin
    if (i_core_en) clk_r  <= !clk_r;
    if (i_apb_en)  pclk_r <= !pclk_r;
    core_idle_r <= i_core_en ? '0 : core_idle_r + 1'b1;
    apb_idle_r  <= i_apb_en  ? '0 : apb_idle_r + 1'b1;
    if (boot_r != 4'(BOOT)) boot_r <= boot_r + 1'b1;
  end

  // the link has opened once since start-up
  logic link_open_r = 1'b0;

  always_ff @(posedge i_base) begin
    if (u_dut.u_apb.ready) link_open_r <= 1'b1;
  end

  always_comb begin
    assume (core_idle_r < 2'(FAIR));
    assume (apb_idle_r < 2'(FAIR));
    if (!booted) assume (!i_rst_n && !i_presetn);
    // One reset comes at any time and the other at start-up only. The
    // steady build holds both off and makes no access before the link opens.
`ifndef CORE_RESET
    if (booted) assume (i_rst_n);
`else
    if (booted) assume (i_presetn);
`endif
`ifdef STEADY
    if (booted) assume (i_presetn);
    if (!link_open_r) assume (!i_sel);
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

  always_ff @(posedge pclk_r) begin
    if (!i_presetn) begin
      psel_r    <= 1'b0;
      penable_r <= 1'b0;
    end else if (psel_r && !penable_r) begin
      penable_r <= 1'b1;
    end else if (!(psel_r && penable_r && !pready)) begin
      psel_r    <= i_sel;
      penable_r <= 1'b0;
      pwrite_r  <= i_write;
      paddr_r   <= i_addr;
      pwdata_r  <= i_wdata;
      pstrb_r   <= i_strb;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit, smallest build
  // ---------------------------------------------------------------------------
  cfg_t       cfg;
  logic       irq;
  stat_t [0:0] stat;

  assign stat = '0;

  asb_csr #(
    .NUM_CH   (1),
    .CHASE_EN (1'b0),
    .SCHED_EN (1'b0),
    .HIST_EN  (1'b0)
  ) u_dut (
    .i_clk        (clk_r),
    .i_rst_n      (i_rst_n),
    .i_pclk       (pclk_r),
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
  // Bookkeeping: requests taken by the APB side and accesses applied by the
  // core. A request is applied at most once, and an acknowledged one exactly
  // once.
  // ---------------------------------------------------------------------------
  logic [3:0] applied_r = '0;
  logic [3:0] base_r    = '0;

  always_ff @(posedge pclk_r) begin
    if (i_presetn && u_dut.u_apb.start) begin
      base_r   <= applied_r;
    end
  end

  always_ff @(posedge clk_r) begin
    if (i_rst_n && u_dut.exec) applied_r <= applied_r + 1'b1;
  end

  // applications since the last request taken
  logic [3:0] since;
  logic       ack_done;

  assign since    = applied_r - base_r;
  assign ack_done = pready && (u_dut.u_apb.state_r == 2'd2);

  // ---------------------------------------------------------------------------
  // Bounds in base cycles while both resets stay high
  // ---------------------------------------------------------------------------
  logic [7:0] wait_r = '0;
  logic [7:0] hung_r = '0;
  logic       access;

  assign access = psel_r && penable_r && !pready;

  always_ff @(posedge i_base) begin
    if (!i_rst_n || !i_presetn || !access) wait_r <= '0;
    else if (wait_r != '1)                 wait_r <= wait_r + 1'b1;

    if (!i_rst_n || !i_presetn || u_dut.u_apb.ready) hung_r <= '0;
    else if (hung_r != '1)                          hung_r <= hung_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Accesses made while the core reset is held: APB cycles counted from the
  // first access cycle, and whether the reset was low in every base cycle
  // of the access
  // ---------------------------------------------------------------------------
  logic [5:0] held_wait_r = '0;
  logic       held_r      = 1'b0;
  logic       pclk_rise;

  assign pclk_rise = i_apb_en && !pclk_r;

  // the flag is kept through the PREADY cycle, where the property reads it
  always_ff @(posedge i_base) begin
    if (!booted || !(psel_r && penable_r)) begin
      held_r      <= booted;
      held_wait_r <= '0;
    end else if (access) begin
      if (i_rst_n) held_r <= 1'b0;
      if (pclk_rise && held_r && !i_rst_n && (held_wait_r != '1)) held_wait_r <= held_wait_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Proof properties, one expression each. The link bound is proved in its
  // own task, and the ordering tasks leave it out to keep their search small.
  // ---------------------------------------------------------------------------
`ifdef STEADY
  f_complete  : assert property (@(posedge i_base) wait_r < 8'(DONE_BOUND));
`endif
`ifndef NO_HUNG
  f_not_hung  : assert property (@(posedge i_base) hung_r < 8'(HUNG_BOUND));
`endif
`ifndef HUNG_ONLY
  f_at_most   : assert property (@(posedge i_base) !booted || (since <= 4'd1));
`ifndef CORE_RESET
  f_exactly   : assert property (@(posedge i_base) !booted || !ack_done || (since == 4'd1));
`else
  f_exactly_ok: assert property (@(posedge i_base) !booted || !ack_done || pslverr || (since == 4'd1));
  f_reset_wait: assert property (@(posedge i_base) held_wait_r < 6'(RESET_BOUND));
  f_reset_err : assert property (@(posedge i_base) !(pready && held_r) || pslverr);
`endif
`endif

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  a_complete : assert property (@(posedge pclk_r) disable iff (!i_rst_n || !i_presetn)
    psel_r && penable_r |-> ##[0:DONE_BOUND] pready);
  a_not_hung : assert property (@(posedge clk_r) disable iff (!i_rst_n || !i_presetn)
    !u_dut.u_apb.ready |-> ##[0:HUNG_BOUND] u_dut.u_apb.ready);
  a_at_most  : assert property (@(posedge clk_r) since <= 4'd1);
  a_exactly  : assert property (@(posedge pclk_r) ack_done && !pslverr |-> (since == 4'd1));
  a_reset_err: assert property (@(posedge pclk_r) disable iff (!booted)
    psel_r && penable_r && !i_rst_n ##1 (!i_rst_n throughout (!pready [*0:$] ##1 pready))
    |-> pslverr);
`endif

endmodule

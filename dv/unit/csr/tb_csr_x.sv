// =============================================================================
// tb_csr_x.sv : register crossing started from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_csr_x
  import asb_pkg::*;
#(
  parameter int  NUM_CH   = MAX_CH,
  parameter bit  CHASE_EN = 1'b1,
  parameter bit  SCHED_EN = 1'b1,
  parameter bit  HIST_EN  = 1'b1,
  parameter real CLK_NS   = 2.5,
  parameter real PCLK_NS  = 7.3
);

  localparam int WATCHDOG = 20000;                       // core cycles

  // ---------------------------------------------------------------------------
  // Clocks, resets and stimulus
  // ---------------------------------------------------------------------------
  logic clk     = 1'b0;
  logic pclk    = 1'b0;
  logic rst_n   = 1'b0;
  logic presetn = 1'b0;

  always #(CLK_NS / 2.0) clk = !clk;
  always #(PCLK_NS / 2.0) pclk = !pclk;

  logic        psel    = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite  = 1'b0;
  logic [11:0] paddr   = '0;
  logic [31:0] pwdata  = '0;
  logic [3:0]  pstrb   = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  cfg_t        cfg;
  logic        irq;

  stat_t [NUM_CH-1:0]      stat       = '0;
  logic  [NUM_CH-1:0]      locked     = '0;
  logic  [NUM_CH-1:0]      hist_valid = '0;
  logic  [NUM_CH-1:0][9:0] hist_slots = '0;
  logic                    map_busy   = 1'b0;

  asb_csr #(
    .NUM_CH   (NUM_CH),
    .CHASE_EN (CHASE_EN),
    .SCHED_EN (SCHED_EN),
    .HIST_EN  (HIST_EN)
  ) u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_pclk       (pclk),
    .i_presetn    (presetn),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (3'd0),
    .o_prdata     (prdata),
    .o_pready     (pready),
    .o_pslverr    (pslverr),
    .o_cfg        (cfg),
    .i_stat       (stat),
    .i_locked     (locked),
    .i_hist_valid (hist_valid),
    .i_hist_slots (hist_slots),
    .i_map_busy   (map_busy),
    .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Known values out of reset
  // ---------------------------------------------------------------------------
  // Every output and every control flop of the crossing must be known from
  // the first edge after its domain has left reset.
  logic core_out  = 1'b0;
  logic apb_out   = 1'b0;
  int   errors    = 0;

  always @(posedge clk) begin
    if (core_out && $isunknown({cfg, irq, u_dut.u_crossing.core_ack_r, u_dut.u_crossing.core_busy_r,
                                u_dut.u_crossing.link_echo_r, u_dut.u_crossing.cs_r, u_dut.exec})) begin
      $error("core side unknown at %0t: cfg %h irq %b ack %b link %b%b", $time, cfg, irq,
             u_dut.u_crossing.core_ack_r, u_dut.u_crossing.core_busy_r, u_dut.u_crossing.link_echo_r);
      errors++;
    end
    core_out <= rst_n;
  end

  always @(posedge pclk) begin
    if (apb_out && $isunknown({pready, pslverr, prdata, u_dut.u_crossing.u_apb.o_req, u_dut.u_crossing.u_apb.o_link_rst,
                               u_dut.u_crossing.u_apb.link_up_r,
                               u_dut.u_crossing.u_apb.state_r})) begin
      $error("APB side unknown at %0t: pready %b pslverr %b prdata %h req %b", $time, pready,
             pslverr, prdata, u_dut.u_crossing.u_apb.o_req);
      errors++;
    end
    apb_out <= presetn;
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                        output logic [31:0] rdata, output logic err);
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge pclk);
    penable = 1'b1;
    do @(negedge pclk); while (!pready);
    rdata   = prdata;
    err     = pslverr;
    @(posedge pclk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic expect_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                               input logic [31:0] rdata_exp, input logic err_exp, input string what);
    logic [31:0] rdata;
    logic        err;
    access(write, addr, data, rdata, err);
    if ((rdata !== rdata_exp) || (err !== err_exp)) begin
      $error("%s: read %h error %b, expected %h error %b", what, rdata, err, rdata_exp, err_exp);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    // resets released apart, the core first
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (3) @(posedge pclk);
    @(negedge pclk) presetn = 1'b1;

    expect_access(1'b0, 12'h000, '0, 32'h4153_4246, 1'b0, "ID after reset");
    expect_access(1'b1, 12'h018, 32'h0000_1234, '0, 1'b0, "SCALE write");
    expect_access(1'b0, 12'h018, '0, 32'h0000_1234, 1'b0, "SCALE read");

    // core reset alone: PSLVERR during it, defaults after it
    @(negedge clk) rst_n = 1'b0;
    expect_access(1'b0, 12'h018, '0, '0, 1'b1, "SCALE during core reset");
    @(negedge clk) rst_n = 1'b1;
    expect_access(1'b0, 12'h018, '0, 32'h0000_2020, 1'b0, "SCALE after core reset");

    // APB reset alone: the core keeps its registers
    expect_access(1'b1, 12'h018, 32'h0000_5678, '0, 1'b0, "SCALE write");
    @(negedge pclk) presetn = 1'b0;
    repeat (2) @(posedge pclk);
    @(negedge pclk) presetn = 1'b1;
    expect_access(1'b0, 12'h018, '0, 32'h0000_5678, 1'b0, "SCALE after APB reset");

    if (errors == 0) $display("tb_csr_x: crossing known out of reset, %0d accesses checked", 7);
    else $error("tb_csr_x: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_csr_x: watchdog expired");
    $finish;
  end

endmodule

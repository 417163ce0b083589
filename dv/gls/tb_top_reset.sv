// =============================================================================
// tb_top_reset.sv : control outputs of the top known after reset
// =============================================================================

`timescale 1ns/1ps

module tb_top_reset;

  localparam int RESET_CYCLES = 8;
  localparam int WATCH_CYCLES = 64;

  logic i_clk = 1'b0;
  logic i_pclk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_presetn = 1'b0;

  always #1.25 i_clk  = ~i_clk;
  always #5.0  i_pclk = ~i_pclk;

  // idle inputs
  logic            i_rx_valid  = 1'b0;
  logic [5119:0]   i_rx_sym    = '0;
  logic            i_rx_tready = 1'b1;
  logic            i_tx_tvalid = 1'b0;
  logic [1279:0]   i_tx_tdata  = '0;
  logic [159:0]    i_tx_tkeep  = '0;
  logic            i_tx_tlast  = 1'b0;
  logic [1:0]      i_tx_tdest  = '0;
  logic            i_tx_ready  = 1'b1;
  logic            i_psel      = 1'b0;
  logic            i_penable   = 1'b0;
  logic            i_pwrite    = 1'b0;
  logic [11:0]     i_paddr     = '0;
  logic [31:0]     i_pwdata    = '0;
  logic [3:0]      i_pstrb     = '0;
  logic [2:0]      i_pprot     = '0;

  logic            o_rx_tvalid;
  logic [1279:0]   o_rx_tdata;
  logic [159:0]    o_rx_tkeep;
  logic            o_rx_tlast;
  logic [1:0]      o_rx_tdest;
  logic            o_rx_tuser;
  logic            o_tx_tready;
  logic [15:0]     o_tx_space;
  logic            o_tx_valid;
  logic [5119:0]   o_tx_sym;
  logic [31:0]     o_prdata;
  logic            o_pready;
  logic            o_pslverr;
  logic            o_irq;

  asb_top dut (.*);

  // ---------------------------------------------------------------------------
  // Reset from X, then watch
  // ---------------------------------------------------------------------------
  // Data outputs may stay unknown until valid data reaches them. Every
  // output that qualifies or paces a transfer must be known.
  int unknown = 0;

  task automatic check_controls(input int cycle);
    logic [22:0] controls;
    controls = {o_rx_tvalid, o_tx_tready, o_tx_space, o_tx_valid, o_pready, o_irq};
    if ($isunknown(controls)) begin
      unknown++;
      if (unknown <= 10)
        $display("cycle %0d: unknown control output rx_tvalid=%b tx_tready=%b tx_space=%b tx_valid=%b pready=%b irq=%b",
                 cycle, o_rx_tvalid, o_tx_tready, o_tx_space, o_tx_valid, o_pready, o_irq);
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge i_pclk);
    @(negedge i_clk);
    i_rst_n   = 1'b1;
    i_presetn = 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge i_clk);
      check_controls(cycle);
    end
    if (unknown != 0) $error("%0d cycles with an unknown control output after reset", unknown);
    else $display("all control outputs known for %0d cycles after reset", WATCH_CYCLES);
    $finish;
  end

endmodule

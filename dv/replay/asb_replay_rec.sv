// =============================================================================
// asb_replay_rec.sv : record of the top's ports for the replay
// =============================================================================

module asb_replay_rec
  import asb_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_pclk,
  input  logic                   i_presetn,
  input  logic                   i_rx_valid,
  input  sym_bus_t               i_rx_sym,
  input  logic                   o_rx_tvalid,
  input  logic                   i_rx_tready,
  input  logic [LINE_BITS-1:0]   o_rx_tdata,
  input  logic [LINE_BITS/8-1:0] o_rx_tkeep,
  input  logic                   o_rx_tlast,
  input  logic [CH_W-1:0]        o_rx_tdest,
  input  logic                   o_rx_tuser,
  input  logic                   i_tx_tvalid,
  input  logic                   o_tx_tready,
  input  logic [LINE_BITS-1:0]   i_tx_tdata,
  input  logic [LINE_BITS/8-1:0] i_tx_tkeep,
  input  logic                   i_tx_tlast,
  input  logic [CH_W-1:0]        i_tx_tdest,
  input  logic [MAX_CH-1:0][3:0] o_tx_space,
  input  logic                   o_tx_valid,
  input  logic                   i_tx_ready,
  input  sym_bus_t               o_tx_sym,
  input  logic                   i_psel,
  input  logic                   i_penable,
  input  logic                   i_pwrite,
  input  logic [11:0]            i_paddr,
  input  logic [31:0]            i_pwdata,
  input  logic [3:0]             i_pstrb,
  input  logic [2:0]             i_pprot,
  input  logic [31:0]            o_prdata,
  input  logic                   o_pready,
  input  logic                   o_pslverr,
  input  logic                   o_irq
);

  localparam int PORTS      = 34;
  localparam int WIDE       = $bits(sym_bus_t);
  localparam int PATH_CHARS = 1024;

  int              fd;
  bit              seen;
  longint unsigned events;
  logic [WIDE-1:0] last_r [PORTS];

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  // The path is held in a vector, not a string: a string at module scope
  // steps the simulator down to its slower program.
  initial begin
    logic [8*PATH_CHARS-1:0] path;

    fd     = 0;
    seen   = 1'b0;
    events = 0;
    if ($value$plusargs("asb_replay_record=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "asb_replay_rec: cannot open the record");
    end
    if (fd != 0) begin
      $fwrite(fd, "asb-replay 1\n");
      $fwrite(fd, "port 0 i_clk in %0d clock\n", $bits(i_clk));
      $fwrite(fd, "port 1 i_rst_n in %0d\n", $bits(i_rst_n));
      $fwrite(fd, "port 2 i_pclk in %0d clock\n", $bits(i_pclk));
      $fwrite(fd, "port 3 i_presetn in %0d\n", $bits(i_presetn));
      $fwrite(fd, "port 4 i_rx_valid in %0d\n", $bits(i_rx_valid));
      $fwrite(fd, "port 5 i_rx_sym in %0d\n", $bits(i_rx_sym));
      $fwrite(fd, "port 6 o_rx_tvalid out %0d\n", $bits(o_rx_tvalid));
      $fwrite(fd, "port 7 i_rx_tready in %0d\n", $bits(i_rx_tready));
      $fwrite(fd, "port 8 o_rx_tdata out %0d\n", $bits(o_rx_tdata));
      $fwrite(fd, "port 9 o_rx_tkeep out %0d\n", $bits(o_rx_tkeep));
      $fwrite(fd, "port 10 o_rx_tlast out %0d\n", $bits(o_rx_tlast));
      $fwrite(fd, "port 11 o_rx_tdest out %0d\n", $bits(o_rx_tdest));
      $fwrite(fd, "port 12 o_rx_tuser out %0d\n", $bits(o_rx_tuser));
      $fwrite(fd, "port 13 i_tx_tvalid in %0d\n", $bits(i_tx_tvalid));
      $fwrite(fd, "port 14 o_tx_tready out %0d\n", $bits(o_tx_tready));
      $fwrite(fd, "port 15 i_tx_tdata in %0d\n", $bits(i_tx_tdata));
      $fwrite(fd, "port 16 i_tx_tkeep in %0d\n", $bits(i_tx_tkeep));
      $fwrite(fd, "port 17 i_tx_tlast in %0d\n", $bits(i_tx_tlast));
      $fwrite(fd, "port 18 i_tx_tdest in %0d\n", $bits(i_tx_tdest));
      $fwrite(fd, "port 19 o_tx_space out %0d\n", $bits(o_tx_space));
      $fwrite(fd, "port 20 o_tx_valid out %0d\n", $bits(o_tx_valid));
      $fwrite(fd, "port 21 i_tx_ready in %0d\n", $bits(i_tx_ready));
      $fwrite(fd, "port 22 o_tx_sym out %0d\n", $bits(o_tx_sym));
      $fwrite(fd, "port 23 i_psel in %0d\n", $bits(i_psel));
      $fwrite(fd, "port 24 i_penable in %0d\n", $bits(i_penable));
      $fwrite(fd, "port 25 i_pwrite in %0d\n", $bits(i_pwrite));
      $fwrite(fd, "port 26 i_paddr in %0d\n", $bits(i_paddr));
      $fwrite(fd, "port 27 i_pwdata in %0d\n", $bits(i_pwdata));
      $fwrite(fd, "port 28 i_pstrb in %0d\n", $bits(i_pstrb));
      $fwrite(fd, "port 29 i_pprot in %0d\n", $bits(i_pprot));
      $fwrite(fd, "port 30 o_prdata out %0d\n", $bits(o_prdata));
      $fwrite(fd, "port 31 o_pready out %0d\n", $bits(o_pready));
      $fwrite(fd, "port 32 o_pslverr out %0d\n", $bits(o_pslverr));
      $fwrite(fd, "port 33 o_irq out %0d\n", $bits(o_irq));
      $fwrite(fd, "ports %0d\n", PORTS);
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Every change of either clock is one line, holding the ports that changed
  // since the line before. The values are those the design's registers see
  // at that edge. The simulation time is left out, because $time here also
  // steps the simulator down.
  always @(i_clk or i_pclk) begin
    logic [WIDE-1:0] now [PORTS];

    now[ 0] = WIDE'(i_clk);
    now[ 1] = WIDE'(i_rst_n);
    now[ 2] = WIDE'(i_pclk);
    now[ 3] = WIDE'(i_presetn);
    now[ 4] = WIDE'(i_rx_valid);
    now[ 5] = WIDE'(i_rx_sym);
    now[ 6] = WIDE'(o_rx_tvalid);
    now[ 7] = WIDE'(i_rx_tready);
    now[ 8] = WIDE'(o_rx_tdata);
    now[ 9] = WIDE'(o_rx_tkeep);
    now[10] = WIDE'(o_rx_tlast);
    now[11] = WIDE'(o_rx_tdest);
    now[12] = WIDE'(o_rx_tuser);
    now[13] = WIDE'(i_tx_tvalid);
    now[14] = WIDE'(o_tx_tready);
    now[15] = WIDE'(i_tx_tdata);
    now[16] = WIDE'(i_tx_tkeep);
    now[17] = WIDE'(i_tx_tlast);
    now[18] = WIDE'(i_tx_tdest);
    now[19] = WIDE'(o_tx_space);
    now[20] = WIDE'(o_tx_valid);
    now[21] = WIDE'(i_tx_ready);
    now[22] = WIDE'(o_tx_sym);
    now[23] = WIDE'(i_psel);
    now[24] = WIDE'(i_penable);
    now[25] = WIDE'(i_pwrite);
    now[26] = WIDE'(i_paddr);
    now[27] = WIDE'(i_pwdata);
    now[28] = WIDE'(i_pstrb);
    now[29] = WIDE'(i_pprot);
    now[30] = WIDE'(o_prdata);
    now[31] = WIDE'(o_pready);
    now[32] = WIDE'(o_pslverr);
    now[33] = WIDE'(o_irq);

    if (fd != 0) begin
      $fwrite(fd, "e");
      for (int k = 0; k < PORTS; k++) begin
        if (!seen || now[k] != last_r[k]) begin
          $fwrite(fd, " %0d:%0h", k, now[k]);
          last_r[k] = now[k];
        end
      end
      $fwrite(fd, "\n");
      seen = 1'b1;
      events++;
    end
  end

  // end mark, missing when the run is cut short
  final begin
    if (fd != 0) begin
      $fwrite(fd, "end %0d\n", events);
      $fclose(fd);
    end
  end

endmodule

bind asb_top asb_replay_rec u_replay_rec (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_pclk      (i_pclk),
  .i_presetn   (i_presetn),
  .i_rx_valid  (i_rx_valid),
  .i_rx_sym    (i_rx_sym),
  .o_rx_tvalid (o_rx_tvalid),
  .i_rx_tready (i_rx_tready),
  .o_rx_tdata  (o_rx_tdata),
  .o_rx_tkeep  (o_rx_tkeep),
  .o_rx_tlast  (o_rx_tlast),
  .o_rx_tdest  (o_rx_tdest),
  .o_rx_tuser  (o_rx_tuser),
  .i_tx_tvalid (i_tx_tvalid),
  .o_tx_tready (o_tx_tready),
  .i_tx_tdata  (i_tx_tdata),
  .i_tx_tkeep  (i_tx_tkeep),
  .i_tx_tlast  (i_tx_tlast),
  .i_tx_tdest  (i_tx_tdest),
  .o_tx_space  (o_tx_space),
  .o_tx_valid  (o_tx_valid),
  .i_tx_ready  (i_tx_ready),
  .o_tx_sym    (o_tx_sym),
  .i_psel      (i_psel),
  .i_penable   (i_penable),
  .i_pwrite    (i_pwrite),
  .i_paddr     (i_paddr),
  .i_pwdata    (i_pwdata),
  .i_pstrb     (i_pstrb),
  .i_pprot     (i_pprot),
  .o_prdata    (o_prdata),
  .o_pready    (o_pready),
  .o_pslverr   (o_pslverr),
  .o_irq       (o_irq)
);

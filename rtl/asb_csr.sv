// =============================================================================
// asb_csr.sv : register file, counters and interrupts
// =============================================================================

module asb_csr
  import asb_pkg::*;
#(
  parameter int NUM_CH   = MAX_CH,
  parameter bit CHASE_EN = 1'b1,
  parameter bit SCHED_EN = 1'b1,
  parameter bit HIST_EN  = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_pclk,
  input logic i_presetn,

  // APB4
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  input  logic [APB_PROT_W-1:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  // core side
  output cfg_t                                 o_cfg,
  input  stat_t [NUM_CH-1:0]                   i_stat,
  input  logic  [NUM_CH-1:0]                   i_locked,
  input  logic  [NUM_CH-1:0]                   i_hist_valid,
  input  logic  [NUM_CH-1:0][HIST_SLOTS_W-1:0] i_hist_slots,
  input  logic                                 i_map_busy,
  output logic                                 o_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h4153_4246;
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd0;
  localparam int EVENTS = 8;
  localparam int INT_W = EVENTS * NUM_CH;

  typedef enum logic [7:0] {
    REG_ID         = 8'h00,
    REG_BUILD      = 8'h04,
    REG_MAP        = 8'h08,
    REG_STATUS     = 8'h0C,
    REG_RX_RST     = 8'h10,
    REG_TX_RST     = 8'h14,
    REG_SCALE      = 8'h18,
    REG_SYNC       = 8'h1C,
    REG_INT_STATUS = 8'h20,
    REG_INT_ENABLE = 8'h24,
    REG_SNAPSHOT   = 8'h28,
    REG_MAP_CLR    = 8'h2C,
    REG_VERSION    = 8'h30
  } reg_e;

  localparam logic [3:0] PAGE_GLOBAL = 4'h0;
  localparam logic [3:0] PAGE_CNT = 4'h1;
  localparam logic [3:0] PAGE_HIST = 4'h2;

  localparam logic [31:0] BUILD_VALUE = {10'd0, 6'(POOL_LANES), 5'd0, 3'(NUM_CH), 5'd0, HIST_EN, SCHED_EN, CHASE_EN};
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};

  // ---------------------------------------------------------------------------
  // APB slave and crossing
  // ---------------------------------------------------------------------------
  logic                  exec;
  logic                  cap_write_r;
  logic [APB_ADDR_W-1:0] cap_addr_r;
  logic [APB_DATA_W-1:0] cap_wdata_r;
  logic [APB_STRB_W-1:0] cap_strb_r;
  logic [APB_DATA_W-1:0] rdata;
  logic                  access_err;

  asb_csr_crossing #(
    .APB_ADDR_W(APB_ADDR_W),
    .APB_DATA_W(APB_DATA_W),
    .APB_STRB_W(APB_STRB_W)
  ) u_crossing (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_pclk   (i_pclk),
    .i_presetn(i_presetn),
    .i_psel   (i_psel),
    .i_penable(i_penable),
    .i_pwrite (i_pwrite),
    .i_paddr  (i_paddr),
    .i_pwdata (i_pwdata),
    .i_pstrb  (i_pstrb),
    .o_prdata (o_prdata),
    .o_pready (o_pready),
    .o_pslverr(o_pslverr),
    .o_exec   (exec),
    .o_write  (cap_write_r),
    .o_addr   (cap_addr_r),
    .o_wdata  (cap_wdata_r),
    .o_strb   (cap_strb_r),
    .i_rdata  (rdata),
    .i_err    (access_err)
  );

  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [           3:0] page;
  logic [           7:0] offset;
  logic [           1:0] ch_sel;
  logic [REG_WORD_W-1:0] word;
  logic                  ch_ok;
  logic                  hit_global;
  logic                  hit_cnt;
  logic                  hit_hist;
  logic                  mapped;
  logic [APB_DATA_W-1:0] wmask;

  assign page       = cap_addr_r[11:8];
  assign offset     = cap_addr_r[7:0];
  assign ch_sel     = cap_addr_r[7:6];
  assign word       = cap_addr_r[5:2];
  assign ch_ok      = (32'(ch_sel) < NUM_CH);
  assign hit_global = (page == PAGE_GLOBAL) && (offset <= 8'(REG_VERSION)) && (offset[1:0] == 2'b00);
  assign hit_cnt    = (page == PAGE_CNT) && ch_ok && (cap_addr_r[1:0] == 2'b00);
  assign hit_hist   = HIST_EN && (page == PAGE_HIST) && ch_ok && (cap_addr_r[1:0] == 2'b00);
  assign mapped     = hit_global || hit_cnt || hit_hist;

  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) wmask[8*b +: 8] = {8{cap_strb_r[b]}};
  end

  // upper write bits serve only wide builds
  logic unused_wdata;
  assign unused_wdata = ^{cap_wdata_r, wmask};

  function automatic logic wr_hit(logic [7:0] off, reg_e r, logic hit, logic wr);
    wr_hit = hit && wr && (off == 8'(r));
  endfunction

  logic wr_map;
  logic wr_rx_rst;
  logic wr_tx_rst;
  logic wr_scale;
  logic wr_sync;
  logic wr_int_status;
  logic wr_int_enable;
  logic wr_snapshot;
  logic wr_map_clr;

  assign wr_map = exec && wr_hit(offset, REG_MAP, hit_global, cap_write_r) && cap_strb_r[0];
  assign wr_rx_rst = exec && wr_hit(offset, REG_RX_RST, hit_global, cap_write_r);
  assign wr_tx_rst = exec && wr_hit(offset, REG_TX_RST, hit_global, cap_write_r);
  assign wr_scale = exec && wr_hit(offset, REG_SCALE, hit_global, cap_write_r);
  assign wr_sync = exec && wr_hit(offset, REG_SYNC, hit_global, cap_write_r);
  assign wr_int_status = exec && wr_hit(offset, REG_INT_STATUS, hit_global, cap_write_r);
  assign wr_int_enable = exec && wr_hit(offset, REG_INT_ENABLE, hit_global, cap_write_r);
  assign wr_snapshot = exec && wr_hit(offset, REG_SNAPSHOT, hit_global, cap_write_r) && cap_strb_r[0] && cap_wdata_r[0];
  assign wr_map_clr = exec && wr_hit(offset, REG_MAP_CLR, hit_global, cap_write_r) && cap_strb_r[0] && cap_wdata_r[0];

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  logic [          1:0] map_r;
  logic                 refused_r;
  logic [   NUM_CH-1:0] rx_rst_r;
  logic [   NUM_CH-1:0] tx_rst_r;
  logic [         15:0] scale_r;
  logic [FRM_CFG_W-1:0] thr_r;
  logic [FRM_CFG_W-1:0] lock_r;
  logic [FRM_CFG_W-1:0] unlock_r;
  logic                 map_ok;

  // a map change needs every channel in both soft resets, no closing beat
  // waiting and an idle flip path, judged on the state of this cycle
  assign map_ok = (&rx_rst_r) && (&tx_rst_r) && !i_map_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r     <= 2'd0;
      refused_r <= 1'b0;
      rx_rst_r  <= '0;
      tx_rst_r  <= '0;
      scale_r   <= 16'h2020;
      thr_r     <= 4'd4;
      lock_r    <= 4'd2;
      unlock_r  <= 4'd3;
    end else begin
      if (wr_map) begin
        if (map_ok) map_r <= SCHED_EN ? cap_wdata_r[1:0] : 2'd0;
        else refused_r <= 1'b1;
      end else if (wr_map_clr) begin
        refused_r <= 1'b0;
      end
      if (wr_rx_rst) rx_rst_r <= (rx_rst_r & ~wmask[NUM_CH-1:0]) | (cap_wdata_r[NUM_CH-1:0] & wmask[NUM_CH-1:0]);
      if (wr_tx_rst) tx_rst_r <= (tx_rst_r & ~wmask[NUM_CH-1:0]) | (cap_wdata_r[NUM_CH-1:0] & wmask[NUM_CH-1:0]);
      if (wr_scale) scale_r <= (scale_r & ~wmask[15:0]) | (cap_wdata_r[15:0] & wmask[15:0]);
      if (wr_sync) begin
        if (cap_strb_r[0]) thr_r <= cap_wdata_r[3:0];
        if (cap_strb_r[1]) lock_r <= cap_wdata_r[11:8];
        if (cap_strb_r[2]) unlock_r <= cap_wdata_r[19:16];
      end
    end
  end

  always_comb begin
    o_cfg            = '0;
    o_cfg.map        = map_e'(map_r);
    o_cfg.rx_rst     = MAX_CH'(rx_rst_r);
    o_cfg.tx_rst     = MAX_CH'(tx_rst_r);
    o_cfg.scale_x    = scale_r[7:0];
    o_cfg.scale_y    = scale_r[15:8];
    o_cfg.sync_thr   = thr_r;
    o_cfg.lock_cnt   = lock_r;
    o_cfg.unlock_cnt = unlock_r;
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [INT_W-1:0] int_status_r;
  logic [INT_W-1:0] int_enable_r;
  logic [INT_W-1:0] int_event;
  logic [INT_W-1:0] int_clear;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      int_event[EVENTS*c +: EVENTS] = {
        i_stat[c].stale != '0,
        i_stat[c].tx_underrun,
        i_stat[c].egr_drop,
        i_stat[c].late_reject != '0,
        i_stat[c].abandon,
        i_stat[c].uncorr_blk,
        i_stat[c].lock,
        i_stat[c].lof
      };
    end
  end

  assign int_clear = wr_int_status ? (cap_wdata_r[INT_W-1:0] & wmask[INT_W-1:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      int_enable_r <= '0;
      o_irq        <= 1'b0;
    end else begin
      // an event in the cycle of its clear keeps the bit set
      int_status_r <= (int_status_r & ~int_clear) | int_event;
      if (wr_int_enable) begin
        int_enable_r <= (int_enable_r & ~wmask[INT_W-1:0]) | (cap_wdata_r[INT_W-1:0] & wmask[INT_W-1:0]);
      end
      o_irq <= |(int_status_r & int_enable_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and histograms
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][APB_DATA_W-1:0] cnt_rdata;
  logic [NUM_CH-1:0][APB_DATA_W-1:0] hist_rdata;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    asb_csr_cnt u_cnt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_stat (i_stat[c]),
      .i_snap (wr_snapshot),
      .i_raddr(word),
      .o_rdata(cnt_rdata[c])
    );

    if (HIST_EN) begin : g_hist
      asb_csr_hist u_hist (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_hist_valid[c]),
        .i_slots(i_hist_slots[c]),
        .i_snap (wr_snapshot),
        .i_raddr(word),
        .o_rdata(hist_rdata[c])
      );
    end else begin : g_no_hist
      logic unused_hist;
      assign unused_hist   = ^{i_hist_valid[c], i_hist_slots[c]};
      assign hist_rdata[c] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and error
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] global_rdata;

  always_comb begin
    global_rdata = '0;
    unique case (reg_e'(offset))
      REG_ID:         global_rdata = ID_VALUE;
      REG_BUILD:      global_rdata = BUILD_VALUE;
      REG_MAP:        global_rdata = 32'(map_r);
      REG_STATUS:     global_rdata = {22'd0, !i_map_busy, refused_r, 4'd0, 4'(i_locked)};
      REG_RX_RST:     global_rdata = 32'(rx_rst_r);
      REG_TX_RST:     global_rdata = 32'(tx_rst_r);
      REG_SCALE:      global_rdata = 32'(scale_r);
      REG_SYNC:       global_rdata = {12'd0, unlock_r, 4'd0, lock_r, 4'd0, thr_r};
      REG_INT_STATUS: global_rdata = 32'(int_status_r);
      REG_INT_ENABLE: global_rdata = 32'(int_enable_r);
      REG_VERSION:    global_rdata = VERSION_VALUE;
      default:        global_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = '0;
    if (hit_global) begin
      rdata = global_rdata;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ch_sel == 2'(c)) rdata = hit_cnt ? cnt_rdata[c] : (hit_hist ? hist_rdata[c] : '0);
      end
    end
  end

  assign access_err = !mapped || (wr_map && !map_ok);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  if (!SCHED_EN) begin : g_single_map
    property p_single_map;
      @(posedge i_clk) disable iff (!i_rst_n) map_r == 2'd0;
    endproperty
    a_single_map: assert property (p_single_map);
  end
`endif
  // verilog_format: on

endmodule

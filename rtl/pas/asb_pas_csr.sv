// =============================================================================
// asb_pas_csr.sv : Assabet-PAS registers, counters and interrupts
// =============================================================================

module asb_pas_csr
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N)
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

  // paths
  output pas_cfg_t                       o_tx_cfg,
  output pas_cfg_t                       o_rx_cfg,
  input  pas_tx_evt_t                    i_tx_evt,
  input  logic                           i_tx_cleared,
  input  pas_rx_in_evt_t                 i_rx_evt,
  input  logic                           i_rx_cleared,
  input  logic           [BLK_CNT_W-1:0] i_rx_invalid_count,
  input  logic           [BLK_CNT_W-1:0] i_rx_range_count,
  output logic                           o_irq
);

  localparam int LANES = GROUP_BITS / N;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h4153_4250;
  localparam logic [15:0] VERSION_MAJOR = 16'd0;
  localparam logic [15:0] VERSION_MINOR = 16'd1;
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};
  localparam logic [31:0] BUILD_VALUE = {4'd0, 12'(FIFO_DEPTH), 8'(LANES), 8'(N)};

  typedef enum logic [7:0] {
    REG_ID         = 8'h00,
    REG_VERSION    = 8'h04,
    REG_BUILD      = 8'h08,
    REG_STATUS     = 8'h0C,
    REG_INT_RAW    = 8'h10,
    REG_INT_ENABLE = 8'h14,
    REG_INT_STATUS = 8'h18,
    REG_SNAPSHOT   = 8'h1C,
    REG_TX_CTRL    = 8'h20,
    REG_TX_CFG     = 8'h24,
    REG_TX_K       = 8'h28,
    REG_RX_CTRL    = 8'h30,
    REG_RX_CFG     = 8'h34,
    REG_RX_K       = 8'h38
  } reg_e;

  typedef enum logic [3:0] {
    CNT_TX_FRAMES  = 4'd0,
    CNT_TX_GROUPS  = 4'd1,
    CNT_TX_LEN_ERR = 4'd2,
    CNT_RX_FRAMES  = 4'd4,
    CNT_RX_GROUPS  = 4'd5,
    CNT_RX_LEN_ERR = 4'd6,
    CNT_RX_INVALID = 4'd7,
    CNT_RX_RANGE   = 4'd8,
    CNT_RX_FLAGGED = 4'd9
  } counter_e;

  localparam logic [3:0] PAGE_GLOBAL = 4'h0;
  localparam logic [3:0] PAGE_CNT = 4'h1;
  localparam int COUNTERS = 10;

  // interrupt event bits
  localparam int INT_TX_LEN_ERR = 0;
  localparam int INT_TX_RESET_DONE = 1;
  localparam int INT_RX_LEN_ERR = 8;
  localparam int INT_RX_RESET_DONE = 9;
  localparam int INT_RX_INVALID = 10;
  localparam int INT_RX_RANGE = 11;
  localparam int INT_RX_FLAGGED = 12;
  localparam int INT_W = 13;
  localparam logic [INT_W-1:0] INT_MASK = 13'h1F03;  // defined event bits

  // CFG fields
  localparam int CFG_BYPASS = 0;
  localparam int CFG_WEIGHT_LSB = 8;
  localparam int CFG_FRAME_LSB = 16;
  localparam logic [W_W-1:0] WEIGHT_RESET = W_W'(N / 4);
  localparam logic [W_W-1:0] WEIGHT_MAX = W_W'(N / 2);
  localparam logic [FRAME_W-1:0] FRAME_RESET = FRAME_W'(1);
  localparam k_table_t K_TABLE = k_table(N);

  // ---------------------------------------------------------------------------
  // APB slave and crossing
  // ---------------------------------------------------------------------------
  logic                  exec;
  logic                  access_write;
  logic [APB_ADDR_W-1:0] access_addr;
  logic [APB_DATA_W-1:0] access_wdata;
  logic [APB_STRB_W-1:0] access_strb;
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
    .o_write  (access_write),
    .o_addr   (access_addr),
    .o_wdata  (access_wdata),
    .o_strb   (access_strb),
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
  logic [           3:0] counter_index;
  logic                  aligned;
  logic                  hit_global;
  logic                  hit_counter;
  logic                  mapped;
  logic [APB_DATA_W-1:0] wmask;

  assign page          = access_addr[11:8];
  assign offset        = access_addr[7:0];
  assign counter_index = access_addr[5:2];
  assign aligned       = (access_addr[1:0] == 2'b00);

  always_comb begin
    hit_global = 1'b0;
    if ((page == PAGE_GLOBAL) && aligned) begin
      unique case (reg_e'(offset))
        REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_INT_RAW, REG_INT_ENABLE, REG_INT_STATUS, REG_SNAPSHOT,
        REG_TX_CTRL, REG_TX_CFG, REG_TX_K, REG_RX_CTRL, REG_RX_CFG, REG_RX_K:
        hit_global = 1'b1;
        default: hit_global = 1'b0;
      endcase
    end
  end

  always_comb begin
    hit_counter = 1'b0;
    if ((page == PAGE_CNT) && aligned && (offset[7:6] == 2'b00)) begin
      unique case (counter_e'(counter_index))
        CNT_TX_FRAMES, CNT_TX_GROUPS, CNT_TX_LEN_ERR, CNT_RX_FRAMES, CNT_RX_GROUPS, CNT_RX_LEN_ERR, CNT_RX_INVALID,
        CNT_RX_RANGE, CNT_RX_FLAGGED:
        hit_counter = 1'b1;
        default: hit_counter = 1'b0;
      endcase
    end
  end

  assign mapped = hit_global || hit_counter;

  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) wmask[8*b+:8] = {8{access_strb[b]}};
  end

  function automatic logic write_hit(logic [7:0] off, reg_e r, logic hit, logic wr);
    write_hit = hit && wr && (off == 8'(r));
  endfunction

  logic wr_int_raw;
  logic wr_int_enable;
  logic wr_snapshot;
  logic wr_tx_ctrl;
  logic wr_tx_cfg;
  logic wr_rx_ctrl;
  logic wr_rx_cfg;

  assign wr_int_raw = exec && write_hit(offset, REG_INT_RAW, hit_global, access_write);
  assign wr_int_enable = exec && write_hit(offset, REG_INT_ENABLE, hit_global, access_write);
  assign wr_snapshot = exec && write_hit(
      offset, REG_SNAPSHOT, hit_global, access_write
  ) && access_strb[0] && access_wdata[0];
  assign wr_tx_ctrl = exec && write_hit(offset, REG_TX_CTRL, hit_global, access_write);
  assign wr_tx_cfg = exec && write_hit(offset, REG_TX_CFG, hit_global, access_write);
  assign wr_rx_ctrl = exec && write_hit(offset, REG_RX_CTRL, hit_global, access_write);
  assign wr_rx_cfg = exec && write_hit(offset, REG_RX_CFG, hit_global, access_write);

  // ---------------------------------------------------------------------------
  // Path control and configuration
  // ---------------------------------------------------------------------------
  // A CFG write is judged on the value the register would take after its
  // byte strobes, and a bad weight or frame length leaves it unchanged.
  typedef struct packed {
    logic               bypass;
    logic [W_W-1:0]     weight;
    logic [FRAME_W-1:0] frame_groups;
  } cfg_fields_t;

  pas_cfg_t                     tx_cfg_r;
  pas_cfg_t                     rx_cfg_r;
  logic        [APB_DATA_W-1:0] tx_cfg_word;
  logic        [APB_DATA_W-1:0] rx_cfg_word;
  cfg_fields_t                  tx_cfg_new;
  cfg_fields_t                  rx_cfg_new;
  logic                         tx_cfg_bad;
  logic                         rx_cfg_bad;

  function automatic logic [APB_DATA_W-1:0] cfg_word(logic bypass, logic [W_W-1:0] weight,
                                                     logic [FRAME_W-1:0] frame_groups);
    cfg_word                         = '0;
    cfg_word[CFG_BYPASS]             = bypass;
    cfg_word[CFG_WEIGHT_LSB+:W_W]    = weight;
    cfg_word[CFG_FRAME_LSB+:FRAME_W] = frame_groups;
  endfunction

  // fields after the byte strobes of the access
  function automatic cfg_fields_t cfg_merge(logic [APB_DATA_W-1:0] word, logic [APB_DATA_W-1:0] data,
                                            logic [APB_DATA_W-1:0] mask);
    logic [APB_DATA_W-1:0] merged;
    merged                 = (word & ~mask) | (data & mask);
    cfg_merge.bypass       = merged[CFG_BYPASS];
    cfg_merge.weight       = merged[CFG_WEIGHT_LSB+:W_W];
    cfg_merge.frame_groups = merged[CFG_FRAME_LSB+:FRAME_W];
  endfunction

  function automatic logic cfg_bad(logic [W_W-1:0] weight, logic [FRAME_W-1:0] frame_groups);
    cfg_bad = (weight == '0) || (weight > WEIGHT_MAX) || (frame_groups == '0);
  endfunction

  function automatic pas_cfg_t cfg_apply(pas_cfg_t cfg, cfg_fields_t fields);
    cfg_apply              = cfg;
    cfg_apply.bypass       = fields.bypass;
    cfg_apply.weight       = fields.weight;
    cfg_apply.frame_groups = fields.frame_groups;
    cfg_apply.k            = fields.bypass ? K_W'(N) : K_TABLE[fields.weight];
  endfunction

  assign tx_cfg_word = cfg_word(tx_cfg_r.bypass, tx_cfg_r.weight, tx_cfg_r.frame_groups);
  assign rx_cfg_word = cfg_word(rx_cfg_r.bypass, rx_cfg_r.weight, rx_cfg_r.frame_groups);
  assign tx_cfg_new  = cfg_merge(tx_cfg_word, access_wdata, wmask);
  assign rx_cfg_new  = cfg_merge(rx_cfg_word, access_wdata, wmask);
  assign tx_cfg_bad  = cfg_bad(tx_cfg_new.weight, tx_cfg_new.frame_groups);
  assign rx_cfg_bad  = cfg_bad(rx_cfg_new.weight, rx_cfg_new.frame_groups);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_cfg_r.enable       <= 1'b0;
      tx_cfg_r.soft_reset   <= 1'b0;
      tx_cfg_r.bypass       <= 1'b0;
      tx_cfg_r.weight       <= WEIGHT_RESET;
      tx_cfg_r.frame_groups <= FRAME_RESET;
      tx_cfg_r.k            <= K_TABLE[WEIGHT_RESET];
      rx_cfg_r.enable       <= 1'b0;
      rx_cfg_r.soft_reset   <= 1'b0;
      rx_cfg_r.bypass       <= 1'b0;
      rx_cfg_r.weight       <= WEIGHT_RESET;
      rx_cfg_r.frame_groups <= FRAME_RESET;
      rx_cfg_r.k            <= K_TABLE[WEIGHT_RESET];
    end else begin
      if (wr_tx_ctrl && access_strb[0]) begin
        tx_cfg_r.enable     <= access_wdata[0];
        tx_cfg_r.soft_reset <= access_wdata[1];
      end
      if (wr_rx_ctrl && access_strb[0]) begin
        rx_cfg_r.enable     <= access_wdata[0];
        rx_cfg_r.soft_reset <= access_wdata[1];
      end
      if (wr_tx_cfg && !tx_cfg_bad) tx_cfg_r <= cfg_apply(tx_cfg_r, tx_cfg_new);
      if (wr_rx_cfg && !rx_cfg_bad) rx_cfg_r <= cfg_apply(rx_cfg_r, rx_cfg_new);
    end
  end

  assign o_tx_cfg = tx_cfg_r;
  assign o_rx_cfg = rx_cfg_r;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [INT_W-1:0] int_raw_r;
  logic [INT_W-1:0] int_enable_r;
  logic [INT_W-1:0] int_event;
  logic [INT_W-1:0] int_clear;

  always_comb begin
    int_event                    = '0;
    int_event[INT_TX_LEN_ERR]    = i_tx_evt.len_error;
    int_event[INT_TX_RESET_DONE] = i_tx_evt.reset_done;
    int_event[INT_RX_LEN_ERR]    = i_rx_evt.len_error;
    int_event[INT_RX_RESET_DONE] = i_rx_evt.reset_done;
    int_event[INT_RX_INVALID]    = (i_rx_invalid_count != '0);
    int_event[INT_RX_RANGE]      = (i_rx_range_count != '0);
    int_event[INT_RX_FLAGGED]    = i_rx_evt.flagged;
  end

  assign int_clear = wr_int_raw ? (access_wdata[INT_W-1:0] & wmask[INT_W-1:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_raw_r    <= '0;
      int_enable_r <= '0;
      o_irq        <= 1'b0;
    end else begin
      // an event in the cycle of its clear keeps the bit set
      int_raw_r <= (int_raw_r & ~int_clear) | int_event;
      if (wr_int_enable) begin
        int_enable_r <= (int_enable_r & ~wmask[INT_W-1:0]) | (access_wdata[INT_W-1:0] & wmask[INT_W-1:0] & INT_MASK);
      end
      o_irq <= |(int_raw_r & int_enable_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Path status
  // ---------------------------------------------------------------------------
  // The cleared flags are decoded from the paths' state, so they are
  // registered here before the read data.
  logic tx_cleared_r;
  logic rx_cleared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_cleared_r <= 1'b0;
      rx_cleared_r <= 1'b0;
    end else begin
      tx_cleared_r <= i_tx_cleared;
      rx_cleared_r <= i_rx_cleared;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and snapshots
  // ---------------------------------------------------------------------------
  // An event in the cycle of a snapshot counts towards the next snapshot.
  logic [COUNTERS-1:0][BLK_CNT_W-1:0] increment;
  logic [COUNTERS-1:0][    CNT_W-1:0] count_r;
  logic [COUNTERS-1:0][    CNT_W-1:0] shadow_r;

  always_comb begin
    increment                 = '0;
    increment[CNT_TX_FRAMES]  = BLK_CNT_W'(i_tx_evt.frame);
    increment[CNT_TX_GROUPS]  = BLK_CNT_W'(i_tx_evt.group);
    increment[CNT_TX_LEN_ERR] = BLK_CNT_W'(i_tx_evt.len_error);
    increment[CNT_RX_FRAMES]  = BLK_CNT_W'(i_rx_evt.frame);
    increment[CNT_RX_GROUPS]  = BLK_CNT_W'(i_rx_evt.group);
    increment[CNT_RX_LEN_ERR] = BLK_CNT_W'(i_rx_evt.len_error);
    increment[CNT_RX_INVALID] = i_rx_invalid_count;
    increment[CNT_RX_RANGE]   = i_rx_range_count;
    increment[CNT_RX_FLAGGED] = i_rx_evt.flagged ? BLK_CNT_W'(LANES) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      shadow_r <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        count_r[c] <= count_r[c] + CNT_W'(increment[c]);
      end
      if (wr_snapshot) shadow_r <= count_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and error
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] global_rdata;
  logic [APB_DATA_W-1:0] counter_rdata;

  always_comb begin
    global_rdata = '0;
    unique case (reg_e'(offset))
      REG_ID:         global_rdata = ID_VALUE;
      REG_VERSION:    global_rdata = VERSION_VALUE;
      REG_BUILD:      global_rdata = BUILD_VALUE;
      REG_STATUS:     global_rdata = {30'd0, rx_cleared_r, tx_cleared_r};
      REG_INT_RAW:    global_rdata = 32'(int_raw_r);
      REG_INT_ENABLE: global_rdata = 32'(int_enable_r);
      REG_INT_STATUS: global_rdata = 32'(int_raw_r & int_enable_r);
      REG_TX_CTRL:    global_rdata = {30'd0, tx_cfg_r.soft_reset, tx_cfg_r.enable};
      REG_TX_CFG:     global_rdata = tx_cfg_word;
      REG_TX_K:       global_rdata = 32'(tx_cfg_r.k);
      REG_RX_CTRL:    global_rdata = {30'd0, rx_cfg_r.soft_reset, rx_cfg_r.enable};
      REG_RX_CFG:     global_rdata = rx_cfg_word;
      REG_RX_K:       global_rdata = 32'(rx_cfg_r.k);
      default:        global_rdata = '0;
    endcase
  end

  always_comb begin
    counter_rdata = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (counter_index == 4'(c)) counter_rdata = shadow_r[c];
    end
  end

  always_comb begin
    rdata = '0;
    if (hit_global) rdata = global_rdata;
    else if (hit_counter) rdata = counter_rdata;
  end

  assign access_err = !mapped || (wr_tx_cfg && tx_cfg_bad) || (wr_rx_cfg && rx_cfg_bad);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // reserved interrupt bits stay clear
  property p_int_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) ((int_raw_r | int_enable_r) & ~INT_MASK) == '0;
  endproperty
  a_int_reserved: assert property (p_int_reserved);

  // the paths never see a weight or frame length that the check refuses
  property p_tx_cfg_legal;
    @(posedge i_clk) disable iff (!i_rst_n) !cfg_bad(tx_cfg_r.weight, tx_cfg_r.frame_groups);
  endproperty
  a_tx_cfg_legal: assert property (p_tx_cfg_legal);

  property p_rx_cfg_legal;
    @(posedge i_clk) disable iff (!i_rst_n) !cfg_bad(rx_cfg_r.weight, rx_cfg_r.frame_groups);
  endproperty
  a_rx_cfg_legal: assert property (p_rx_cfg_legal);

  // k follows its weight and mode
  property p_tx_k;
    @(posedge i_clk) disable iff (!i_rst_n)
      tx_cfg_r.k == (tx_cfg_r.bypass ? K_W'(N) : K_TABLE[tx_cfg_r.weight]);
  endproperty
  a_tx_k: assert property (p_tx_k);

  property p_rx_k;
    @(posedge i_clk) disable iff (!i_rst_n)
      rx_cfg_r.k == (rx_cfg_r.bypass ? K_W'(N) : K_TABLE[rx_cfg_r.weight]);
  endproperty
  a_rx_k: assert property (p_rx_k);

  property p_counts_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_rx_invalid_count <= BLK_CNT_W'(LANES)) && (i_rx_range_count <= BLK_CNT_W'(LANES));
  endproperty
  a_counts_in_range: assert property (p_counts_in_range);
`endif
  // verilog_format: on

endmodule

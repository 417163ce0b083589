// =============================================================================
// asb_csr_cnt.sv : statistics counters and shadows of one channel
// =============================================================================

module asb_csr_cnt
  import asb_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  stat_t                  i_stat,
  input  logic                   i_snap,
  input  logic  [REG_WORD_W-1:0] i_raddr,
  output logic  [APB_DATA_W-1:0] o_rdata
);

  localparam int WIDE_W = 48;
  localparam int NARROW_W = 32;
  localparam int NARROW_N = 12;

  typedef enum logic [3:0] {
    CNT_PREFEC_LO   = 4'h0,
    CNT_PREFEC_HI   = 4'h1,
    CNT_CORR_LO     = 4'h2,
    CNT_CORR_HI     = 4'h3,
    CNT_UNCORR      = 4'h4,
    CNT_SLOT_USED   = 4'h5,
    CNT_SLOT_LENT   = 4'h6,
    CNT_SLOT_BORROW = 4'h7,
    CNT_TAIL_REJECT = 4'h8,
    CNT_DEC_FAIL    = 4'h9,
    CNT_ABANDON     = 4'hA,
    CNT_LATE_REJECT = 4'hB,
    CNT_FLIP_STALL  = 4'hC,
    CNT_EGR_DROP    = 4'hD,
    CNT_TX_UNDERRUN = 4'hE,
    CNT_TX_DISCARD  = 4'hF
  } cnt_e;

  // ---------------------------------------------------------------------------
  // Increments
  // ---------------------------------------------------------------------------
  stat_t stat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= i_stat;
    end
  end

  logic [NARROW_N-1:0][EVT_W-1:0] inc;

  // narrow counters in register order from UNCORR
  assign inc[0]  = EVT_W'(stat_r.uncorr_blk);
  assign inc[1]  = EVT_W'(stat_r.slot_used);
  assign inc[2]  = EVT_W'(stat_r.slot_lent);
  assign inc[3]  = EVT_W'(stat_r.slot_borrowed);
  assign inc[4]  = stat_r.tail_reject;
  assign inc[5]  = stat_r.dec_fail;
  assign inc[6]  = EVT_W'(stat_r.abandon);
  assign inc[7]  = stat_r.late_reject;
  assign inc[8]  = EVT_W'(stat_r.flip_stall);
  assign inc[9]  = EVT_W'(stat_r.egr_drop);
  assign inc[10] = EVT_W'(stat_r.tx_underrun);
  assign inc[11] = EVT_W'(stat_r.tx_discard);

  // ---------------------------------------------------------------------------
  // Live counters and shadows
  // ---------------------------------------------------------------------------
  // The shadow takes the value that includes the increment registered in the
  // snapshot cycle, so an event counts in the snapshot exactly when it came
  // before the SNAPSHOT write.
  logic [  WIDE_W-1:0]               prefec_r;
  logic [  WIDE_W-1:0]               corr_r;
  logic [NARROW_N-1:0][NARROW_W-1:0] narrow_r;
  logic [  WIDE_W-1:0]               prefec_sh_r;
  logic [  WIDE_W-1:0]               corr_sh_r;
  logic [NARROW_N-1:0][NARROW_W-1:0] narrow_sh_r;
  logic [  WIDE_W-1:0]               prefec_nxt;
  logic [  WIDE_W-1:0]               corr_nxt;
  logic [NARROW_N-1:0][NARROW_W-1:0] narrow_nxt;

  always_comb begin
    prefec_nxt = prefec_r + WIDE_W'(stat_r.prefec);
    corr_nxt   = corr_r + WIDE_W'(stat_r.corrected);
    for (int i = 0; i < NARROW_N; i++) begin
      narrow_nxt[i] = narrow_r[i] + NARROW_W'(inc[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefec_r    <= '0;
      corr_r      <= '0;
      narrow_r    <= '0;
      prefec_sh_r <= '0;
      corr_sh_r   <= '0;
      narrow_sh_r <= '0;
    end else begin
      prefec_r <= prefec_nxt;
      corr_r   <= corr_nxt;
      narrow_r <= narrow_nxt;
      if (i_snap) begin
        prefec_sh_r <= prefec_nxt;
        corr_sh_r   <= corr_nxt;
        narrow_sh_r <= narrow_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rdata = '0;
    unique case (cnt_e'(i_raddr))
      CNT_PREFEC_LO: o_rdata = prefec_sh_r[APB_DATA_W-1:0];
      CNT_PREFEC_HI: o_rdata = APB_DATA_W'(prefec_sh_r[WIDE_W-1:APB_DATA_W]);
      CNT_CORR_LO:   o_rdata = corr_sh_r[APB_DATA_W-1:0];
      CNT_CORR_HI:   o_rdata = APB_DATA_W'(corr_sh_r[WIDE_W-1:APB_DATA_W]);
      default: begin
        for (int i = 0; i < NARROW_N; i++) begin
          if (i_raddr == REG_WORD_W'(CNT_UNCORR) + REG_WORD_W'(i)) o_rdata = narrow_sh_r[i];
        end
      end
    endcase
  end

  // lof, lock and stale only raise interrupts
  logic unused_events;
  assign unused_events = ^{stat_r.lof, stat_r.lock, stat_r.stale};

endmodule

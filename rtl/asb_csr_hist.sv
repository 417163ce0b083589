// =============================================================================
// asb_csr_hist.sv : decode slot histogram and shadows of one channel
// =============================================================================

module asb_csr_hist
  import asb_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_valid,
  input  logic [HIST_SLOTS_W-1:0] i_slots,
  input  logic                    i_snap,
  input  logic [  REG_WORD_W-1:0] i_raddr,
  output logic [  APB_DATA_W-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Bin of the block time
  // ---------------------------------------------------------------------------
  localparam int BIN_W = $clog2(HIST_BINS);
  localparam int BIN_CNT_W = 32;

  logic             valid_r;
  logic [BIN_W-1:0] bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      bin_r   <= '0;
    end else begin
      valid_r <= i_valid;
      bin_r   <= (i_slots[HIST_SLOTS_W-1:HIST_SHIFT+BIN_W] != '0) ? BIN_W'(HIST_BINS - 1) : i_slots[HIST_SHIFT+BIN_W-1:HIST_SHIFT];
    end
  end

  // ---------------------------------------------------------------------------
  // Bins and shadows
  // ---------------------------------------------------------------------------
  logic [HIST_BINS-1:0][BIN_CNT_W-1:0] bins_r;
  logic [HIST_BINS-1:0][BIN_CNT_W-1:0] bins_sh_r;
  logic [HIST_BINS-1:0][BIN_CNT_W-1:0] bins_nxt;
  logic [BIN_CNT_W-1:0]                bin_inc;

  // one incrementer, shared by the bins
  assign bin_inc = bins_r[bin_r] + BIN_CNT_W'(1);

  always_comb begin
    bins_nxt = bins_r;
    if (valid_r) bins_nxt[bin_r] = bin_inc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bins_r    <= '0;
      bins_sh_r <= '0;
    end else begin
      bins_r <= bins_nxt;
      if (i_snap) bins_sh_r <= bins_nxt;
    end
  end

  assign o_rdata = bins_sh_r[i_raddr];

  // the low bits of the slot count fall inside a bin
  logic unused_slots;
  assign unused_slots = ^i_slots[HIST_SHIFT-1:0];

endmodule

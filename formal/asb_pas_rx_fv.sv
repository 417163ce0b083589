// =============================================================================
// asb_pas_rx_fv.sv : receive path credits at N = 4
// =============================================================================

module asb_pas_rx_fv
  import asb_pas_pkg::*;
(
  input logic           i_clk,
  input logic           i_enable,
  input logic           i_soft_reset,
  input logic           i_bypass,
  input logic [W_W-1:0] i_weight,
  input logic [    1:0] i_frame_groups,
  input logic           i_tvalid,
  input logic [    7:0] i_tdata,
  input logic           i_tuser,
  input logic           i_tlast,
  input logic           i_tready
);

  localparam int       N          = 4;
  localparam int       GROUP_BITS = 8;
  localparam int       LANES      = GROUP_BITS / N;
  localparam int       FIFO_DEPTH = 4;
  localparam int       CREDIT_W   = $clog2(FIFO_DEPTH + 1);
  localparam int       SUM_W      = 8;
  localparam k_table_t K_TABLE    = k_table(N);

  // ---------------------------------------------------------------------------
  // Reset and legal settings
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  pas_cfg_t cfg;

  assign cfg = '{
      enable: i_enable,
      soft_reset: i_soft_reset,
      bypass: i_bypass,
      weight: i_weight,
      frame_groups: FRAME_W'(i_frame_groups),
      k: i_bypass ? K_W'(N) : K_TABLE[i_weight]
  };

  always_comb begin
    assume ((i_weight >= W_W'(1)) && (i_weight <= W_W'(N / 2)));
    assume (i_frame_groups != 2'd0);
  end

  // ---------------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------------
  logic                           block_valid;
  logic                           block_bypass;
  logic        [W_W-1:0]          block_weight;
  logic        [K_W-1:0]          block_k;
  logic        [LANES-1:0][N-1:0] block;
  pas_rx_tag_t                    block_tag;
  logic                           bits_valid;
  logic        [LANES-1:0][N-1:0] bits;
  logic        [LANES-1:0]        invalid;
  logic        [LANES-1:0]        range;
  pas_rx_tag_t                    bits_tag;
  logic                           credit;
  logic                           out_idle;

  asb_pas_rx_in #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_rx_in (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_cfg     (cfg),
    .o_evt     (),
    .o_cleared (),
    .i_tvalid  (i_tvalid),
    .o_tready  (),
    .i_tdata   (i_tdata),
    .i_tuser   (i_tuser),
    .i_tlast   (i_tlast),
    .o_valid   (block_valid),
    .o_bypass  (block_bypass),
    .o_weight  (block_weight),
    .o_k       (block_k),
    .o_block   (block),
    .o_tag     (block_tag),
    .i_credit  (credit),
    .i_out_idle(out_idle)
  );

  asb_pas_dematch #(
    .N    (N),
    .LANES(LANES),
    .TAG_W($bits(pas_rx_tag_t))
  ) u_dematch (
    .i_clk    (i_clk),
    .i_rst_n  (rst_n),
    .i_valid  (block_valid),
    .i_bypass (block_bypass),
    .i_weight (block_weight),
    .i_k      (block_k),
    .i_block  (block),
    .i_tag    (block_tag),
    .o_valid  (bits_valid),
    .o_bits   (bits),
    .o_invalid(invalid),
    .o_range  (range),
    .o_tag    (bits_tag)
  );

  asb_pas_rx_out #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_rx_out (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_valid        (bits_valid),
    .i_bits         (bits),
    .i_invalid      (invalid),
    .i_range        (range),
    .i_tag          (bits_tag),
    .o_tvalid       (),
    .i_tready       (i_tready),
    .o_tdata        (),
    .o_tkeep        (),
    .o_tuser        (),
    .o_tlast        (),
    .o_credit       (credit),
    .o_idle         (out_idle),
    .o_invalid_count(),
    .o_range_count  ()
  );

  // ---------------------------------------------------------------------------
  // Credit count
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] in_dematch;
  logic [SUM_W-1:0] stored;
  logic [SUM_W-1:0] total;
  logic [SUM_W-1:0] issued_r;
  logic [SUM_W-1:0] written_r;

  assign in_dematch = SUM_W'($countones(u_dematch.valid_a_r)) + SUM_W'($countones(u_dematch.valid_b_r))
                    + SUM_W'(bits_valid);
  assign stored     = SUM_W'(u_rx_out.in_valid_r) + SUM_W'(u_rx_out.wr_valid_r) + SUM_W'(u_rx_out.stored_r);
  assign total      = SUM_W'(u_rx_in.credit_r) + SUM_W'(block_valid) + in_dematch + stored + SUM_W'(credit);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      issued_r  <= '0;
      written_r <= '0;
    end else begin
      issued_r  <= issued_r + SUM_W'(u_rx_in.issue);
      written_r <= written_r + SUM_W'(u_rx_out.wr_valid_r);
    end
  end

  f_credit_sum : assert property (@(posedge i_clk) !rst_n || (total == SUM_W'(FIFO_DEPTH)));
  f_in_flight  : assert property (@(posedge i_clk)
    !rst_n || (issued_r - written_r == SUM_W'(block_valid) + in_dematch + SUM_W'(u_rx_out.in_valid_r)
                                      + SUM_W'(u_rx_out.wr_valid_r)));
  f_fifo_bound : assert property (@(posedge i_clk) !rst_n || (u_rx_out.stored_r <= CREDIT_W'(FIFO_DEPTH)));
  f_no_overflow: assert property (@(posedge i_clk)
    !rst_n || !u_rx_out.wr_valid_r || (u_rx_out.stored_r < CREDIT_W'(FIFO_DEPTH)) || u_rx_out.rd_issue);
  f_credit_once: assert property (@(posedge i_clk)
    !rst_n || !credit || (u_rx_in.credit_r < CREDIT_W'(FIFO_DEPTH)));

endmodule

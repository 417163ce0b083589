// =============================================================================
// asb_pas_tx_fv.sv : transmit path credits and frame order
// =============================================================================

module asb_pas_tx_fv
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
  input logic           i_tlast,
  input logic           i_tready
);

  localparam int       N          = 4;
  localparam int       GROUP_BITS = 8;
  localparam int       LANES      = GROUP_BITS / N;
  localparam int       FIFO_DEPTH = 4;
  localparam int       CUT_DELAY  = 2;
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
  // Transmit path
  // ---------------------------------------------------------------------------
  logic                          index_valid;
  logic                          index_bypass;
  logic        [W_W-1:0]         index_weight;
  logic        [LANES-1:0][N-1:0] index;
  pas_tx_tag_t                   index_tag;
  logic                          block_valid;
  logic        [LANES-1:0][N-1:0] block;
  pas_tx_tag_t                   block_tag;
  logic                          credit;
  logic                          tvalid;
  logic        [GROUP_BITS-1:0]  tdata;
  logic                          tlast;
  logic                          tuser;

  asb_pas_tx_in #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_tx_in (
    .i_clk    (i_clk),
    .i_rst_n  (rst_n),
    .i_cfg    (cfg),
    .o_evt    (),
    .o_cleared(),
    .i_tvalid (i_tvalid),
    .o_tready (),
    .i_tdata  (i_tdata),
    .i_tkeep  (1'b1),
    .i_tlast  (i_tlast),
    .o_valid  (index_valid),
    .o_bypass (index_bypass),
    .o_weight (index_weight),
    .o_index  (index),
    .o_tag    (index_tag),
    .i_credit (credit)
  );

`ifdef ORDER
  // The order proof cuts the matcher to a plain delay of two cycles, so that
  // each block is its index and the bound reaches more frames. The credit
  // proof runs the real matcher, whose latency the credit loop must cover.
  typedef struct packed {
    logic                    valid;
    pas_tx_tag_t             tag;
    logic [LANES-1:0][N-1:0] index;
  } delay_t;

  delay_t [CUT_DELAY-1:0] delay_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) delay_r <= '0;
    else delay_r <= {delay_r[CUT_DELAY-2:0], delay_t'{valid: index_valid, tag: index_tag, index: index}};
  end

  assign block_valid = delay_r[CUT_DELAY-1].valid;
  assign block       = delay_r[CUT_DELAY-1].index;
  assign block_tag   = delay_r[CUT_DELAY-1].tag;
`else
  asb_pas_match #(
    .N    (N),
    .LANES(LANES),
    .TAG_W($bits(pas_tx_tag_t))
  ) u_match (
    .i_clk   (i_clk),
    .i_rst_n (rst_n),
    .i_valid (index_valid),
    .i_bypass(index_bypass),
    .i_weight(index_weight),
    .i_index (index),
    .i_tag   (index_tag),
    .o_valid (block_valid),
    .o_block (block),
    .o_tag   (block_tag)
  );
`endif

  asb_pas_tx_out #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_tx_out (
    .i_clk   (i_clk),
    .i_rst_n (rst_n),
    .i_valid (block_valid),
    .i_block (block),
    .i_tag   (block_tag),
    .o_tvalid(tvalid),
    .i_tready(i_tready),
    .o_tdata (tdata),
    .o_tlast (tlast),
    .o_tuser (tuser),
    .o_credit(credit)
  );

`ifdef CREDIT
  // ---------------------------------------------------------------------------
  // Credit count
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] in_match;
  logic [SUM_W-1:0] stored;
  logic [SUM_W-1:0] total;
  logic [SUM_W-1:0] issued_r;
  logic [SUM_W-1:0] written_r;

  assign in_match = SUM_W'($countones(u_match.valid_a_r)) + SUM_W'($countones(u_match.valid_b_r));
  assign stored   = SUM_W'(u_tx_out.ram_count_r) + SUM_W'(u_tx_out.rd_inflight_r)
                  + SUM_W'(u_tx_out.head_valid_r) + SUM_W'(u_tx_out.skid_valid_r);
  assign total    = SUM_W'(u_tx_in.credits_r) + SUM_W'(index_valid) + in_match + stored + SUM_W'(credit);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      issued_r  <= '0;
      written_r <= '0;
    end else begin
      issued_r  <= issued_r + SUM_W'(u_tx_in.issue);
      written_r <= written_r + SUM_W'(block_valid);
    end
  end

  f_credit_sum  : assert property (@(posedge i_clk) !rst_n || (total == SUM_W'(FIFO_DEPTH)));
  f_in_flight   : assert property (@(posedge i_clk)
    !rst_n || (issued_r - written_r == SUM_W'(index_valid) + in_match));
  f_fifo_bound  : assert property (@(posedge i_clk) !rst_n || (stored <= SUM_W'(FIFO_DEPTH)));
  f_no_overflow : assert property (@(posedge i_clk)
    !rst_n || !block_valid || (u_tx_out.ram_count_r < CREDIT_W'(FIFO_DEPTH)));
  f_credit_once : assert property (@(posedge i_clk)
    !rst_n || !credit || (u_tx_in.credits_r < CREDIT_W'(FIFO_DEPTH)));
`endif

`ifdef ORDER
  // ---------------------------------------------------------------------------
  // Frame settings at load, checked on every group issued
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic           bypass;
    logic [W_W-1:0] weight;
    logic [1:0]     groups;
  } frame_t;

  frame_t     frame_r;
  logic [1:0] issued_r;
  logic       load;

  assign load = u_tx_in.s1_move && u_tx_in.s1_first_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      frame_r  <= '{bypass: u_tx_in.s1_cfg_r.bypass, weight: u_tx_in.s1_cfg_r.weight,
                    groups: u_tx_in.s1_cfg_r.frame_groups[1:0]};
    end
  end

  // The index register shows a group one cycle after its issue, by which
  // time the next frame may be loaded, so the settings are taken at the issue.
  frame_t at_issue_r;

  always_ff @(posedge i_clk) begin
    if (u_tx_in.issue) at_issue_r <= frame_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) issued_r <= '0;
    else if (index_valid) issued_r <= index_tag.last ? '0 : issued_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Groups in issue order against the beats that leave
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    last;
    logic [LANES-1:0][N-1:0] index;
  } group_t;

  localparam int SB_DEPTH = 8;
  localparam int SB_AW    = $clog2(SB_DEPTH);

  group_t [SB_DEPTH-1:0] sb_r;
  logic   [SB_AW-1:0]    wr_r;
  logic   [SB_AW-1:0]    rd_r;
  logic   [SB_AW:0]      used_r;
  logic   [1:0]          beat_r;
  logic   [1:0]          left_groups_r;
  logic                  take;
  group_t                want;

  assign take = tvalid && i_tready;
  assign want = sb_r[rd_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_r   <= '0;
      rd_r   <= '0;
      used_r <= '0;
    end else begin
      if (index_valid) begin
        sb_r[wr_r] <= '{last: index_tag.last, index: index};
        wr_r       <= wr_r + 1'b1;
      end
      if (take) rd_r <= rd_r + 1'b1;
      used_r <= used_r + (SB_AW + 1)'(index_valid) - (SB_AW + 1)'(take);
    end
  end

  // frame lengths in issue order, for the beat count at the output
  logic [SB_DEPTH-1:0][1:0] len_r;
  logic [SB_AW-1:0]         len_wr_r;
  logic [SB_AW-1:0]         len_rd_r;
  logic [SB_AW:0]           frames_r;
  logic                     first_group;

  assign first_group = index_valid && (issued_r == '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      len_wr_r <= '0;
      len_rd_r <= '0;
      frames_r <= '0;
      beat_r   <= '0;
    end else begin
      if (first_group) begin
        len_r[len_wr_r] <= at_issue_r.groups;
        len_wr_r        <= len_wr_r + 1'b1;
      end
      if (take && tlast) len_rd_r <= len_rd_r + 1'b1;
      frames_r <= frames_r + (SB_AW + 1)'(first_group) - (SB_AW + 1)'(take && tlast);
      if (take) beat_r <= tlast ? '0 : beat_r + 1'b1;
    end
  end

  f_issue_mode  : assert property (@(posedge i_clk)
    !rst_n || !index_valid || ((index_bypass == at_issue_r.bypass) && (index_weight == at_issue_r.weight)));
  f_issue_last  : assert property (@(posedge i_clk)
    !rst_n || !index_valid || (index_tag.last == (issued_r + 1'b1 == at_issue_r.groups)));
  f_sb_room     : assert property (@(posedge i_clk) !rst_n || (used_r < (SB_AW + 1)'(SB_DEPTH)));
  f_beat_order  : assert property (@(posedge i_clk)
    !rst_n || !tvalid || ((used_r != '0) && (tdata == want.index) && (tlast == want.last)));
  f_last_at_m   : assert property (@(posedge i_clk)
    !rst_n || !tvalid || ((frames_r != '0) && (tlast == (beat_r + 1'b1 == len_r[len_rd_r]))));
  f_user_on_last: assert property (@(posedge i_clk) !rst_n || !tvalid || tlast || !tuser);
`endif

endmodule

// =============================================================================
// asb_pas_rx_in.sv : receive amplitude intake and frame check
// =============================================================================

module asb_pas_rx_in
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N
) (
  input logic i_clk,
  input logic i_rst_n,

  // configuration and status
  input  pas_cfg_t       i_cfg,
  output pas_rx_in_evt_t o_evt,
  output logic           o_cleared,

  // amplitude stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [GROUP_BITS-1:0] i_tdata,
  input  logic                  i_tuser,
  input  logic                  i_tlast,

  // to the dematcher
  output logic                           o_valid,
  output logic                           o_bypass,
  output logic        [  W_W-1:0]        o_weight,
  output logic        [  K_W-1:0]        o_k,
  output logic        [LANES-1:0][N-1:0] o_block,
  output pas_rx_tag_t                    o_tag,

  // one FIFO place freed per pulse, and the output holds no bits
  input logic i_credit,
  input logic i_out_idle
);

  // ---------------------------------------------------------------------------
  // Widths and states
  // ---------------------------------------------------------------------------
  localparam int CREDIT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_RUN     = 2'd0,
    ST_FILL    = 2'd1,  // soft reset, completing the frame in progress
    ST_WAIT    = 2'd2,  // soft reset, waiting for the output to drain
    ST_CLEARED = 2'd3
  } state_e;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  state_e                state_r;
  state_e                state_nxt;
  logic                  ready_r;
  logic                  ready_nxt;
  logic                  open_r;  // a frame has groups issued and its last not yet
  logic                  open_nxt;
  logic                  drain_r;  // dropping the beats of a long packet
  logic                  drain_nxt;
  logic   [ FRAME_W-1:0] count_r;  // groups issued in the open frame
  logic   [ FRAME_W-1:0] count_nxt;
  logic   [CREDIT_W-1:0] credit_r;
  logic   [CREDIT_W-1:0] credit_nxt;

  // frame settings, taken at the first beat
  logic                  bypass_r;
  logic   [     W_W-1:0] weight_r;
  logic   [     K_W-1:0] k_r;
  logic   [ FRAME_W-1:0] groups_r;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic                  accept;
  logic                  take;
  logic                  fill;
  logic                  issue;
  logic                  first;
  logic                  frame_bypass;
  logic   [     W_W-1:0] frame_weight;
  logic   [     K_W-1:0] frame_k;
  logic   [ FRAME_W-1:0] frame_groups;
  logic   [ FRAME_W-1:0] group_number;
  logic                  at_end;
  logic                  issue_last;
  logic                  issue_error;
  logic                  len_error;

  assign o_tready     = i_rst_n && ready_r && !i_cfg.soft_reset && (open_r || drain_r || i_cfg.enable);
  assign accept       = i_tvalid && o_tready;
  assign take         = accept && !drain_r;
  assign fill         = (state_r == ST_FILL) && (credit_r != '0);
  assign issue        = take || fill;

  // the first beat of a frame uses the settings of this cycle
  assign first        = !open_r;
  assign frame_bypass = first ? i_cfg.bypass : bypass_r;
  assign frame_weight = first ? i_cfg.weight : weight_r;
  assign frame_k      = first ? i_cfg.k : k_r;
  assign frame_groups = first ? i_cfg.frame_groups : groups_r;
  assign group_number = first ? FRAME_W'(1) : count_r + FRAME_W'(1);
  assign at_end       = (group_number == frame_groups);

  // short packets end at TLAST, long ones at group m
  always_comb begin
    issue_last  = 1'b0;
    issue_error = 1'b0;
    len_error   = 1'b0;
    if (take) begin
      issue_last  = at_end || i_tlast;
      len_error   = at_end != i_tlast;
      issue_error = len_error;
    end else if (fill) begin
      issue_last  = at_end;
      issue_error = at_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame, credit and soft reset state
  // ---------------------------------------------------------------------------
  logic all_back;

  assign all_back = (credit_r == CREDIT_W'(FIFO_DEPTH)) && i_out_idle;

  always_comb begin
    state_nxt = state_r;
    open_nxt  = open_r;
    drain_nxt = drain_r;
    count_nxt = count_r;

    if (issue) begin
      open_nxt  = !issue_last;
      count_nxt = group_number;
    end
    if (accept && drain_r && i_tlast) drain_nxt = 1'b0;
    if (take && at_end && !i_tlast) drain_nxt = 1'b1;

    unique case (state_r)
      ST_RUN: begin
        if (i_cfg.soft_reset) state_nxt = open_r ? ST_FILL : ST_WAIT;
      end
      ST_FILL: begin
        if (fill && issue_last) state_nxt = ST_WAIT;
      end
      ST_WAIT: begin
        if (all_back) begin
          state_nxt = ST_CLEARED;
          open_nxt  = 1'b0;
          drain_nxt = 1'b0;
          count_nxt = '0;
        end
      end
      default: begin
        if (!i_cfg.soft_reset) state_nxt = ST_RUN;
      end
    endcase

    credit_nxt = credit_r - CREDIT_W'(issue) + CREDIT_W'(i_credit);
    ready_nxt  = (state_nxt == ST_RUN) && (drain_nxt || (credit_nxt != '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_RUN;
      ready_r  <= 1'b1;
      open_r   <= 1'b0;
      drain_r  <= 1'b0;
      count_r  <= '0;
      credit_r <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      state_r  <= state_nxt;
      ready_r  <= ready_nxt;
      open_r   <= open_nxt;
      drain_r  <= drain_nxt;
      count_r  <= count_nxt;
      credit_r <= credit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && first) begin
      bypass_r <= i_cfg.bypass;
      weight_r <= i_cfg.weight;
      k_r      <= i_cfg.k;
      groups_r <= i_cfg.frame_groups;
    end
  end

  assign o_cleared = (state_r == ST_CLEARED);

  // ---------------------------------------------------------------------------
  // Group register
  // ---------------------------------------------------------------------------
  logic [N-1:0] fill_block;
  logic         valid_r;

  // fill blocks have rank 0, ones at positions 0 to w - 1, and are zero in bypass
  always_comb begin
    for (int p = 0; p < N; p++) begin
      fill_block[p] = !bypass_r && (p < int'(weight_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_evt   <= '0;
    end else begin
      valid_r          <= issue;
      o_evt.group      <= issue;
      o_evt.frame      <= issue && issue_last;
      o_evt.len_error  <= len_error;
      o_evt.reset_done <= (state_r == ST_WAIT) && all_back;
      o_evt.flagged    <= take && i_tuser;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_bypass          <= frame_bypass;
      o_weight          <= frame_weight;
      o_k               <= frame_k;
      o_tag.last        <= issue_last;
      o_tag.frame_error <= issue_error;
      o_tag.flagged     <= take && i_tuser;
      o_tag.k           <= frame_k;
      for (int j = 0; j < LANES; j++) begin
        o_block[j] <= take ? i_tdata[j*N+:N] : fill_block;
      end
    end
  end

  assign o_valid = valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // groups issued and not yet returned, as the ports show them
  logic [CREDIT_W:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + (CREDIT_W + 1)'(o_valid) - (CREDIT_W + 1)'(i_credit);
  end

  property p_credit_sum;
    @(posedge i_clk) disable iff (!i_rst_n)
      (CREDIT_W + 1)'(credit_r) + outstanding_r + (CREDIT_W + 1)'(o_valid) == (CREDIT_W + 1)'(FIFO_DEPTH);
  endproperty
  a_credit_sum: assert property (p_credit_sum);

  property p_credit_return;
    @(posedge i_clk) disable iff (!i_rst_n) i_credit |-> outstanding_r != '0;
  endproperty
  a_credit_return: assert property (p_credit_return);

  property p_credit_bound;
    @(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(FIFO_DEPTH);
  endproperty
  a_credit_bound: assert property (p_credit_bound);

  property p_issue_credit;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> credit_r != '0;
  endproperty
  a_issue_credit: assert property (p_issue_credit);

  property p_soft_reset_ready;
    @(posedge i_clk) i_cfg.soft_reset |-> !o_tready;
  endproperty
  a_soft_reset_ready: assert property (p_soft_reset_ready);

  property p_reset_ready;
    @(posedge i_clk) !i_rst_n |-> !o_tready;
  endproperty
  a_reset_ready: assert property (p_reset_ready);
`endif
  // verilog_format: on

endmodule

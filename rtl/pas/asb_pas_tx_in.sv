// =============================================================================
// asb_pas_tx_in.sv : transmit client intake, frame check and gearbox
// =============================================================================

module asb_pas_tx_in
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N,
  parameter int BYTES      = GROUP_BITS / 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // configuration and status
  input  pas_cfg_t    i_cfg,
  output pas_tx_evt_t o_evt,
  output logic        o_cleared,

  // client stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [GROUP_BITS-1:0] i_tdata,
  input  logic [     BYTES-1:0] i_tkeep,
  input  logic                  i_tlast,

  // to the matcher
  output logic                           o_valid,
  output logic                           o_bypass,
  output logic        [  W_W-1:0]        o_weight,
  output logic        [LANES-1:0][N-1:0] o_index,
  output pas_tx_tag_t                    o_tag,

  // one FIFO place freed per pulse
  input logic i_credit
);

  localparam int STORE_BITS = 2 * GROUP_BITS;  // gearbox, two beats
  localparam int FILL_W = $clog2(STORE_BITS + 1);
  localparam int BEAT_W = $clog2(GROUP_BITS + 1);  // bits of one beat
  localparam int KEEP_W = $clog2(BYTES + 1);
  localparam int FRAME_BITS_W = FRAME_W + BEAT_W;  // L m k
  localparam int REMAIN_W = FRAME_BITS_W + 1;
  localparam int CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int OFFSET_W = $clog2(GROUP_BITS);

  typedef struct packed {
    logic               bypass;
    logic [W_W-1:0]     weight;
    logic [FRAME_W-1:0] frame_groups;
    logic [K_W-1:0]     k;
    logic [BEAT_W-1:0]  group_bits;    // L k
  } frame_cfg_t;

  typedef enum logic [1:0] {
    SR_RUN     = 2'd0,
    SR_FILL    = 2'd1,  // completing the frame in progress
    SR_WAIT    = 2'd2,  // waiting for every credit
    SR_CLEARED = 2'd3
  } reset_state_e;

  reset_state_e reset_state_r;
  logic         run;

  assign run = (reset_state_r == SR_RUN);

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [BEAT_W-1:0]     bits;
    frame_cfg_t            cfg;    // taken at the first beat only
    logic [GROUP_BITS-1:0] data;
  } beat_t;

  logic  in_packet_r;
  logic  skid_valid_r;
  logic  take;
  beat_t in_beat;

  // TREADY is gated by the reset input itself, so that no beat is taken at
  // an edge that resets the logic behind the port.
  assign o_tready = i_rst_n && run && !i_cfg.soft_reset && !skid_valid_r && (in_packet_r || i_cfg.enable);
  assign take     = i_tvalid && o_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      in_packet_r <= 1'b0;
    end else if (take) begin
      in_packet_r <= !i_tlast;
    end
  end

  // bytes of the TLAST beat, all others full
  logic [GROUP_BITS-1:0] keep_mask;
  logic [    KEEP_W-1:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < BYTES; i++) begin
      keep_mask[8*i+:8] = {8{!i_tlast || i_tkeep[i]}};
      keep_count        = keep_count + KEEP_W'(i_tkeep[i]);
    end
    if (!i_tlast) keep_count = KEEP_W'(BYTES);
  end

  assign in_beat = '{
          first: !in_packet_r,
          last: i_tlast,
          bits: BEAT_W'({keep_count, 3'b000}),
          cfg: '{
              bypass: i_cfg.bypass,
              weight: i_cfg.weight,
              frame_groups: i_cfg.frame_groups,
              k: i_cfg.k,
              group_bits: BEAT_W'(LANES) * BEAT_W'(i_cfg.k)
          },
          data: i_tdata & keep_mask
      };

  // ---------------------------------------------------------------------------
  // Stage 0: input register and skid
  // ---------------------------------------------------------------------------
  beat_t s0_r;
  beat_t skid_r;
  logic  s0_valid_r;
  logic  s0_move;

  // The skid register keeps TREADY a register output. A beat taken while
  // stage 0 stalls waits there, and TREADY falls for the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r   <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      s0_valid_r   <= skid_valid_r || take || (s0_valid_r && !s0_move);
      skid_valid_r <= s0_valid_r && !s0_move && (skid_valid_r || take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!s0_valid_r || s0_move) s0_r <= skid_valid_r ? skid_r : in_beat;
    if (take && s0_valid_r && !s0_move) skid_r <= in_beat;
  end

  // ---------------------------------------------------------------------------
  // Stage 0: length check
  // ---------------------------------------------------------------------------
  logic        [FRAME_BITS_W-1:0] frame_bits;
  logic        [FRAME_BITS_W-1:0] bits_left_r;  // frame bits still to come
  logic                           drain_r;  // long packet past its byte B
  logic signed [    REMAIN_W-1:0] remain;
  logic                           s0_drop;
  logic                           s0_ends;
  logic                           s0_short;
  logic                           s0_long;
  logic                           s1_move;
  logic                           s1_valid_r;

  assign frame_bits = FRAME_BITS_W'(s0_r.cfg.frame_groups) * FRAME_BITS_W'(s0_r.cfg.group_bits);
  assign remain     = $signed({1'b0, s0_r.first ? frame_bits : bits_left_r}) - $signed(REMAIN_W'(s0_r.bits));

  // A beat that reaches the last bit of the frame ends its input. The length
  // is right only if the packet also ends in the byte of that bit.
  assign s0_drop    = !s0_r.first && drain_r;
  assign s0_ends    = (remain <= 0);
  assign s0_short   = s0_r.last && !s0_ends;
  assign s0_long    = s0_ends && (!s0_r.last || remain <= -8);
  assign s0_move    = s0_valid_r && (!run || s0_drop || !s1_valid_r || s1_move);  // flushed in a soft reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else if (s0_move) begin
      drain_r <= (s0_drop || s0_ends) && !s0_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_move && !s0_drop) bits_left_r <= s0_ends ? '0 : FRAME_BITS_W'(remain);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: checked beat
  // ---------------------------------------------------------------------------
  logic                        s1_first_r;
  logic                        s1_done_r;  // frame input complete with this beat
  logic                        s1_error_r;
  logic       [GROUP_BITS-1:0] s1_data_r;
  logic       [    BEAT_W-1:0] s1_bits_r;
  frame_cfg_t                  s1_cfg_r;
  logic                        s0_error;

  assign s0_error = s0_move && !s0_drop && (s0_short || s0_long);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      s1_valid_r <= 1'b0;
    end else if (s0_move && !s0_drop) begin
      s1_valid_r <= 1'b1;
    end else if (s1_move) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_move && !s0_drop) begin
      s1_first_r <= s0_r.first;
      s1_done_r  <= s0_ends || s0_r.last;
      s1_error_r <= s0_short || s0_long;
      s1_data_r  <= s0_r.data;
      s1_bits_r  <= s0_r.bits;
      s1_cfg_r   <= s0_r.cfg;
    end
  end

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  logic [STORE_BITS-1:0]               store_r;
  logic [    FILL_W-1:0]               fill_r;
  logic                                active_r;  // frame loaded, last group not issued
  logic                                done_r;  // frame input complete, zero fill allowed
  logic                                error_r;
  logic                                started_r;  // a group of the frame issued
  logic                                bypass_r;
  logic [       W_W-1:0]               weight_r;
  logic [    BEAT_W-1:0]               group_bits_r;
  logic [   FRAME_W-1:0]               groups_left_r;
  logic [     LANES-1:0][OFFSET_W-1:0] lane_offset_r;
  logic [         N-1:0]               index_mask_r;
  logic [  CREDIT_W-1:0]               credits_r;
  logic                                filling;
  logic                                issue;
  logic                                last_issue;
  logic [    FILL_W-1:0]               fill_after;
  logic [STORE_BITS-1:0]               rest;
  logic [STORE_BITS-1:0]               store_nxt;
  logic [    FILL_W-1:0]               fill_nxt;
  logic [    FILL_W-1:0]               group_bits;

  assign group_bits = FILL_W'(group_bits_r);
  assign filling = (reset_state_r == SR_FILL);

  // soft-reset fill groups follow only a frame that has issued a group
  assign issue = active_r && (credits_r != '0) && (filling ? started_r : (run && (fill_r >= group_bits || done_r)));
  assign last_issue = issue && (groups_left_r == FRAME_W'(1));

  always_comb begin
    rest       = store_r;
    fill_after = fill_r;
    if (issue) begin
      rest       = store_r >> group_bits_r;
      fill_after = (fill_r > group_bits) ? fill_r - group_bits : '0;
    end
  end

  // a new frame waits for the last group of the one before
  assign s1_move = s1_valid_r && run && (s1_first_r ? (!active_r || last_issue) : (fill_after <= FILL_W'(GROUP_BITS)));

  // Only the fill count feeds back into the append shift, so this is the
  // one loop of the gearbox that must close in a single cycle.
  always_comb begin
    store_nxt = rest;
    fill_nxt  = fill_after;
    if (s1_move && s1_first_r) begin
      store_nxt = STORE_BITS'(s1_data_r);
      fill_nxt  = FILL_W'(s1_bits_r);
    end else if (s1_move) begin
      store_nxt = rest | (STORE_BITS'(s1_data_r) << fill_after[BEAT_W-1:0]);
      fill_nxt  = fill_after + FILL_W'(s1_bits_r);
    end
  end

  always_ff @(posedge i_clk) begin
    store_r <= store_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r        <= '0;
      active_r      <= 1'b0;
      done_r        <= 1'b0;
      error_r       <= 1'b0;
      started_r     <= 1'b0;
      groups_left_r <= '0;
    end else if (s1_move && s1_first_r) begin
      fill_r        <= fill_nxt;
      active_r      <= 1'b1;
      done_r        <= s1_done_r;
      error_r       <= s1_error_r;
      started_r     <= 1'b0;
      groups_left_r <= s1_cfg_r.frame_groups;
    end else begin
      fill_r <= fill_nxt;
      if (last_issue || (filling && !started_r)) active_r <= 1'b0;
      if (issue) begin
        started_r     <= 1'b1;
        groups_left_r <= groups_left_r - FRAME_W'(1);
      end
      if (s1_move) begin
        done_r  <= done_r || s1_done_r;
        error_r <= error_r || s1_error_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move && s1_first_r) begin
      bypass_r     <= s1_cfg_r.bypass;
      weight_r     <= s1_cfg_r.weight;
      group_bits_r <= s1_cfg_r.group_bits;
      for (int j = 0; j < LANES; j++) lane_offset_r[j] <= OFFSET_W'(j) * OFFSET_W'(s1_cfg_r.k);
      for (int p = 0; p < N; p++) index_mask_r[p] <= (p < int'(s1_cfg_r.k));
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      credits_r <= credits_r - CREDIT_W'(issue) + CREDIT_W'(i_credit);
    end
  end

  // ---------------------------------------------------------------------------
  // Soft reset
  // ---------------------------------------------------------------------------
  reset_state_e reset_state_nxt;
  logic         all_back;

  assign all_back = (credits_r == CREDIT_W'(FIFO_DEPTH));

  always_comb begin
    reset_state_nxt = reset_state_r;
    unique case (reset_state_r)
      SR_RUN:     if (i_cfg.soft_reset) reset_state_nxt = SR_FILL;
      SR_FILL:    if (!active_r) reset_state_nxt = SR_WAIT;
      SR_WAIT:    if (all_back) reset_state_nxt = SR_CLEARED;
      SR_CLEARED: if (!i_cfg.soft_reset) reset_state_nxt = SR_RUN;
      default:    reset_state_nxt = SR_RUN;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state_r <= SR_RUN;
      o_cleared     <= 1'b0;
    end else begin
      reset_state_r <= reset_state_nxt;
      o_cleared     <= (reset_state_nxt == SR_CLEARED);
    end
  end

  // ---------------------------------------------------------------------------
  // Index cut and output register
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][N-1:0] lane_index;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_index[j] = N'(store_r[GROUP_BITS-1:0] >> lane_offset_r[j]) & index_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_evt   <= '0;
    end else begin
      o_valid          <= issue;
      o_evt.group      <= issue;
      o_evt.frame      <= last_issue;
      o_evt.len_error  <= s0_error;
      o_evt.reset_done <= (reset_state_r == SR_WAIT) && all_back;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_bypass          <= bypass_r;
      o_weight          <= weight_r;
      o_index           <= filling ? '0 : lane_index;
      o_tag.last        <= (groups_left_r == FRAME_W'(1));
      o_tag.frame_error <= (groups_left_r == FRAME_W'(1)) && (error_r || filling);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic [CREDIT_W:0] held_r;  // groups shown at o_valid, credit not yet back

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held_r + (CREDIT_W + 1)'(o_valid) - (CREDIT_W + 1)'(i_credit);
  end

  a_credit_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (CREDIT_W + 2)'(credits_r) + (CREDIT_W + 2)'(held_r) + (CREDIT_W + 2)'(o_valid) == (CREDIT_W + 2)'(FIFO_DEPTH));
  a_credit_return: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit |-> (credits_r != CREDIT_W'(FIFO_DEPTH)));
  a_issue_in_frame: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> active_r && (groups_left_r != '0) && (credits_r != '0));
  a_fill_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_r <= FILL_W'(STORE_BITS));
  a_append_in_frame: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_move && !s1_first_r) |-> active_r && !done_r);
  a_ready_in_reset: assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);
  a_ready_in_soft_reset: assert property (@(posedge i_clk) i_cfg.soft_reset |-> !o_tready);
  a_frame_groups: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_move && s1_first_r) |-> (s1_cfg_r.frame_groups != '0));

  // length errors, once per packet
  // The packet bytes are counted again at the handshake. An error found there
  // waits in stage 0 or the skid register until stage 0 reports it, and a
  // soft reset must not drop it.
  logic [FRAME_BITS_W-1:0] packet_bytes_r;
  logic [FRAME_BITS_W-1:0] packet_limit_r;
  logic                    packet_flagged_r;
  logic [FRAME_BITS_W-1:0] packet_bytes;
  logic [FRAME_BITS_W-1:0] packet_limit;
  logic                    packet_flagged;
  logic                    intake_error;
  logic [             1:0] errors_waiting_r;

  always_comb begin
    packet_limit   = in_packet_r ? packet_limit_r
                   : FRAME_BITS_W'((int'(i_cfg.frame_groups) * LANES * int'(i_cfg.k) + 7) / 8);
    packet_bytes   = (in_packet_r ? packet_bytes_r : '0) + FRAME_BITS_W'(i_tlast ? $countones(i_tkeep) : BYTES);
    packet_flagged = in_packet_r && packet_flagged_r;
    intake_error   = take && !packet_flagged
                   && (i_tlast ? (packet_bytes != packet_limit) : (packet_bytes >= packet_limit));
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      packet_bytes_r   <= packet_flagged ? packet_bytes_r : packet_bytes;
      packet_limit_r   <= packet_limit;
      packet_flagged_r <= packet_flagged || intake_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) errors_waiting_r <= '0;
    else errors_waiting_r <= errors_waiting_r + 2'(intake_error) - 2'(s0_error);
  end

  a_len_error_found: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s0_error |-> (errors_waiting_r != '0));
  a_len_error_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    errors_waiting_r <= 2'(s0_valid_r) + 2'(skid_valid_r));
  a_flushed_when_cleared: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (reset_state_r == SR_CLEARED) |-> !s0_valid_r && !skid_valid_r);
`endif
  // verilog_format: on

endmodule

// =============================================================================
// asb_frm_rx.sv : frame aligner, calendar and channel tagging
// =============================================================================

module asb_frm_rx
  import asb_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic     i_valid,
  input llr_bus_t i_llr,

  input map_e                 i_map,
  input logic [   NUM_CH-1:0] i_rx_rst,
  input logic [FRM_CFG_W-1:0] i_sync_thr,
  input logic [FRM_CFG_W-1:0] i_lock_cnt,
  input logic [FRM_CFG_W-1:0] i_unlock_cnt,

  output logic                  o_valid,
  output llr_bus_t              o_llr,
  output rx_tag_t               o_tag,
  output logic     [NUM_CH-1:0] o_locked,
  output logic     [NUM_CH-1:0] o_lof,
  output logic     [NUM_CH-1:0] o_lock
);

  // verilog_format: off
  localparam int OFF_W     = $clog2(SYMS);
  localparam int OH_SYMS   = (HAM_N + 64) / BITS_PER_SYM;
  localparam int NEXT_BITS = (OH_SYMS - 1) * BITS_PER_SYM;
  localparam int WIN_BITS  = LINE_BITS + NEXT_BITS;
  localparam int CMP_LAT   = 3;                          // compare stages before the lock stage
  localparam int DATA_LAT  = CMP_LAT + 1;
  localparam int ROT_LAT   = 2;
  localparam int LATENCY   = DATA_LAT + ROT_LAT;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  map_e                 map_r;
  logic [FRM_CFG_W-1:0] sync_thr_r;
  logic [FRM_CFG_W-1:0] lock_cnt_r;
  logic [FRM_CFG_W-1:0] unlock_cnt_r;
  logic [   NUM_CH-1:0] rx_rst_r;
  logic [   MAX_CH-1:0] search;

  // Loaded in every clock, reset included, so that a valid cycle in the first
  // clock after a reset is compared under the configured map and threshold.
  always_ff @(posedge i_clk) begin
    map_r        <= (NUM_CH == 1) ? MAP_1X400 : i_map;
    sync_thr_r   <= i_sync_thr;
    lock_cnt_r   <= i_lock_cnt;
    unlock_cnt_r <= i_unlock_cnt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_rst_r <= '0;
    end else begin
      rx_rst_r <= i_rx_rst;
    end
  end

  // ---------------------------------------------------------------------------
  // Hard-decision window: previous cycle and the head of the current one
  // ---------------------------------------------------------------------------
  logic [LINE_BITS-1:0] hard_cur;
  logic [LINE_BITS-1:0] hard_prev_r;
  logic [ WIN_BITS-1:0] window;

  for (genvar b = 0; b < LINE_BITS; b++) begin : g_hard
    assign hard_cur[b] = i_llr[b][LLR_W-1];
  end

  assign window = {hard_cur[NEXT_BITS-1:0], hard_prev_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_prev_r <= '0;
    end else if (i_valid) begin
      hard_prev_r <= hard_cur;
    end
  end

  // ---------------------------------------------------------------------------
  // Marker compare
  // ---------------------------------------------------------------------------
  // The compare's last stage uses the soft reset one cycle ahead of the lock
  // stage, so both see the same value as rx_rst_r.
  assign search = MAX_CH'(~i_rx_rst);

  logic             cmp_valid;
  logic [ SYMS-1:0] cmp_cand;
  ch_t  [ SYMS-1:0] cmp_cand_ch;
  logic             cmp_found;
  logic [OFF_W-1:0] cmp_off;
  ch_t              cmp_ch;

  asb_frm_rx_cmp u_cmp (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_valid),
    .i_hard    (window),
    .i_map     (map_r),
    .i_sync_thr(sync_thr_r),
    .i_search  (search),
    .o_valid   (cmp_valid),
    .o_cand    (cmp_cand),
    .o_cand_ch (cmp_cand_ch),
    .o_found   (cmp_found),
    .o_off     (cmp_off),
    .o_ch      (cmp_ch)
  );

  // ---------------------------------------------------------------------------
  // Lock machines and tag
  // ---------------------------------------------------------------------------
  logic                 lk_valid;
  logic    [ OFF_W-1:0] lk_rot;
  rx_tag_t              lk_tag;
  logic    [NUM_CH-1:0] lk_locked;
  logic    [NUM_CH-1:0] lk_lof;
  logic    [NUM_CH-1:0] lk_lock;

  asb_frm_rx_lock #(
    .NUM_CH(NUM_CH)
  ) u_lock (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (cmp_valid),
    .i_cand      (cmp_cand),
    .i_cand_ch   (cmp_cand_ch),
    .i_found     (cmp_found),
    .i_off       (cmp_off),
    .i_ch        (cmp_ch),
    .i_map       (map_r),
    .i_rx_rst    (rx_rst_r),
    .i_lock_cnt  (lock_cnt_r),
    .i_unlock_cnt(unlock_cnt_r),
    .o_valid     (lk_valid),
    .o_rot       (lk_rot),
    .o_tag       (lk_tag),
    .o_locked    (lk_locked),
    .o_lof       (lk_lof),
    .o_lock      (lk_lock)
  );

  // ---------------------------------------------------------------------------
  // LLR delay to the lock stage
  // ---------------------------------------------------------------------------
  // The rotation of an aligned cycle is known only after its own compare, so
  // the LLRs wait for it. The previous cycle is held at the end of the delay.
  llr_bus_t [DATA_LAT-1:0] llr_pipe_r;
  logic     [DATA_LAT-1:0] vld_pipe_r;
  llr_bus_t                llr_prev_r;

  always_ff @(posedge i_clk) begin
    llr_pipe_r[0] <= i_llr;
    for (int i = 1; i < DATA_LAT; i++) begin
      llr_pipe_r[i] <= llr_pipe_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_pipe_r <= '0;
      llr_prev_r <= '0;
    end else begin
      vld_pipe_r <= {vld_pipe_r[DATA_LAT-2:0], i_valid};
      if (vld_pipe_r[DATA_LAT-1]) begin
        llr_prev_r <= llr_pipe_r[DATA_LAT-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation
  // ---------------------------------------------------------------------------
  asb_frm_rx_rot u_rot (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(lk_valid),
    .i_prev (llr_prev_r),
    .i_cur  (llr_pipe_r[DATA_LAT-1]),
    .i_rot  (lk_rot),
    .o_valid(o_valid),
    .o_llr  (o_llr)
  );

  // ---------------------------------------------------------------------------
  // Tag and status delay to the output
  // ---------------------------------------------------------------------------
  rx_tag_t [ROT_LAT-1:0]             tag_pipe_r;
  logic    [ROT_LAT-1:0][NUM_CH-1:0] locked_pipe_r;
  logic    [ROT_LAT-1:0][NUM_CH-1:0] lof_pipe_r;
  logic    [ROT_LAT-1:0][NUM_CH-1:0] lock_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_pipe_r <= '0;
      lof_pipe_r    <= '0;
      lock_pipe_r   <= '0;
    end else begin
      locked_pipe_r <= {locked_pipe_r[ROT_LAT-2:0], lk_locked};
      lof_pipe_r    <= {lof_pipe_r[ROT_LAT-2:0], lk_lof};
      lock_pipe_r   <= {lock_pipe_r[ROT_LAT-2:0], lk_lock};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_pipe_r <= {tag_pipe_r[ROT_LAT-2:0], lk_tag};
  end

  assign o_tag    = tag_pipe_r[ROT_LAT-1];
  assign o_locked = locked_pipe_r[ROT_LAT-1];
  assign o_lof    = lof_pipe_r[ROT_LAT-1];
  assign o_lock   = lock_pipe_r[ROT_LAT-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_data_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_valid == vld_pipe_r[DATA_LAT-1]);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LATENCY));

  a_pulse_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lof | o_lock) != '0 |-> o_valid);
`endif

endmodule

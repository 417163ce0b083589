// =============================================================================
// asb_tx_ingress.sv : transmit stream intake, null-byte compaction
// =============================================================================

module asb_tx_ingress
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [NUM_CH-1:0] i_active,
  input logic [NUM_CH-1:0] i_room,

  // client stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [ LINE_BITS-1:0] i_tdata,
  input  logic [BEAT_BYTES-1:0] i_tkeep,
  input  logic [      CH_W-1:0] i_tdest,

  // per-channel events
  output logic [NUM_CH-1:0] o_accept,
  output logic [NUM_CH-1:0] o_discard,

  // compacted beat placed after the partial line of its channel
  output logic                   o_wr_valid,
  output logic [       CH_W-1:0] o_wr_ch,
  output logic [2*LINE_BITS-1:0] o_wr_win,
  output logic [      OFF_W-1:0] o_wr_fill,
  output logic [      CNT_W-1:0] o_wr_cnt
);

  localparam int BYTES = BEAT_BYTES;
  localparam int GROUP_BYTES = 16;  // bytes per popcount group
  localparam int GROUPS = BYTES / GROUP_BYTES;
  localparam int LOCAL_W = 4;
  localparam int GROUP_CNT_W = 5;
  localparam int NULLS_W = 8;  // nulls before a byte, 0..159
  localparam int LOW_STAGES = 3;  // shift stages in the second cycle

  // ---------------------------------------------------------------------------
  // Accept or discard
  // ---------------------------------------------------------------------------
  logic dest_live;
  logic dest_room;
  logic take;

  always_comb begin
    dest_live = 1'b0;
    dest_room = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_tdest == CH_W'(c)) begin
        dest_live = i_active[c];
        dest_room = i_room[c];
      end
    end
  end

  // TREADY is gated by the reset input itself, so that no beat is taken at
  // an edge that resets the buffers behind the port, the first one included.
  assign o_tready = i_rst_n && (!dest_live || dest_room);
  assign take     = i_tvalid && o_tready && dest_live;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) o_accept[c] = take && (i_tdest == CH_W'(c));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_discard <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        o_discard[c] <= i_tvalid && !dest_live && (i_tdest == CH_W'(c));
      end
    end
  end

  // a beat in flight dies with its channel
  function automatic logic alive(logic [CH_W-1:0] ch, logic [NUM_CH-1:0] active);
    alive = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ch == CH_W'(c)) alive = active[c];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: input register
  // ---------------------------------------------------------------------------
  logic                 s0_valid_r;
  logic [     CH_W-1:0] s0_ch_r;
  logic [LINE_BITS-1:0] s0_data_r;
  logic [    BYTES-1:0] s0_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s0_ch_r   <= i_tdest;
      s0_data_r <= i_tdata;
      s0_keep_r <= i_tkeep;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: null counts per group and within each group
  // ---------------------------------------------------------------------------
  logic [ BYTES-1:0][    LOCAL_W-1:0] local_nulls;
  logic [GROUPS-1:0][GROUP_CNT_W-1:0] group_nulls;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_CNT_W-1:0] run;
      run = '0;
      for (int b = 0; b < GROUP_BYTES; b++) begin
        local_nulls[g*GROUP_BYTES+b] = LOCAL_W'(run);
        run                          = run + GROUP_CNT_W'(!s0_keep_r[g*GROUP_BYTES+b]);
      end
      group_nulls[g] = run;
    end
  end

  logic                                  s1_valid_r;
  logic [     CH_W-1:0]                  s1_ch_r;
  logic [LINE_BITS-1:0]                  s1_data_r;
  logic [    BYTES-1:0]                  s1_keep_r;
  logic [    BYTES-1:0][    LOCAL_W-1:0] s1_local_nulls_r;
  logic [   GROUPS-1:0][GROUP_CNT_W-1:0] s1_group_nulls_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r && alive(s0_ch_r, i_active);
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ch_r          <= s0_ch_r;
    s1_data_r        <= s0_data_r;
    s1_keep_r        <= s0_keep_r;
    s1_local_nulls_r <= local_nulls;
    s1_group_nulls_r <= group_nulls;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: nulls before each byte, first compaction stages
  //
  // Each kept byte moves down by the number of nulls before it, one binary
  // digit per stage starting from the least significant. Kept bytes never
  // collide on this order, so each stage is a 2:1 mux per position.
  // ---------------------------------------------------------------------------
  logic [ GROUPS-1:0][NULLS_W-1:0] group_base;
  logic [  BYTES-1:0][NULLS_W-1:0] nulls_before;
  logic [NULLS_W-1:0]              nulls;

  // prefix sums over the groups, log depth
  always_comb begin
    logic [GROUPS-1:0][NULLS_W-1:0] sum;
    for (int g = 0; g < GROUPS; g++) sum[g] = NULLS_W'(s1_group_nulls_r[g]);
    for (int d = 1; d < GROUPS; d = d * 2) begin
      for (int g = GROUPS - 1; g >= d; g--) sum[g] = sum[g] + sum[g-d];
    end
    for (int g = 0; g < GROUPS; g++) group_base[g] = (g == 0) ? '0 : sum[g-1];
    nulls = sum[GROUPS-1];
    for (int i = 0; i < BYTES; i++) nulls_before[i] = group_base[i/GROUP_BYTES] + NULLS_W'(s1_local_nulls_r[i]);
  end

  typedef struct packed {
    logic               valid;
    logic [NULLS_W-1:0] shift;
    logic [7:0]         data;
  } element_t;

  function automatic element_t [BYTES-1:0] compact_stage(element_t [BYTES-1:0] elements, int k);
    for (int q = 0; q < BYTES; q++) begin
      compact_stage[q] = '0;
      if ((q + (1 << k) < BYTES) && elements[q+(1<<k)].valid && elements[q+(1<<k)].shift[k]) begin
        compact_stage[q] = elements[q+(1<<k)];
      end else if (elements[q].valid && !elements[q].shift[k]) begin
        compact_stage[q] = elements[q];
      end
    end
  endfunction

  element_t [BYTES-1:0] low_elements;

  always_comb begin
    element_t [BYTES-1:0] elements;
    for (int i = 0; i < BYTES; i++) begin
      elements[i].valid = s1_keep_r[i];
      elements[i].shift = nulls_before[i];
      elements[i].data  = s1_data_r[8*i +: 8];
    end
    for (int k = 0; k < LOW_STAGES; k++) elements = compact_stage(elements, k);
    low_elements = elements;
  end

  logic                 s2_valid_r;
  logic     [ CH_W-1:0] s2_ch_r;
  element_t [BYTES-1:0] s2_elements_r;
  logic     [CNT_W-1:0] s2_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && alive(s1_ch_r, i_active);
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ch_r       <= s1_ch_r;
    s2_elements_r <= low_elements;
    s2_cnt_r      <= CNT_W'(BYTES) - nulls;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: remaining compaction stages
  // ---------------------------------------------------------------------------
  logic [LINE_BITS-1:0] packed_data;

  always_comb begin
    element_t [BYTES-1:0] elements;
    elements = s2_elements_r;
    for (int k = LOW_STAGES; k < NULLS_W; k++) elements = compact_stage(elements, k);
    for (int i = 0; i < BYTES; i++) packed_data[8*i +: 8] = elements[i].valid ? elements[i].data : 8'h00;
  end

  logic                 s3_valid_r;
  logic [     CH_W-1:0] s3_ch_r;
  logic [LINE_BITS-1:0] s3_data_r;
  logic [    CNT_W-1:0] s3_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && alive(s2_ch_r, i_active);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ch_r   <= s2_ch_r;
    s3_data_r <= packed_data;
    s3_cnt_r  <= s2_cnt_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: place after the channel's partial line
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][OFF_W-1:0] fill_r;
  logic [ OFF_W-1:0]            fill_cur;
  logic [   OFF_W:0]            fill_sum;
  logic                         s3_live;

  always_comb begin
    fill_cur = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (s3_ch_r == CH_W'(c)) fill_cur = fill_r[c];
    end
  end

  assign s3_live  = s3_valid_r && alive(s3_ch_r, i_active);
  assign fill_sum = {1'b0, fill_cur} + (OFF_W + 1)'(s3_cnt_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (!i_active[c]) begin
          fill_r[c] <= '0;
        end else if (s3_live && (s3_ch_r == CH_W'(c))) begin
          fill_r[c] <= (fill_sum >= (OFF_W + 1)'(BYTES)) ? OFF_W'(fill_sum - (OFF_W + 1)'(BYTES)) : fill_sum[OFF_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
    end else begin
      o_wr_valid <= s3_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_live) begin
      o_wr_ch   <= s3_ch_r;
      o_wr_win  <= (2 * LINE_BITS)'(s3_data_r) << {fill_cur, 3'b000};
      o_wr_fill <= fill_cur;
      o_wr_cnt  <= s3_cnt_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_count_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_cnt_r <= CNT_W'(BYTES)));
  a_discard_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tvalid && !dest_live) |-> o_tready);
  a_ready_in_reset: assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);
`endif
  // verilog_format: on

endmodule

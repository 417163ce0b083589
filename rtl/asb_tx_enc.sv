// =============================================================================
// asb_tx_enc.sv : per-channel staircase encoder
// =============================================================================

module asb_tx_enc
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int LANES      = 3,
  parameter int SLICE_COLS = REM_COLS,
  // Fewer slices than the row holds is a layout-size build only: the columns
  // past the last slice then add nothing to the parity of the next block.
  parameter int REM_SLICES = ROW_BITS / SLICE_COLS
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_active,

  // rows from the framer
  input logic                               i_valid,
  input logic [    LANES-1:0]               i_lane_valid,
  input logic [    LANES-1:0][ROW_INFO-1:0] i_info,
  input logic                               i_blk_first,
  input logic                               i_blk_last,
  input logic                               i_grp_slot,
  input logic [GRP_OFF_W-1:0]               i_grp_off,
  input logic                               i_grp_last,
  input rem_t                               i_term,

  // group buffer
  input  logic [          1:0]               i_slot_free,
  output logic                               o_stall,
  output logic                               o_wr,
  output logic                               o_wr_slot,
  output logic [GRP_OFF_W-1:0]               o_wr_off,
  output logic [    LANES-1:0]               o_wr_lane_valid,
  output logic [    LANES-1:0][ROW_BITS-1:0] o_wr_rows,
  output logic                               o_wr_last
);

  localparam int SLICES = ROW_BITS / SLICE_COLS;

  // ---------------------------------------------------------------------------
  // Stage 2: row remainders and column terms per lane
  // ---------------------------------------------------------------------------
  rem_t [LANES-1:0] row_rem;
  rem_t [LANES-1:0] term;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < ROW_PAR; i++) row_rem[l][i] = ^(i_info[l] & ROW_REM_MASK[i]);
    end
  end

  always_comb begin
    rem_t t;
    t = i_term;
    for (int l = 0; l < LANES; l++) begin
      term[l] = t;
      t       = rem_div_x(t);
    end
  end

  logic                               s3_valid_r;
  logic [    LANES-1:0]               s3_lane_valid_r;
  logic [    LANES-1:0][ROW_INFO-1:0] s3_info_r;
  rem_t [    LANES-1:0]               s3_rem_r;
  rem_t [    LANES-1:0]               s3_term_r;
  logic [  CHUNK_W-1:0]               s3_chunk_r;
  logic                               s3_blk_first_r;
  logic                               s3_blk_last_r;
  logic                               s3_grp_slot_r;
  logic [GRP_OFF_W-1:0]               s3_grp_off_r;
  logic                               s3_grp_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      s3_valid_r <= 1'b0;
    end else if (!o_stall) begin
      s3_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!o_stall) begin
      s3_lane_valid_r <= i_lane_valid;
      s3_info_r       <= i_info;
      s3_rem_r        <= row_rem;
      s3_term_r       <= term;
      s3_chunk_r      <= CHUNK_W'($countones(i_lane_valid));
      s3_blk_first_r  <= i_blk_first;
      s3_blk_last_r   <= i_blk_last;
      s3_grp_slot_r   <= i_grp_slot;
      s3_grp_off_r    <= i_grp_off;
      s3_grp_last_r   <= i_grp_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: parity, column remainders, group write
  // ---------------------------------------------------------------------------
  logic en;
  logic prev_zero_r;  // previous block is the zero block

  assign o_stall = s3_valid_r && !i_slot_free[s3_grp_slot_r];
  assign en      = s3_valid_r && !o_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      prev_zero_r <= 1'b1;
    end else if (en && s3_blk_last_r) begin
      prev_zero_r <= 1'b0;
    end
  end

  rem_t [REM_SLICES:0][LANES-1:0] head;
  logic [LANES-1:0][ROW_BITS-1:0] rows;

  assign head[REM_SLICES] = '0;

  // parity column 480 + i holds the coefficient of x^(29 - i)
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rem_t parity;
      parity = s3_rem_r[l] ^ (prev_zero_r ? '0 : head[0][l]);
      rows[l][ROW_INFO-1:0] = s3_info_r[l];
      for (int i = 0; i < ROW_PAR; i++) rows[l][ROW_INFO+i] = parity[ROW_PAR-1-i];
    end
  end

  for (genvar s = 0; s < REM_SLICES; s++) begin : g_slice
    logic [LANES-1:0][SLICE_COLS-1:0] bits;

    always_comb begin
      for (int l = 0; l < LANES; l++) bits[l] = rows[l][s*SLICE_COLS +: SLICE_COLS];
    end

    asb_tx_rem #(
      .COLS (SLICE_COLS),
      .LANES(LANES)
    ) u_rem (
      .i_clk       (i_clk),
      .i_en        (en),
      .i_first     (s3_blk_first_r),
      .i_last      (s3_blk_last_r),
      .i_chunk     (s3_chunk_r),
      .i_lane_valid(s3_lane_valid_r),
      .i_bits      (bits),
      .i_term      (s3_term_r),
      .i_next_head (head[s+1]),
      .o_head      (head[s])
    );
  end

  assign o_wr            = en;
  assign o_wr_slot       = s3_grp_slot_r;
  assign o_wr_off        = s3_grp_off_r;
  assign o_wr_lane_valid = s3_lane_valid_r;
  assign o_wr_rows       = rows;
  assign o_wr_last       = s3_grp_last_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    if (SLICES * SLICE_COLS != ROW_BITS) $error("slice width must divide the row");
    if (REM_SLICES < 1 || REM_SLICES > SLICES) $error("remainder slices out of range");
  end

  a_lanes_first: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    s3_valid_r |-> s3_lane_valid_r[0]);
  a_group_fit: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    s3_valid_r |-> ((4'(s3_grp_off_r) + 4'(s3_chunk_r)) <= 4'(GRP_ROWS)));

  // the remainder slices have no reset, so their chunk is checked here
  a_chunk: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    en |-> (s3_chunk_r != '0));
`endif

  if (LANES > 1) begin : g_a_prefix
`ifndef SYNTHESIS
    a_lanes_prefix: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
      s3_valid_r |-> ((s3_lane_valid_r[LANES-1:1] & ~s3_lane_valid_r[LANES-2:0]) == '0));
`endif
  end
  // verilog_format: on

endmodule

// =============================================================================
// asb_tx_frm.sv : per-channel framer, overhead insertion and scrambler
// =============================================================================

module asb_tx_frm
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int CH    = 0,
  parameter int LANES = 3,
  parameter int AVL_W = 12,
  parameter int WIN_W = LANES * ROW_INFO,
  parameter int START = 480
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_active,
  input map_e i_map,
  input logic i_stall,

  // client buffer
  input  logic [ AVL_W-1:0] i_avail,
  input  logic [ WIN_W-1:0] i_win,
  output logic              o_take,
  output logic [WOFF_W-1:0] o_take_words,

  // rows towards the encoder
  output logic                           o_valid,
  output logic [LANES-1:0]               o_lane_valid,
  output logic [LANES-1:0][ROW_INFO-1:0] o_info,
  output logic                           o_blk_first,
  output logic                           o_blk_last,
  output logic                           o_grp_slot,
  output logic [      2:0]               o_grp_off,
  output logic                           o_grp_last,
  output rem_t                           o_term,

  output logic o_underrun
);

  // ---------------------------------------------------------------------------
  // Row position
  // ---------------------------------------------------------------------------
  logic [SF_ROW_W-1:0] sf_row_r;  // row in superframe
  logic [   ROW_W-1:0] blk_row_r;  // row in block
  logic [         2:0] grp_off_r;  // row in row group
  logic                grp_slot_r;  // group buffer slot
  rem_t                term_r;  // x^(1019 - blk_row) mod g
  logic                seen_r;  // a row with client bytes built since start
  logic                run_r;  // rows are being built
  logic [         7:0] wait_r;  // cycles waiting for the first data

  // ---------------------------------------------------------------------------
  // Chunk of rows for this cycle, never across a row group or a block
  // ---------------------------------------------------------------------------
  logic [ CHUNK_W-1:0] chunk;

  always_comb begin
    chunk = CHUNK_W'(LANES);
    if ((3'(GRP_ROWS) - grp_off_r) < 3'(chunk)) chunk = CHUNK_W'(3'(GRP_ROWS) - grp_off_r);
    if ((ROW_W'(BLK_ROWS) - blk_row_r) < ROW_W'(chunk)) chunk = CHUNK_W'(ROW_W'(BLK_ROWS) - blk_row_r);
  end

  // ---------------------------------------------------------------------------
  // Underrun rule: a row takes its whole size or zero bytes
  // ---------------------------------------------------------------------------
  logic [ LANES-1:0]               lane_valid;
  logic [ LANES-1:0]               lane_data;
  logic [ LANES-1:0][  WOFF_W-1:0] lane_off;
  logic [ LANES-1:0][ROW_INFO-1:0] lane_client;
  logic [WOFF_W-1:0]               take_words;

  always_comb begin
    logic [WOFF_W-1:0] offset;
    offset     = '0;
    take_words = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_valid[l] = CHUNK_W'(l) < chunk;
      lane_off[l] = offset;
      offset = offset + ((sf_row_r + SF_ROW_W'(l) < SF_ROW_W'(OH_ROWS)) ? WOFF_W'(OH_ROW_WORDS) : WOFF_W'(ROW_WORDS));
      lane_data[l] = lane_valid[l] && (i_avail >= AVL_W'({offset, 2'b00}));
      if (lane_data[l]) take_words = offset;
      lane_client[l] = lane_data[l] ? ROW_INFO'(i_win >> {lane_off[l], 5'b00000}) : '0;
    end
  end

  logic issue;
  logic any_zero;

  assign issue        = i_active && run_r && !i_stall;
  assign any_zero     = |(lane_valid & ~lane_data);
  assign o_take       = issue && lane_data[0];
  assign o_take_words = take_words;

  // ---------------------------------------------------------------------------
  // Position update
  // ---------------------------------------------------------------------------
  rem_t term_next;

  // term of the row after the chunk
  always_comb begin
    rem_t term;
    term      = term_r;
    term_next = term_r;
    for (int l = 1; l <= LANES; l++) begin
      term = rem_div_x(term);
      if (chunk == CHUNK_W'(l)) term_next = term;
    end
  end

  logic [   ROW_W-1:0] blk_row_sum;
  logic [         2:0] grp_off_sum;
  logic [SF_ROW_W-1:0] sf_row_sum;

  assign blk_row_sum = blk_row_r + ROW_W'(chunk);
  assign grp_off_sum = grp_off_r + 3'(chunk);
  assign sf_row_sum  = sf_row_r + SF_ROW_W'(chunk);

  // The first row is built once the buffer holds what the framer runs ahead
  // (two row groups and the pipeline), or after 255 cycles without it so an
  // idle client still gets a framed line. Zero rows are counted as underrun
  // from the cycle that builds the first row with client bytes, that cycle
  // included; zero rows before it are idle fill.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      sf_row_r   <= '0;
      blk_row_r  <= '0;
      grp_off_r  <= '0;
      grp_slot_r <= 1'b0;
      term_r     <= COL_TERM0;
      seen_r     <= 1'b0;
      run_r      <= 1'b0;
      wait_r     <= '0;
      o_underrun <= 1'b0;
    end else begin
      wait_r <= wait_r + 8'(!run_r);
      if ((i_avail >= AVL_W'(START)) || (wait_r == '1)) run_r <= 1'b1;
      o_underrun <= issue && any_zero && (seen_r || lane_data[0]);
      if (issue) begin
        sf_row_r   <= (sf_row_sum == SF_ROW_W'(SF_ROWS)) ? '0 : sf_row_sum;
        blk_row_r  <= (blk_row_sum == ROW_W'(BLK_ROWS)) ? '0 : blk_row_sum;
        grp_off_r  <= (grp_off_sum == 3'(GRP_ROWS)) ? 3'd0 : grp_off_sum;
        grp_slot_r <= grp_slot_r ^ (grp_off_sum == 3'(GRP_ROWS));
        term_r     <= (blk_row_sum == ROW_W'(BLK_ROWS)) ? COL_TERM0 : term_next;
        seen_r     <= seen_r || lane_data[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------
  logic                           s1_valid_r;
  logic [LANES-1:0]               s1_lane_valid_r;
  logic [LANES-1:0][ROW_INFO-1:0] s1_client_r;
  logic [LANES-1:0][SF_ROW_W-1:0] s1_sf_row_r;
  logic                           s1_blk_first_r;
  logic                           s1_blk_last_r;
  logic                           s1_grp_slot_r;
  logic [      2:0]               s1_grp_off_r;
  logic                           s1_grp_last_r;
  rem_t                           s1_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      s1_valid_r <= 1'b0;
    end else if (!i_stall) begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      s1_lane_valid_r <= lane_valid;
      s1_client_r     <= lane_client;
      for (int l = 0; l < LANES; l++) s1_sf_row_r[l] <= sf_row_r + SF_ROW_W'(l);
      s1_blk_first_r <= (blk_row_r == '0);
      s1_blk_last_r  <= (blk_row_sum == ROW_W'(BLK_ROWS));
      s1_grp_slot_r  <= grp_slot_r;
      s1_grp_off_r   <= grp_off_r;
      s1_grp_last_r  <= (grp_off_sum == 3'(GRP_ROWS));
      s1_term_r      <= term_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Overhead and scrambling
  // ---------------------------------------------------------------------------
  localparam logic [1:0] CH_BITS = 2'(CH);

  logic [1:0] map_bits;
  logic [7:0] descriptor;

  assign map_bits   = i_map;
  assign descriptor = {~CH_BITS, ~map_bits, CH_BITS, map_bits};

  logic [LANES-1:0][ROW_INFO-1:0] info;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [ROW_INFO-1:0] scramble;
      logic [        15:0] marker;
      logic                overhead;

      scramble = SCR_BASE;
      for (int b = 0; b < SF_ROW_W; b++) begin
        if (s1_sf_row_r[l][b]) scramble = scramble ^ SCR_BASIS[b];
      end

      overhead = s1_sf_row_r[l] < SF_ROW_W'(OH_ROWS);
      marker   = 16'(FRAME_MARKER >> {s1_sf_row_r[l][1:0], 4'b0000});

      if (overhead) begin
        for (int m = 0; m < OH_PER_ROW / 2; m++) begin
          info[l][OH_GROUP*m]     = marker[m];
          info[l][OH_GROUP*m + 1] = descriptor[m % 8];
          for (int t = 0; t < OH_GROUP_DATA; t++) begin
            info[l][OH_GROUP*m + 2 + t] = s1_client_r[l][OH_GROUP_DATA*m + t] ^ scramble[OH_GROUP*m + 2 + t];
          end
        end
      end else begin
        info[l] = s1_client_r[l] ^ scramble;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      o_valid <= 1'b0;
    end else if (!i_stall) begin
      o_valid <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      o_lane_valid <= s1_lane_valid_r;
      o_info       <= info;
      o_blk_first  <= s1_blk_first_r;
      o_blk_last   <= s1_blk_last_r;
      o_grp_slot   <= s1_grp_slot_r;
      o_grp_off    <= s1_grp_off_r;
      o_grp_last   <= s1_grp_last_r;
      o_term       <= s1_term_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_row_range: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    (sf_row_r < SF_ROW_W'(SF_ROWS)) && (blk_row_r < ROW_W'(BLK_ROWS)) && (grp_off_r < 3'(GRP_ROWS)));
  a_chunk_range: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    chunk != '0);
`endif

  if (LANES > 1) begin : g_a_prefix
`ifndef SYNTHESIS
    a_data_first: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
      (lane_data[LANES-1:1] & ~lane_data[LANES-2:0]) == '0);
`endif
  end
  // verilog_format: on

endmodule

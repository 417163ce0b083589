// =============================================================================
// asb_blk_mem.sv : window data and toggle memories
// =============================================================================

module asb_blk_mem
  import asb_pkg::*;
  import asb_syn_pkg::*;
#(
  parameter int NUM_CH           = MAX_CH,
  parameter int BUILT_DATA_BANKS = 15,
  parameter int BUILT_TOG_BANKS  = BANKS
) (
  input logic i_clk,
  input logic i_rst_n,

  // arrival row operations
  input logic                                      i_arr_tick,
  input ch_t                                       i_arr_ch,
  input logic    [       SLOT_W-1:0]               i_arr_slot,
  input logic    [MAX_ROWS_TICK-1:0]               i_arr_row_valid,
  input logic    [MAX_ROWS_TICK-1:0][   ROW_W-1:0] i_arr_row,
  input logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_arr_data,
  input logic    [MAX_ROWS_TICK-1:0]               i_arr_wr,
  input logic    [MAX_ROWS_TICK-1:0]               i_arr_rd,
  input rd_tag_t                                   i_arr_tag,

  // readout
  output logic                                      o_rd_tick,
  output ch_t                                       o_rd_ch,
  output logic    [MAX_ROWS_TICK-1:0]               o_rd_valid,
  output logic    [MAX_ROWS_TICK-1:0][   ROW_W-1:0] o_rd_row,
  output logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] o_rd_data,
  output logic    [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] o_rd_tog,
  output rd_tag_t                                   o_rd_tag,

  // toggle read-modify-write, one request per channel and bank
  input  logic [NUM_CH-1:0][BANKS-1:0]               i_tog_valid,
  output logic [NUM_CH-1:0][BANKS-1:0]               o_tog_ready,
  input  logic [NUM_CH-1:0][BANKS-1:0][  SLOT_W-1:0] i_tog_slot,
  input  logic [NUM_CH-1:0][BANKS-1:0][ CW_HI_W-1:0] i_tog_hi,
  input  logic [NUM_CH-1:0][BANKS-1:0][ROW_BITS-1:0] i_tog_mask
);

  // The rows of one tick and of the tick before it are at most six consecutive
  // rows of one channel, so banking by row modulo 15 keeps the reads of a tick
  // and the writes of the tick before apart. 510 is a multiple of 15, so the
  // same holds across a block boundary.
  // verilog_format: off
  localparam int DBANKS   = 15;
  localparam int DROWS    = BLK_ROWS / DBANKS;             // 34
  localparam int DDEPTH   = WIN_SLOTS * DROWS;             // 238
  localparam int DAW      = $clog2(DDEPTH);
  localparam int DBANK_W  = $clog2(DBANKS);
  localparam int LANES    = MAX_ROWS_TICK;
  localparam int LANE_W   = 2;
  // verilog_format: on

  // Lanes carry consecutive rows, so lane k holds row class (row % 3) = (rot + k) % 3.
  // Both bank counts are multiples of 3, so each bank serves exactly one class.
  function automatic logic [LANE_W-1:0] mod3_add(logic [LANE_W-1:0] a, logic [LANE_W-1:0] b);
    logic [LANE_W:0] v;
    v = (LANE_W + 1)'(a) + (LANE_W + 1)'(b);
    if (v >= (LANE_W + 1)'(LANES)) v = v - (LANE_W + 1)'(LANES);
    if (v >= (LANE_W + 1)'(LANES)) v = v - (LANE_W + 1)'(LANES);
    mod3_add = v[LANE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int ROW_SPAN = 1 << ROW_W;
  localparam int Q15_W    = $clog2(DROWS);
  // verilog_format: on

  typedef struct packed {
    logic [DBANK_W-1:0]   dbank;
    logic [Q15_W-1:0]     q15;
    logic [CW_BANK_W-1:0] tbank;
    logic [CW_HI_W-1:0]   thi;
  } row_loc_t;

  // The row index comes from an input port late in the cycle, so its banks
  // and indexes are read from a constant table rather than computed with the
  // multiply-and-shift divisions.
  function automatic row_loc_t [ROW_SPAN-1:0] row_loc_table();
    for (int r = 0; r < ROW_SPAN; r++) begin
      row_loc_table[r].dbank = DBANK_W'(r % DBANKS);
      row_loc_table[r].q15   = Q15_W'(r / DBANKS);
      row_loc_table[r].tbank = CW_BANK_W'(r % BANKS);
      row_loc_table[r].thi   = CW_HI_W'(r / BANKS);
    end
  endfunction

  localparam row_loc_t [ROW_SPAN-1:0] ROW_LOC = row_loc_table();

  logic [ LANES-1:0][  DBANK_W-1:0] lane_dbank;
  logic [ LANES-1:0][      DAW-1:0] lane_daddr;
  logic [ LANES-1:0][CW_BANK_W-1:0] lane_tbank;
  logic [ LANES-1:0][  CW_HI_W-1:0] lane_thi;
  logic [ LANES-1:0][    Q15_W-1:0] lane_q15;
  logic [LANE_W-1:0]                rot;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_q15[k]   = ROW_LOC[i_arr_row[k]].q15;
      lane_dbank[k] = ROW_LOC[i_arr_row[k]].dbank;
      lane_daddr[k] = DAW'(i_arr_slot) * DAW'(DROWS) + DAW'(lane_q15[k]);
      lane_thi[k]   = ROW_LOC[i_arr_row[k]].thi;
      lane_tbank[k] = ROW_LOC[i_arr_row[k]].tbank;
    end
    unique case (lane_dbank[0])
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12:  rot = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13: rot = 2'd1;
      default:                        rot = 2'd2;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Class order
  // ---------------------------------------------------------------------------
  logic [ LANES-1:0][     DAW-1:0] cls_daddr;
  logic [ LANES-1:0][ CW_HI_W-1:0] cls_thi;
  logic [ LANES-1:0][ROW_BITS-1:0] cls_data;
  logic [DBANKS-1:0]               drd_oh;
  logic [DBANKS-1:0]               dwr_oh;
  logic [ BANKS-1:0]               trd_oh;
  logic [ BANKS-1:0]               twr_oh;

  always_comb begin
    cls_daddr = '0;
    cls_thi   = '0;
    cls_data  = '0;
    drd_oh    = '0;
    dwr_oh    = '0;
    trd_oh    = '0;
    twr_oh    = '0;
    for (int s = 0; s < LANES; s++) begin
      for (int k = 0; k < LANES; k++) begin
        if (mod3_add(rot, LANE_W'(k)) == LANE_W'(s)) begin
          cls_daddr[s] = lane_daddr[k];
          cls_thi[s]   = lane_thi[k];
          cls_data[s]  = i_arr_data[k];
        end
      end
    end
    for (int k = 0; k < LANES; k++) begin
      if (i_arr_tick && i_arr_row_valid[k] && i_arr_rd[k]) begin
        drd_oh[lane_dbank[k]] = 1'b1;
        trd_oh[lane_tbank[k]] = 1'b1;
      end
      if (i_arr_tick && i_arr_row_valid[k] && i_arr_wr[k]) begin
        dwr_oh[lane_dbank[k]] = 1'b1;
        twr_oh[lane_tbank[k]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: reads; stage B: writes of the same tick
  // ---------------------------------------------------------------------------
  logic                               a_tick_r;
  ch_t                                a_ch_r;
  logic    [SLOT_W-1:0]               a_slot_r;
  logic    [ LANES-1:0]               a_valid_r;
  logic    [ LANES-1:0][   ROW_W-1:0] a_row_r;
  rd_tag_t                            a_tag_r;
  logic    [LANE_W-1:0]               a_rot_r;
  logic    [ LANES-1:0][     DAW-1:0] a_cls_daddr_r;
  logic    [ LANES-1:0][ CW_HI_W-1:0] a_cls_thi_r;
  logic    [ LANES-1:0][ROW_BITS-1:0] a_cls_data_r;
  logic    [DBANKS-1:0]               a_drd_r;
  logic    [DBANKS-1:0]               a_dwr_r;
  logic    [ BANKS-1:0]               a_trd_r;
  logic    [ BANKS-1:0]               a_twr_r;

  always_ff @(posedge i_clk) begin
    a_ch_r        <= i_arr_ch;
    a_slot_r      <= i_arr_slot;
    a_row_r       <= i_arr_row;
    a_tag_r       <= i_arr_tag;
    a_rot_r       <= rot;
    a_cls_daddr_r <= cls_daddr;
    a_cls_thi_r   <= cls_thi;
    a_cls_data_r  <= cls_data;
    if (!i_rst_n) begin
      a_tick_r  <= 1'b0;
      a_valid_r <= '0;
      a_drd_r   <= '0;
      a_dwr_r   <= '0;
      a_trd_r   <= '0;
      a_twr_r   <= '0;
    end else begin
      a_tick_r  <= i_arr_tick;
      a_valid_r <= i_arr_tick ? (i_arr_row_valid & i_arr_rd) : '0;
      a_drd_r   <= drd_oh;
      a_dwr_r   <= dwr_oh;
      a_trd_r   <= trd_oh;
      a_twr_r   <= twr_oh;
    end
  end

  logic                               b_tick_r;
  ch_t                                b_ch_r;
  logic    [SLOT_W-1:0]               b_slot_r;
  logic    [ LANES-1:0]               b_valid_r;
  logic    [ LANES-1:0][   ROW_W-1:0] b_row_r;
  rd_tag_t                            b_tag_r;
  logic    [LANE_W-1:0]               b_rot_r;
  logic    [ LANES-1:0][     DAW-1:0] b_cls_daddr_r;
  logic    [ LANES-1:0][ CW_HI_W-1:0] b_cls_thi_r;
  logic    [ LANES-1:0][ROW_BITS-1:0] b_cls_data_r;
  logic    [DBANKS-1:0]               b_drd_r;
  logic    [DBANKS-1:0]               b_dwr_r;
  logic    [ BANKS-1:0]               b_trd_r;
  logic    [ BANKS-1:0]               b_twr_r;

  always_ff @(posedge i_clk) begin
    b_ch_r        <= a_ch_r;
    b_slot_r      <= a_slot_r;
    b_row_r       <= a_row_r;
    b_tag_r       <= a_tag_r;
    b_rot_r       <= a_rot_r;
    b_cls_daddr_r <= a_cls_daddr_r;
    b_cls_thi_r   <= a_cls_thi_r;
    b_cls_data_r  <= a_cls_data_r;
    if (!i_rst_n) begin
      b_tick_r  <= 1'b0;
      b_valid_r <= '0;
      b_drd_r   <= '0;
      b_dwr_r   <= '0;
      b_trd_r   <= '0;
      b_twr_r   <= '0;
    end else begin
      b_tick_r  <= a_tick_r;
      b_valid_r <= a_valid_r;
      b_drd_r   <= a_drd_r;
      b_dwr_r   <= a_dwr_r;
      b_trd_r   <= a_trd_r;
      b_twr_r   <= a_twr_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Data memory, per channel and bank
  // ---------------------------------------------------------------------------
  logic [ROW_BITS-1:0] dram_rdata[NUM_CH][DBANKS];
  logic [NUM_CH-1:0][DBANKS-1:0] dram_rd;
  logic [NUM_CH-1:0][DBANKS-1:0] dram_wr;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_dch
    for (genvar b = 0; b < BUILT_DATA_BANKS; b++) begin : g_dbank
      assign dram_rd[c][b] = a_drd_r[b] && (a_ch_r == ch_t'(c));
      assign dram_wr[c][b] = b_dwr_r[b] && (b_ch_r == ch_t'(c));

      asb_ram_sp #(
        .DEPTH(DDEPTH),
        .WIDTH(ROW_BITS),
        .AW   (DAW)
      ) u_ram (
        .i_clk  (i_clk),
        .i_en   (dram_rd[c][b] || dram_wr[c][b]),
        .i_we   (dram_wr[c][b]),
        .i_addr (dram_wr[c][b] ? b_cls_daddr_r[b%LANES] : a_cls_daddr_r[b%LANES]),
        .i_wdata(b_cls_data_r[b%LANES]),
        .o_rdata(dram_rdata[c][b])
      );
    end

    // banks left out of a layout build read as zero
    for (genvar b = BUILT_DATA_BANKS; b < DBANKS; b++) begin : g_dabsent
      assign dram_rd[c][b]    = 1'b0;
      assign dram_wr[c][b]    = 1'b0;
      assign dram_rdata[c][b] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Toggle memory, per channel and bank, each with its own engine
  // ---------------------------------------------------------------------------
  logic [ROW_BITS-1:0] tog_rdata[NUM_CH][BANKS];
  logic [NUM_CH-1:0][BANKS-1:0] tram_rd;
  logic [NUM_CH-1:0][BANKS-1:0] tram_wr;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_tch
    for (genvar b = 0; b < BUILT_TOG_BANKS; b++) begin : g_tbank
      assign tram_rd[c][b] = a_trd_r[b] && (a_ch_r == ch_t'(c));
      assign tram_wr[c][b] = b_twr_r[b] && (b_ch_r == ch_t'(c));

      asb_blk_mem_tog u_tog (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_rd       (tram_rd[c][b]),
        .i_rd_slot  (a_slot_r),
        .i_rd_hi    (a_cls_thi_r[b%LANES]),
        .o_rd_data  (tog_rdata[c][b]),
        .i_wr       (tram_wr[c][b]),
        .i_wr_slot  (b_slot_r),
        .i_wr_hi    (b_cls_thi_r[b%LANES]),
        .i_tog_valid(i_tog_valid[c][b]),
        .o_tog_ready(o_tog_ready[c][b]),
        .i_tog_slot (i_tog_slot[c][b]),
        .i_tog_hi   (i_tog_hi[c][b]),
        .i_tog_mask (i_tog_mask[c][b])
      );
    end

    // banks left out of a layout build take no request
    for (genvar b = BUILT_TOG_BANKS; b < BANKS; b++) begin : g_tabsent
      assign tram_rd[c][b]     = 1'b0;
      assign tram_wr[c][b]     = 1'b0;
      assign tog_rdata[c][b]   = '0;
      assign o_tog_ready[c][b] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Readout: bank to class, class to lane
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][ROW_BITS-1:0] cls_rdata;
  logic [LANES-1:0][ROW_BITS-1:0] cls_rtog;
  logic [LANES-1:0][ROW_BITS-1:0] lane_rdata;
  logic [LANES-1:0][ROW_BITS-1:0] lane_rtog;

  always_comb begin
    cls_rdata = '0;
    cls_rtog  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < DBANKS; b++) begin
        if (b_drd_r[b] && (b_ch_r == ch_t'(c))) cls_rdata[b%LANES] |= dram_rdata[c][b];
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (b_trd_r[b] && (b_ch_r == ch_t'(c))) cls_rtog[b%LANES] |= tog_rdata[c][b];
      end
    end
    lane_rdata = '0;
    lane_rtog  = '0;
    for (int k = 0; k < LANES; k++) begin
      for (int s = 0; s < LANES; s++) begin
        if (mod3_add(b_rot_r, LANE_W'(k)) == LANE_W'(s)) begin
          lane_rdata[k] = cls_rdata[s];
          lane_rtog[k]  = cls_rtog[s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_rd_ch   <= b_ch_r;
    o_rd_row  <= b_row_r;
    o_rd_data <= lane_rdata;
    o_rd_tog  <= lane_rtog;
    o_rd_tag  <= b_tag_r;
    if (!i_rst_n) begin
      o_rd_tick  <= 1'b0;
      o_rd_valid <= '0;
    end else begin
      o_rd_tick  <= b_tick_r;
      o_rd_valid <= b_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // the reads of a tick never meet the writes of the tick before on one array
  a_data_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dram_rd & dram_wr) == '0);

  a_tog_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tram_rd & tram_wr) == '0);

  // No toggle is written into the slot that the channel reads out or clears
  // in the same cycle, in any bank. That slot holds the exiting block, whose
  // toggles must all have landed at its event.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk_tch
    logic rd_any;
    logic wr_any;

    assign rd_any = (tram_rd[c] != '0);
    assign wr_any = (tram_wr[c] != '0);

    for (genvar b = 0; b < BUILT_TOG_BANKS; b++) begin : g_chk_tbank
      a_tog_not_readout :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_tch[c].g_tbank[b].u_tog.rmw_wr && rd_any |-> (g_tch[c].g_tbank[b].u_tog.pend_slot_r != a_slot_r));

      a_tog_not_cleared :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_tch[c].g_tbank[b].u_tog.rmw_wr && wr_any |-> (g_tch[c].g_tbank[b].u_tog.pend_slot_r != b_slot_r));
    end
  end

  a_rows_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arr_tick |-> (i_arr_row_valid[0] -> (i_arr_row[0] < ROW_W'(BLK_ROWS)))
                   && (i_arr_row_valid[1] -> (i_arr_row[1] < ROW_W'(BLK_ROWS)))
                   && (i_arr_row_valid[2] -> (i_arr_row[2] < ROW_W'(BLK_ROWS))));

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arr_tick |-> (int'(i_arr_slot) < WIN_SLOTS) && (int'(i_arr_ch) < NUM_CH));
`endif

endmodule

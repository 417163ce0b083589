// =============================================================================
// asb_blk_mem_tog.sv : toggle memory bank with read-modify-write
// =============================================================================

module asb_blk_mem_tog
  import asb_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // readout read, data in the next cycle
  input  logic                     i_rd,
  input  ch_t                      i_rd_ch,
  input  logic [SLOT_W-1:0]        i_rd_slot,
  input  logic [CW_HI_W-1:0]       i_rd_hi,
  output logic [ROW_BITS-1:0]      o_rd_data,

  // arrival clear
  input  logic                     i_wr,
  input  ch_t                      i_wr_ch,
  input  logic [SLOT_W-1:0]        i_wr_slot,
  input  logic [CW_HI_W-1:0]       i_wr_hi,

  // masked read-modify-write
  input  logic                     i_tog_valid,
  output logic                     o_tog_ready,
  input  ch_t                      i_tog_ch,
  input  logic [SLOT_W-1:0]        i_tog_slot,
  input  logic [CW_HI_W-1:0]       i_tog_hi,
  input  logic [ROW_BITS-1:0]      i_tog_mask
);

  // slots 0..3 and 4..6 sit in separate arrays to keep each within a 64-deep macro
  localparam int HALVES    = 2;
  localparam int LO_SLOTS  = 4;
  localparam int HI_SLOTS  = WIN_SLOTS - LO_SLOTS;
  localparam int STRIDE    = (BLK_ROWS + BANKS - 1) / BANKS;       // 11
  localparam int LO_DEPTH  = LO_SLOTS * STRIDE;                    // 44
  localparam int HI_DEPTH  = HI_SLOTS * STRIDE;                    // 33
  localparam int AW        = $clog2(LO_DEPTH);
  localparam int CHI_W     = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  typedef logic [CHI_W-1:0] chi_t;

  // channel numbers beyond NUM_CH never arrive
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chi_t ch_index(ch_t ch);
    ch_index = (NUM_CH > 1) ? chi_t'(ch) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic          half;
    logic [AW-1:0] addr;
  } loc_t;

  function automatic loc_t locate(logic [SLOT_W-1:0] slot, logic [CW_HI_W-1:0] hi);
    logic [SLOT_W-1:0] s;
    s           = (slot >= SLOT_W'(LO_SLOTS)) ? slot - SLOT_W'(LO_SLOTS) : slot;
    locate.half = (slot >= SLOT_W'(LO_SLOTS));
    locate.addr = AW'(s) * AW'(STRIDE) + AW'(hi);
  endfunction

  loc_t rd_loc;
  loc_t wr_loc;
  loc_t tog_loc;

  assign rd_loc  = locate(i_rd_slot, i_rd_hi);
  assign wr_loc  = locate(i_wr_slot, i_wr_hi);
  assign tog_loc = locate(i_tog_slot, i_tog_hi);

  // ---------------------------------------------------------------------------
  // Read-modify-write state
  // ---------------------------------------------------------------------------
  logic                  pend_r;
  logic                  held_r;                 // modified row waits in wdata_r
  ch_t                   pend_ch_r;
  loc_t                  pend_loc_r;
  logic [ROW_BITS-1:0]   mask_r;
  logic [ROW_BITS-1:0]   wdata_r;

  logic                  accept;
  logic                  pend_free;
  logic                  rmw_wr;
  logic [ROW_BITS-1:0]   rmw_data;

  logic [ROW_BITS-1:0]   ram_rdata [NUM_CH][HALVES];
  ch_t                   rd_ch_r;
  logic                  rd_half_r;

  // readout and arrival clears own the bank in their cycles
  assign o_tog_ready = !pend_r && !i_rd && !i_wr;
  assign accept      = i_tog_valid && o_tog_ready;

  assign pend_free = !(i_rd && (i_rd_ch == pend_ch_r) && (rd_loc.half == pend_loc_r.half))
                     && !(i_wr && (i_wr_ch == pend_ch_r) && (wr_loc.half == pend_loc_r.half));
  assign rmw_wr    = pend_r && pend_free;
  assign rmw_data  = held_r ? wdata_r : (ram_rdata[ch_index(pend_ch_r)][pend_loc_r.half] ^ mask_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
      held_r <= 1'b0;
    end else if (accept) begin
      pend_r <= 1'b1;
      held_r <= 1'b0;
    end else if (rmw_wr) begin
      pend_r <= 1'b0;
      held_r <= 1'b0;
    end else if (pend_r) begin
      held_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      pend_ch_r  <= i_tog_ch;
      pend_loc_r <= tog_loc;
      mask_r     <= i_tog_mask;
    end
    if (pend_r && !held_r) wdata_r <= rmw_data;
  end

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][HALVES-1:0] hit_rd;
  logic [NUM_CH-1:0][HALVES-1:0] hit_wr;
  logic [NUM_CH-1:0][HALVES-1:0] hit_acc;
  logic [NUM_CH-1:0][HALVES-1:0] hit_rmw;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      logic                en;
      logic                we;
      logic [AW-1:0]       addr;
      logic [ROW_BITS-1:0] wdata;

      assign hit_rd[c][h]  = i_rd && (i_rd_ch == ch_t'(c)) && (rd_loc.half == 1'(h));
      assign hit_wr[c][h]  = i_wr && (i_wr_ch == ch_t'(c)) && (wr_loc.half == 1'(h));
      assign hit_acc[c][h] = accept && (i_tog_ch == ch_t'(c)) && (tog_loc.half == 1'(h));
      assign hit_rmw[c][h] = rmw_wr && (pend_ch_r == ch_t'(c)) && (pend_loc_r.half == 1'(h));

      assign en    = hit_rd[c][h] || hit_wr[c][h] || hit_acc[c][h] || hit_rmw[c][h];
      assign we    = hit_wr[c][h] || hit_rmw[c][h];
      assign wdata = hit_wr[c][h] ? '0 : rmw_data;

      always_comb begin
        if (hit_wr[c][h]) addr = wr_loc.addr;
        else if (hit_rmw[c][h]) addr = pend_loc_r.addr;
        else if (hit_acc[c][h]) addr = tog_loc.addr;
        else addr = rd_loc.addr;
      end

      asb_ram_sp #(
        .DEPTH (h == 0 ? LO_DEPTH : HI_DEPTH),
        .WIDTH (ROW_BITS),
        .AW    (AW)
      ) u_ram (
        .i_clk   (i_clk),
        .i_en    (en),
        .i_we    (we),
        .i_addr  (addr),
        .i_wdata (wdata),
        .o_rdata (ram_rdata[c][h])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Readout data
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      rd_ch_r   <= i_rd_ch;
      rd_half_r <= rd_loc.half;
    end
  end

  assign o_rd_data = ram_rdata[ch_index(rd_ch_r)][rd_half_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // one access per array and cycle
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk_ch
    for (genvar h = 0; h < HALVES; h++) begin : g_chk_half
      a_one_port : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot0({hit_rd[c][h], hit_wr[c][h], hit_acc[c][h], hit_rmw[c][h]}));
    end
  end

  a_tog_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tog_valid |-> (int'(i_tog_ch) < NUM_CH) && (int'(i_tog_slot) < WIN_SLOTS)
                    && (int'(i_tog_hi) < STRIDE));

  // a modified row is written within a few cycles
  a_rmw_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> ##[1:4] rmw_wr);
`endif

endmodule

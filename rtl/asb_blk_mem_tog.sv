// =============================================================================
// asb_blk_mem_tog.sv : toggle arrays and read-modify-write of one channel
// =============================================================================

module asb_blk_mem_tog
  import asb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // readout read, data in the next cycle
  input  logic                i_rd,
  input  logic [  SLOT_W-1:0] i_rd_slot,
  input  logic [ CW_HI_W-1:0] i_rd_hi,
  output logic [ROW_BITS-1:0] o_rd_data,

  // arrival clear
  input logic               i_wr,
  input logic [ SLOT_W-1:0] i_wr_slot,
  input logic [CW_HI_W-1:0] i_wr_hi,

  // masked read-modify-write
  input  logic                i_tog_valid,
  output logic                o_tog_ready,
  input  logic [  SLOT_W-1:0] i_tog_slot,
  input  logic [ CW_HI_W-1:0] i_tog_hi,
  input  logic [ROW_BITS-1:0] i_tog_mask
);

  // slots 0..3 and 4..6 sit in separate arrays to keep each within a 64-deep macro
  // verilog_format: off
  localparam int HALVES    = 2;
  localparam int LO_SLOTS  = 4;
  localparam int HI_SLOTS  = WIN_SLOTS - LO_SLOTS;
  localparam int STRIDE    = (BLK_ROWS + BANKS - 1) / BANKS;       // 11
  localparam int LO_DEPTH  = LO_SLOTS * STRIDE;                    // 44
  localparam int HI_DEPTH  = HI_SLOTS * STRIDE;                    // 33
  localparam int AW        = $clog2(LO_DEPTH);
  // verilog_format: on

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
  // Read-modify-write engine
  // ---------------------------------------------------------------------------
  // row_r holds the mask until the read returns and the modified row after
  // that, so a write held back by readout or a clear needs no second register.
  logic                pend_r;
  logic                held_r;
  logic [  SLOT_W-1:0] pend_slot_r;
  logic [ CW_HI_W-1:0] pend_hi_r;
  logic [ROW_BITS-1:0] row_r;
  loc_t                pend_loc;

  logic                accept;
  logic                pend_free;
  logic                rmw_wr;
  logic [ROW_BITS-1:0] rmw_data;
  logic [ROW_BITS-1:0] ram_rdata   [HALVES];

  // readout and arrival clears own the arrays in their cycles
  assign pend_loc    = locate(pend_slot_r, pend_hi_r);
  assign o_tog_ready = !pend_r && !i_rd && !i_wr;
  assign accept      = i_tog_valid && o_tog_ready;

  assign pend_free   = !(i_rd && (rd_loc.half == pend_loc.half)) && !(i_wr && (wr_loc.half == pend_loc.half));
  assign rmw_wr      = pend_r && pend_free;
  assign rmw_data    = held_r ? row_r : (ram_rdata[pend_loc.half] ^ row_r);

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
      pend_slot_r <= i_tog_slot;
      pend_hi_r   <= i_tog_hi;
      row_r       <= i_tog_mask;
    end else if (pend_r && !held_r) begin
      row_r <= rmw_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  logic [HALVES-1:0] hit_rd;
  logic [HALVES-1:0] hit_wr;
  logic [HALVES-1:0] hit_acc;
  logic [HALVES-1:0] hit_rmw;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic                en;
    logic                we;
    logic [      AW-1:0] addr;
    logic [ROW_BITS-1:0] wdata;

    assign hit_rd[h]  = i_rd && (rd_loc.half == 1'(h));
    assign hit_wr[h]  = i_wr && (wr_loc.half == 1'(h));
    assign hit_acc[h] = accept && (tog_loc.half == 1'(h));
    assign hit_rmw[h] = rmw_wr && (pend_loc.half == 1'(h));

    assign en    = hit_rd[h] || hit_wr[h] || hit_acc[h] || hit_rmw[h];
    assign we    = hit_wr[h] || hit_rmw[h];
    assign wdata = hit_wr[h] ? '0 : rmw_data;

    always_comb begin
      if (hit_wr[h]) addr = wr_loc.addr;
      else if (hit_rmw[h]) addr = pend_loc.addr;
      else if (hit_acc[h]) addr = tog_loc.addr;
      else addr = rd_loc.addr;
    end

    asb_ram_sp #(
      .DEPTH(h == 0 ? LO_DEPTH : HI_DEPTH),
      .WIDTH(ROW_BITS),
      .AW   (AW)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(ram_rdata[h])
    );
  end

  // ---------------------------------------------------------------------------
  // Readout data
  // ---------------------------------------------------------------------------
  logic rd_half_r;

  always_ff @(posedge i_clk) begin
    if (i_rd) rd_half_r <= rd_loc.half;
  end

  assign o_rd_data = ram_rdata[rd_half_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // one access per array and cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_chk_half
    a_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({hit_rd[h], hit_wr[h], hit_acc[h], hit_rmw[h]}));
  end

  a_tog_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tog_valid |-> (int'(i_tog_slot) < WIN_SLOTS) && (int'(i_tog_hi) < STRIDE));

  // A pending row cleared in the same cycle would be written back over the
  // clear.
  a_rmw_not_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_r && i_wr |-> (i_wr_slot != pend_slot_r) || (i_wr_hi != pend_hi_r));

  // Readout and clears come at most two cycles in a row, so a write waits at
  // most two.
  a_rmw_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##[1:3] rmw_wr);
`endif

endmodule

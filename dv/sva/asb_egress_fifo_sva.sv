// =============================================================================
// asb_egress_fifo_sva.sv : egress FIFO order and hold checks
// =============================================================================

module asb_egress_fifo_sva
  import asb_pkg::*;
#(
  parameter int DEPTH = 64,
  parameter int AW    = $clog2(DEPTH)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_push,
  input  logic [LINE_BITS-1:0]   i_data,
  input  logic [1:0]             i_keep,
  input  logic                   i_last,
  input  logic [CH_W-1:0]        i_dest,
  input  logic                   i_user,
  input  logic                   o_tvalid,
  input  logic                   i_tready,
  input  logic [LINE_BITS-1:0]   o_tdata,
  input  logic [LINE_BITS/8-1:0] o_tkeep,
  input  logic                   o_tlast,
  input  logic [CH_W-1:0]        o_tdest,
  input  logic                   o_tuser,
  input  logic [AW:0]            ram_cnt_r
);

  localparam int KEEP_BYTES = LINE_BITS / 8;
  localparam int SB_DEPTH   = DEPTH + 2;
  localparam int SB_AW      = $clog2(SB_DEPTH + 1);

  typedef struct packed {
    logic                  user;
    logic [CH_W-1:0]       dest;
    logic                  last;
    logic [KEEP_BYTES-1:0] keep;
    logic [LINE_BITS-1:0]  data;
  } beat_t;

  function automatic logic [KEEP_BYTES-1:0] keep_mask(logic [1:0] code);
    unique case (code)
      2'd0:    keep_mask = '1;
      2'd1:    keep_mask = KEEP_BYTES'({40{1'b1}});
      2'd2:    keep_mask = KEEP_BYTES'({24{1'b1}});
      default: keep_mask = '0;
    endcase
  endfunction

  function automatic logic [LINE_BITS-1:0] byte_mask(logic [KEEP_BYTES-1:0] keep);
    for (int i = 0; i < KEEP_BYTES; i++) byte_mask[8*i +: 8] = {8{keep[i]}};
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard of pushed beats
  // ---------------------------------------------------------------------------
  // Entries count from the push to the handshake, so the two output
  // registers are included and the scoreboard holds DEPTH + 2 beats.
  beat_t [SB_DEPTH-1:0] sb_r;
  logic  [SB_AW-1:0]    wr_r;
  logic  [SB_AW-1:0]    rd_r;
  logic  [SB_AW-1:0]    used_r;
  logic                 take;
  beat_t                pushed;
  beat_t                seen;
  beat_t                want;

  assign take   = o_tvalid && i_tready;
  assign pushed = '{user: i_user, dest: i_dest, last: i_last, keep: keep_mask(i_keep),
                    data: i_data & byte_mask(keep_mask(i_keep))};
  assign seen   = '{user: o_tuser, dest: o_tdest, last: o_tlast, keep: o_tkeep, data: o_tdata};
  assign want   = sb_r[rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r   <= '0;
      rd_r   <= '0;
      used_r <= '0;
    end else begin
      if (i_push) begin
        sb_r[wr_r] <= pushed;
        wr_r       <= (wr_r == SB_AW'(SB_DEPTH - 1)) ? '0 : wr_r + 1'b1;
      end
      if (take) rd_r <= (rd_r == SB_AW'(SB_DEPTH - 1)) ? '0 : rd_r + 1'b1;
      used_r <= used_r + SB_AW'(i_push) - SB_AW'(take);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_launch     : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (used_r < SB_AW'(SB_DEPTH)));
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (ram_cnt_r < (AW+1)'(DEPTH)));
  a_valid_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid);
  a_data_hold  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> $stable(seen));
  a_order      : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid |-> (used_r != '0) && (seen == want));
  a_bytes      : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid |-> ((o_tdata & ~byte_mask(o_tkeep)) == '0));

endmodule

bind asb_egress_fifo asb_egress_fifo_sva #(
  .DEPTH (DEPTH),
  .AW    (AW)
) u_sva (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_push    (i_push),
  .i_data    (i_data),
  .i_keep    (i_keep),
  .i_last    (i_last),
  .i_dest    (i_dest),
  .i_user    (i_user),
  .o_tvalid  (o_tvalid),
  .i_tready  (i_tready),
  .o_tdata   (o_tdata),
  .o_tkeep   (o_tkeep),
  .o_tlast   (o_tlast),
  .o_tdest   (o_tdest),
  .o_tuser   (o_tuser),
  .ram_cnt_r (ram_cnt_r)
);

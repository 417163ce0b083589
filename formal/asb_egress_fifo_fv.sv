// =============================================================================
// asb_egress_fifo_fv.sv : egress FIFO proof harness at depth two
// =============================================================================

module asb_egress_fifo_fv
  import asb_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_push,
  input  logic [7:0]       i_byte,
  input  logic [1:0]       i_keep,
  input  logic             i_last,
  input  logic [CH_W-1:0]  i_dest,
  input  logic             i_user,
  input  logic             i_tready
);

  localparam int DEPTH   = 2;
  localparam int CNT_W   = 4;
  localparam int KEEP_W  = LINE_BITS / 8;

  // ---------------------------------------------------------------------------
  // Reset and the launch rule of the egress: the occupancy counts every entry
  // from the push decision to the handshake, and no push finds it full
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  logic                  tvalid;
  logic [LINE_BITS-1:0]  tdata;
  logic [KEEP_W-1:0]     tkeep;
  logic                  tlast;
  logic [CH_W-1:0]       tdest;
  logic                  tuser;
  logic [CNT_W-1:0]      used_r;
  logic                  take;

  assign take = tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) used_r <= '0;
    else        used_r <= used_r + CNT_W'(i_push) - CNT_W'(take);
  end

  always_comb begin
    if (!rst_n) assume (!i_push);
    if (i_push) assume (used_r < CNT_W'(DEPTH + 2));
  end

  // ---------------------------------------------------------------------------
  // Unit: a byte pattern fills the data so that every byte lane is checked
  // ---------------------------------------------------------------------------
  asb_egress_fifo #(
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk    (i_clk),
    .i_rst_n  (rst_n),
    .i_push   (i_push),
    .i_data   ({KEEP_W{i_byte}}),
    .i_keep   (i_keep),
    .i_last   (i_last),
    .i_dest   (i_dest),
    .i_user   (i_user),
    .o_tvalid (tvalid),
    .i_tready (i_tready),
    .o_tdata  (tdata),
    .o_tkeep  (tkeep),
    .o_tlast  (tlast),
    .o_tdest  (tdest),
    .o_tuser  (tuser)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard: entries in push order against the beats that leave
  // ---------------------------------------------------------------------------
  localparam int SB_DEPTH = DEPTH + 2;
  localparam int SB_W     = 8 + 2 + 1 + CH_W + 1;

  logic [SB_DEPTH-1:0][SB_W-1:0] sb_r;
  logic [CNT_W-1:0]              sb_cnt_r;
  logic [SB_W-1:0]               seen;
  logic [SB_W-1:0]               want;
  logic [1:0]                    keep_code;

  // keep code of a beat from its expanded mask
  always_comb begin
    if (tkeep == '1)                              keep_code = 2'd0;
    else if (tkeep == KEEP_W'({40{1'b1}}))        keep_code = 2'd1;
    else if (tkeep == KEEP_W'({24{1'b1}}))        keep_code = 2'd2;
    else                                          keep_code = 2'd3;
  end

  assign seen = {tdata[7:0], keep_code, tlast, tdest, tuser};
  assign want = sb_r[0];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sb_cnt_r <= '0;
    end else begin
      logic [SB_DEPTH-1:0][SB_W-1:0] q;
      logic [CNT_W-1:0]              n;
      q = sb_r;
      n = sb_cnt_r;
      if (take) begin
        for (int i = 0; i < SB_DEPTH - 1; i++) q[i] = q[i+1];
        n = n - 1'b1;
      end
      if (i_push) begin
        q[n[1:0]] = {i_byte, i_keep, i_last, i_dest, i_user};
        n = n + 1'b1;
      end
      sb_r     <= q;
      sb_cnt_r <= n;
    end
  end

  // payload of the previous cycle, for the stability checks
  logic                  stall_r;
  logic [SB_W-1:0]       seen_r;
  logic [LINE_BITS-1:0]  tdata_r;

  always_ff @(posedge i_clk) begin
    stall_r <= rst_n && tvalid && !i_tready;
    seen_r  <= seen;
    tdata_r <= tdata;
  end

  // bytes left out by TKEEP are cleared, the others carry the pushed byte
  logic bytes_ok;

  always_comb begin
    bytes_ok = 1'b1;
    for (int i = 0; i < KEEP_W; i++) begin
      if (tdata[8*i +: 8] != (tkeep[i] ? tdata[7:0] : 8'd0)) bytes_ok = 1'b0;
    end
    if ((keep_code != 2'd3) && (tdata[7:0] != want[SB_W-1 -: 8])) bytes_ok = 1'b0;
  end

  logic want_ok;

  assign want_ok = (seen[SB_W-9:0] == want[SB_W-9:0]);

  // ---------------------------------------------------------------------------
  // Proof properties, one expression each
  // ---------------------------------------------------------------------------
  f_valid_hold : assert property (@(posedge i_clk) !rst_n || !stall_r || tvalid);
  f_data_hold  : assert property (@(posedge i_clk) !rst_n || !stall_r || ((seen == seen_r) && (tdata == tdata_r)));
  f_no_overflow: assert property (@(posedge i_clk) !rst_n || !i_push || (u_dut.ram_cnt_r < 2'(DEPTH)));
  f_order      : assert property (@(posedge i_clk) !rst_n || !tvalid || ((sb_cnt_r != '0) && want_ok));
  f_bytes      : assert property (@(posedge i_clk) !rst_n || !tvalid || bytes_ok);
  f_count      : assert property (@(posedge i_clk) !rst_n || (sb_cnt_r == used_r));

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  a_valid_hold : assert property (@(posedge i_clk) disable iff (!rst_n) tvalid && !i_tready |=> tvalid);
  a_data_hold  : assert property (@(posedge i_clk) disable iff (!rst_n)
    tvalid && !i_tready |=> $stable({tdata, tkeep, tlast, tdest, tuser}));
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!rst_n)
    i_push |-> (u_dut.ram_cnt_r < 2'(DEPTH)));
  a_order      : assert property (@(posedge i_clk) disable iff (!rst_n) tvalid |-> (sb_cnt_r != '0) && want_ok);
  a_bytes      : assert property (@(posedge i_clk) disable iff (!rst_n) tvalid |-> bytes_ok);
`endif

endmodule

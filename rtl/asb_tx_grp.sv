// =============================================================================
// asb_tx_grp.sv : per-channel row group buffer and interleaver read
// =============================================================================

module asb_tx_grp
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int LANES = 3
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_active,

  // encoder writes
  input  logic                               i_wr,
  input  logic                               i_wr_slot,
  input  logic [GRP_OFF_W-1:0]               i_wr_off,
  input  logic [    LANES-1:0]               i_wr_lane_valid,
  input  logic [    LANES-1:0][ROW_BITS-1:0] i_wr_rows,
  input  logic                               i_wr_last,
  output logic [          1:0]               o_slot_free,

  // line cycles
  input  logic [CAL_SLOT_W-1:0] i_cal_slot,
  input  logic [CAL_SLOT_W-1:0] i_first_slot,
  input  logic                  i_fire,
  output logic                  o_can_fire,
  output logic                  o_live,
  output logic [ INFO_BITS-1:0] o_cyc
);

  // The first cycle of a group reads the whole group and keeps the other two
  // cycles in the tail register, so the slot is free again three channel
  // cycles before the double buffer alone would allow.
  localparam int GRP_WORDS = GRP_TICKS * HAM_WORDS;

  typedef enum logic {
    ST_WAIT = 1'b0,
    ST_RUN  = 1'b1
  } st_e;

  logic [ ROW_BITS-1:0]                grp_r                             [2][GRP_ROWS];
  logic [          1:0]                ready_r;
  logic [GRP_TICKS-2:0][INFO_BITS-1:0] tail_r;
  st_e                                 st_r;
  logic [          1:0]                tick_r;  // cycle in the row group
  logic                                rd_r;  // slot being read

  // ---------------------------------------------------------------------------
  // Encoder writes
  // ---------------------------------------------------------------------------
  logic                                we                                [2][GRP_ROWS];
  logic [ ROW_BITS-1:0]                wdata                             [2][GRP_ROWS];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int r = 0; r < GRP_ROWS; r++) begin
        we[s][r]    = 1'b0;
        wdata[s][r] = i_wr_rows[0];
        for (int l = 0; l < LANES; l++) begin
          if (i_wr && (i_wr_slot == 1'(s)) && i_wr_lane_valid[l] && (4'(i_wr_off) + 4'(l) == 4'(r))) begin
            we[s][r]    = 1'b1;
            wdata[s][r] = i_wr_rows[l];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int r = 0; r < GRP_ROWS; r++) begin
        if (we[s][r]) grp_r[s][r] <= wdata[s][r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interleaver read
  // ---------------------------------------------------------------------------
  logic [ GRP_BITS-1:0]                grp_cur;
  logic [GRP_TICKS-1:0][INFO_BITS-1:0] ilv;

  always_comb begin
    for (int r = 0; r < GRP_ROWS; r++) grp_cur[r*ROW_BITS +: ROW_BITS] = grp_r[rd_r][r];
  end

  always_comb begin
    for (int w = 0; w < GRP_WORDS; w++) begin
      for (int j = 0; j < HAM_K; j++) begin
        ilv[w / HAM_WORDS][(w % HAM_WORDS) * HAM_K + j] = grp_cur[ilv_src(w, j)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel cycles
  // ---------------------------------------------------------------------------
  logic start;
  logic live;
  logic fire_live;

  assign start      = (st_r == ST_WAIT) && (i_cal_slot == i_first_slot) && ready_r[0];
  assign live       = (st_r == ST_RUN) || start;
  assign fire_live  = i_fire && live;
  assign o_live     = live;
  assign o_can_fire = !((st_r == ST_RUN) && (tick_r == 2'd0) && !ready_r[rd_r]);

  always_comb begin
    if (!live) begin
      o_cyc = '0;
    end else begin
      unique case (tick_r)
        2'd0:    o_cyc = ilv[0];
        2'd1:    o_cyc = tail_r[0];
        default: o_cyc = tail_r[1];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire_live && (tick_r == 2'd0)) begin
      tail_r <= {ilv[2], ilv[1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      st_r    <= ST_WAIT;
      tick_r  <= 2'd0;
      rd_r    <= 1'b0;
      ready_r <= 2'b00;
    end else begin
      if (fire_live) begin
        st_r   <= ST_RUN;
        tick_r <= (tick_r == 2'd2) ? 2'd0 : tick_r + 2'd1;
        rd_r   <= rd_r ^ (tick_r == 2'd2);
      end
      for (int s = 0; s < 2; s++) begin
        if (i_wr && i_wr_last && (i_wr_slot == 1'(s))) begin
          ready_r[s] <= 1'b1;
        end else if (fire_live && (tick_r == 2'd0) && (rd_r == 1'(s))) begin
          ready_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_slot_free = ~ready_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_write_free: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    i_wr |-> !ready_r[i_wr_slot]);
  a_wait_clean: assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    (st_r == ST_WAIT) |-> ((tick_r == 2'd0) && !rd_r));
`endif
  // verilog_format: on

endmodule

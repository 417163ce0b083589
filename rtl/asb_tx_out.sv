// =============================================================================
// asb_tx_out.sv : transmit symbol output queue
// =============================================================================

module asb_tx_out
  import asb_pkg::*;
  import asb_tx_pkg::*;
#(
  parameter int DEPTH = OUT_DEPTH,
  parameter int WIDTH = LINE_BITS,
  parameter int LVL_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  input  logic [WIDTH-1:0] i_data,
  output logic [LVL_W-1:0] o_count,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  // Entry 0 drives the port, so the output comes straight from flops.
  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [LVL_W-1:0]            count_r;
  logic                        pop;
  logic [LVL_W-1:0]            wr_idx;

  assign pop    = (count_r != '0) && i_ready;
  assign wr_idx = count_r - LVL_W'(pop);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_valid && (wr_idx == LVL_W'(i))) begin
        entry_r[i] <= i_data;
      end else if (pop && (i + 1 < DEPTH)) begin
        entry_r[i] <= entry_r[i+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + LVL_W'(i_valid) - LVL_W'(pop);
    end
  end

  assign o_count = count_r;
  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (wr_idx < LVL_W'(DEPTH)));
  a_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));
`endif
  // verilog_format: on

endmodule

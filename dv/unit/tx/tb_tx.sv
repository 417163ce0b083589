// =============================================================================
// tb_tx.sv : asb_tx unit testbench top, flat ports for cocotb
// =============================================================================

module tb_tx
  import asb_pkg::*;
#(
  parameter int NUM_CH = MAX_CH
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [1:0]            map,
  input  logic [MAX_CH-1:0]     tx_rst,

  input  logic                  s_axis_tvalid,
  output logic                  s_axis_tready,
  input  logic [LINE_BITS-1:0]  s_axis_tdata,
  input  logic [LINE_BITS/8-1:0] s_axis_tkeep,
  input  logic                  s_axis_tlast,
  input  logic [CH_W-1:0]       s_axis_tdest,
  output logic [4*MAX_CH-1:0]   space,

  output logic                  sym_valid,
  input  logic                  sym_ready,
  output logic [32*SYMS-1:0]    sym,

  output logic [MAX_CH-1:0]     underrun,
  output logic [MAX_CH-1:0]     discard,

  // every per-cycle observation in one word, read once a cycle
  output logic [31:0]           mon
);

  logic [NUM_CH-1:0][3:0] space_ch;
  logic [NUM_CH-1:0]      underrun_ch;
  logic [NUM_CH-1:0]      discard_ch;
  sym_bus_t               sym_bus;

  asb_tx #(
    .NUM_CH (NUM_CH)
  ) u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_map      (map_e'(map)),
    .i_tx_rst   (tx_rst[NUM_CH-1:0]),
    .i_tvalid   (s_axis_tvalid),
    .o_tready   (s_axis_tready),
    .i_tdata    (s_axis_tdata),
    .i_tkeep    (s_axis_tkeep),
    .i_tlast    (s_axis_tlast),
    .i_tdest    (s_axis_tdest),
    .o_space    (space_ch),
    .o_valid    (sym_valid),
    .i_ready    (sym_ready),
    .o_sym      (sym_bus),
    .o_underrun (underrun_ch),
    .o_discard  (discard_ch)
  );

  assign sym      = sym_bus;
  assign space    = (4*MAX_CH)'(space_ch);
  assign underrun = MAX_CH'(underrun_ch);
  assign discard  = MAX_CH'(discard_ch);

  assign mon = {2'b00, space, discard, underrun, s_axis_tdest, s_axis_tready, s_axis_tvalid,
                sym_ready, sym_valid};

endmodule

// =============================================================================
// tb_pas_tx_in.sv : transmit intake with its structs as plain ports
// =============================================================================

module tb_pas_tx_in
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int LANES      = GROUP_BITS / N,
  parameter int BYTES      = GROUP_BITS / 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // configuration
  input logic               i_enable,
  input logic               i_soft_reset,
  input logic               i_bypass,
  input logic [    W_W-1:0] i_weight,
  input logic [FRAME_W-1:0] i_frame_groups,
  input logic [    K_W-1:0] i_k,

  // events and status
  output logic o_evt_group,
  output logic o_evt_frame,
  output logic o_evt_len_error,
  output logic o_evt_reset_done,
  output logic o_cleared,

  // client stream
  input  logic                  i_tvalid,
  output logic                  o_tready,
  input  logic [GROUP_BITS-1:0] i_tdata,
  input  logic [     BYTES-1:0] i_tkeep,
  input  logic                  i_tlast,

  // to the matcher
  output logic o_valid,
  output logic o_last,
  output logic o_frame_error,

  input logic i_credit
);

  pas_cfg_t    cfg;
  pas_tx_evt_t evt;
  pas_tx_tag_t tag;

  assign cfg = '{
      enable: i_enable,
      soft_reset: i_soft_reset,
      bypass: i_bypass,
      weight: i_weight,
      frame_groups: i_frame_groups,
      k: i_k
  };

  assign o_evt_group      = evt.group;
  assign o_evt_frame      = evt.frame;
  assign o_evt_len_error  = evt.len_error;
  assign o_evt_reset_done = evt.reset_done;
  assign o_last           = tag.last;
  assign o_frame_error    = tag.frame_error;

  asb_pas_tx_in #(
    .N         (N),
    .GROUP_BITS(GROUP_BITS)
  ) u_tx_in (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_cfg    (cfg),
    .o_evt    (evt),
    .o_cleared(o_cleared),
    .i_tvalid (i_tvalid),
    .o_tready (o_tready),
    .i_tdata  (i_tdata),
    .i_tkeep  (i_tkeep),
    .i_tlast  (i_tlast),
    .o_valid  (o_valid),
    .o_bypass (),
    .o_weight (),
    .o_index  (),
    .o_tag    (tag),
    .i_credit (i_credit)
  );

endmodule

// =============================================================================
// asb_pas_round_trip_fv.sv : matcher and dematcher round trip at N = 8
// =============================================================================

module asb_pas_round_trip_fv
  import asb_pas_pkg::*;
(
  input logic           i_clk,
  input logic           i_valid,
  input logic           i_bypass,
  input logic [W_W-1:0] i_weight,
  input logic [    7:0] i_index
);

  localparam int                N       = 8;
  localparam int                MATCH_D = match_latency(N);
  localparam int                TRIP_D  = match_latency(N) + dematch_latency(N);
  localparam k_table_t          K_TABLE = k_table(N);

  // ---------------------------------------------------------------------------
  // Reset and legal inputs
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  logic [K_W-1:0] k;
  logic [N-1:0]   index;

  assign k     = i_bypass ? K_W'(N) : K_TABLE[i_weight];
  assign index = i_index & ((N'(1) << k) - N'(1)) | (i_bypass ? i_index : '0);

  always_comb begin
    if (!i_bypass) assume ((i_weight >= W_W'(1)) && (i_weight <= W_W'(N / 2)));
  end

  // ---------------------------------------------------------------------------
  // Matcher into dematcher, the settings delayed beside the blocks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic           bypass;
    logic [W_W-1:0] weight;
    logic [K_W-1:0] k;
    logic [N-1:0]   index;
  } item_t;

  item_t               item;
  item_t [TRIP_D-1:0]  line_r;
  item_t               at_block;
  item_t               at_bits;

  assign item = '{bypass: i_bypass, weight: i_weight, k: k, index: index};

  always_ff @(posedge i_clk) line_r <= {line_r[TRIP_D-2:0], item};

  assign at_block = line_r[MATCH_D-1];
  assign at_bits  = line_r[TRIP_D-1];

  logic         block_valid;
  logic [N-1:0] block;
  logic         bits_valid;
  logic [N-1:0] bits;
  logic         invalid;
  logic         range;

  asb_pas_match #(
    .N    (N),
    .LANES(1),
    .TAG_W(1)
  ) u_match (
    .i_clk   (i_clk),
    .i_rst_n (rst_n),
    .i_valid (i_valid),
    .i_bypass(i_bypass),
    .i_weight(i_weight),
    .i_index (index),
    .i_tag   (1'b0),
    .o_valid (block_valid),
    .o_block (block),
    .o_tag   ()
  );

  asb_pas_dematch #(
    .N    (N),
    .LANES(1),
    .TAG_W(1)
  ) u_dematch (
    .i_clk    (i_clk),
    .i_rst_n  (rst_n),
    .i_valid  (block_valid),
    .i_bypass (at_block.bypass),
    .i_weight (at_block.weight),
    .i_k      (at_block.k),
    .i_block  (block),
    .i_tag    (1'b0),
    .o_valid  (bits_valid),
    .o_bits   (bits),
    .o_invalid(invalid),
    .o_range  (range),
    .o_tag    ()
  );

  // ---------------------------------------------------------------------------
  // Proof properties
  // ---------------------------------------------------------------------------
  f_block_weight: assert property (@(posedge i_clk)
    !rst_n || !block_valid || at_block.bypass || ($countones(block) == int'(at_block.weight)));
  f_bypass_block: assert property (@(posedge i_clk)
    !rst_n || !block_valid || !at_block.bypass || (block == at_block.index));
  f_index_back  : assert property (@(posedge i_clk)
    !rst_n || !bits_valid || (bits == at_bits.index));
  f_block_legal : assert property (@(posedge i_clk)
    !rst_n || !bits_valid || (!invalid && !range));

endmodule

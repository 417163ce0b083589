// =============================================================================
// asb_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module asb_ram_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 32,
  parameter int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             i_clk,
  input  logic             i_we,
  input  logic [AW-1:0]    i_waddr,
  input  logic [WIDTH-1:0] i_wdata,
  input  logic             i_re,
  input  logic [AW-1:0]    i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  localparam int BITS   = DEPTH * WIDTH;
  localparam int TILE_W = 64;
  localparam int TILE_D = 64;
  localparam int COLS   = (WIDTH + TILE_W - 1) / TILE_W;

  if (BITS <= 4096 || DEPTH > TILE_D) begin : g_flops

    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) o_rdata <= mem[i_raddr];
    end

  end else begin : g_macro

    logic [COLS*TILE_W-1:0] wdata_pad;
    logic [COLS*TILE_W-1:0] rdata_pad;

    assign wdata_pad = (COLS*TILE_W)'(i_wdata);

    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeregfile_64x64 u_rf (
        .wclk      (i_clk),
        .rclk      (i_clk),
        .wen_in    (i_we),
        .waddr_in  (6'(i_waddr)),
        .wdata_in  (wdata_pad[c*TILE_W +: TILE_W]),
        .wmask_in  ({TILE_W{1'b1}}),
        .ren_in    (i_re),
        .raddr_in  (6'(i_raddr)),
        .rdata_out (rdata_pad[c*TILE_W +: TILE_W])
      );
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];

  end

endmodule

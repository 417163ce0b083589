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
  input  logic [   AW-1:0] i_waddr,
  input  logic [WIDTH-1:0] i_wdata,
  input  logic             i_re,
  input  logic [   AW-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  localparam int BITS = DEPTH * WIDTH;
  localparam int TILE_W = 64;
  localparam int TILE_D = 64;
  localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int RSEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) o_rdata <= mem[i_raddr];
    end

  end else begin : g_macro

    logic [COLS*TILE_W-1:0]                  wdata_pad;
    logic [       ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
    logic [     RSEL_W-1:0]                  wsel;
    logic [     RSEL_W-1:0]                  rsel;

    assign wdata_pad = (COLS * TILE_W)'(i_wdata);
    assign wsel      = RSEL_W'(i_waddr / TILE_D);
    assign rsel      = RSEL_W'(i_raddr / TILE_D);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_64x64 u_rf (
          .wclk     (i_clk),
          .rclk     (i_clk),
          .wen_in   (i_we && (wsel == RSEL_W'(r))),
          .waddr_in (6'(i_waddr % TILE_D)),
          .wdata_in (wdata_pad[c*TILE_W +: TILE_W]),
          .wmask_in ({TILE_W{1'b1}}),
          .ren_in   (i_re && (rsel == RSEL_W'(r))),
          .raddr_in (6'(i_raddr % TILE_D)),
          .rdata_out(tile_rdata[r][c*TILE_W +: TILE_W])
        );
      end
    end

    // padding bits of the last tile column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*TILE_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    // read row select
    if (ROWS == 1) begin : g_one_row
      assign rdata_sel = tile_rdata[0];
    end else begin : g_rows
      logic [   RSEL_W-1:0]                  rsel_r;
      logic [2**RSEL_W-1:0][COLS*TILE_W-1:0] rdata_pad;

      always_ff @(posedge i_clk) begin
        if (i_re) rsel_r <= rsel;
      end

      // the select register spans a power of two, so the rows past ROWS read as zero
      assign rdata_pad = (2 ** RSEL_W * COLS * TILE_W)'(tile_rdata);
      assign rdata_sel = rdata_pad[rsel_r];
    end

    assign o_rdata = rdata_sel[WIDTH-1:0];

  end

endmodule

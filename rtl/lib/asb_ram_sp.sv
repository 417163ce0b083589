// =============================================================================
// asb_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module asb_ram_sp #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 32,
  parameter int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             i_clk,
  input  logic             i_en,
  input  logic             i_we,
  input  logic [   AW-1:0] i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  localparam int BITS = DEPTH * WIDTH;
  localparam int TILE_W = 256;
  localparam int TILE_D = (DEPTH <= 64) ? 64 : 256;
  localparam int TAW = $clog2(TILE_D);
  localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int RSEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem[i_addr] <= i_wdata;
      if (i_en && !i_we) o_rdata <= mem[i_addr];
    end

  end else begin : g_macro

    // tile array
    logic [       ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
    logic [COLS*TILE_W-1:0]                  wdata_pad;
    logic [     RSEL_W-1:0]                  rsel;
    logic [        TAW-1:0]                  taddr;

    assign wdata_pad = (COLS * TILE_W)'(i_wdata);
    assign taddr     = TAW'(i_addr % TILE_D);
    assign rsel      = RSEL_W'(i_addr / TILE_D);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_D == 64) begin : g_64
          fakeram7_64x256 u_ram (
            .clk    (i_clk),
            .ce_in  (i_en && (rsel == RSEL_W'(r))),
            .we_in  (i_we),
            .addr_in(taddr),
            .wd_in  (wdata_pad[c*TILE_W +: TILE_W]),
            .rd_out (tile_rdata[r][c*TILE_W +: TILE_W])
          );
        end else begin : g_256
          fakeram7_256x256 u_ram (
            .clk    (i_clk),
            .ce_in  (i_en && (rsel == RSEL_W'(r))),
            .we_in  (i_we),
            .addr_in(taddr),
            .wd_in  (wdata_pad[c*TILE_W +: TILE_W]),
            .rd_out (tile_rdata[r][c*TILE_W +: TILE_W])
          );
        end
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
        if (i_en && !i_we) rsel_r <= rsel;
      end

      // the select register spans a power of two, so the rows past ROWS read as zero
      assign rdata_pad = (2 ** RSEL_W * COLS * TILE_W)'(tile_rdata);
      assign rdata_sel = rdata_pad[rsel_r];
    end

    assign o_rdata = rdata_sel[WIDTH-1:0];

  end

endmodule

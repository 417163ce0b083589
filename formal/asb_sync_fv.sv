// =============================================================================
// asb_sync_fv.sv : synchronizer of two or three cycles for the proofs
// =============================================================================

// Stands in for the wrapper in the crossing proofs. Each change of each bit
// leaves after STAGES or STAGES + 1 destination edges, as a free choice made
// anew at every edge, and no change overtakes or hides an earlier one.
module asb_sync #(
  parameter int WIDTH  = 1,
  parameter int STAGES = 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  // left undriven on purpose: the proof script makes it a free input
  logic [WIDTH-1:0] pick;

  // history_r[k] holds i_d sampled k + 1 edges ago
  logic [STAGES:0][WIDTH-1:0] history_r;
  logic [WIDTH-1:0]           late_r;
  logic [WIDTH-1:0]           late_nxt;

  // Moving a bit back to the shorter path skips one sample. It stays on the
  // longer path while that sample is a pulse of one cycle.
  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      late_nxt[b] = pick[b]
                    || (late_r[b] && (history_r[STAGES-1][b] != history_r[STAGES][b])
                        && (history_r[STAGES-1][b] != history_r[STAGES-2][b]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      late_r    <= '0;
    end else begin
      history_r <= {history_r[STAGES-1:0], i_d};
      late_r    <= late_nxt;
    end
  end

  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    assign o_q[b] = late_r[b] ? history_r[STAGES][b] : history_r[STAGES-1][b];
  end

endmodule

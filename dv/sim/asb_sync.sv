// =============================================================================
// asb_sync.sv : synchronizer model with random latency
// =============================================================================

module asb_sync #(
  parameter int WIDTH  = 1,
  parameter int STAGES = 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  localparam int WORDS = (WIDTH + 63) / 64;

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  // Without +asb_sync_random=SEED every bit leaves after STAGES edges, as the
  // wrapper's flops do. With it, each instance draws its own stream from the
  // seed and the hash of its path, so a run repeats with the same seed.
  longint unsigned seed;
  longint unsigned state;
  bit              random_on;

  function automatic longint unsigned mix(input longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned path_hash(input string path);
    longint unsigned hash;
    hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < path.len(); i++) begin
      hash = (hash ^ longint'(path[i])) * 64'h0000_0100_0000_01B3;
    end
    return hash;
  endfunction

  initial begin
    seed      = 0;
    random_on = $value$plusargs("asb_sync_random=%d", seed);
    state     = mix(seed ^ path_hash($sformatf("%m")));
    if (random_on) $display("%m: random synchronizer delays, seed %0d", seed);
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // history_r[k] holds i_d sampled k edges ago, one stage more than the
  // wrapper. A bit with late_r set is taken from the extra stage.
  logic [STAGES:0][WIDTH-1:0] history_r;
  logic [WIDTH-1:0]           late_r;

  always @(posedge i_clk) begin
    logic [WORDS*64-1:0] draw;
    logic [WIDTH-1:0]    late_nxt;

    for (int w = 0; w < WORDS; w++) begin
      state            = state + 64'h9E37_79B9_7F4A_7C15;
      draw[w*64+:64]   = mix(state);
    end
    late_nxt = random_on ? draw[WIDTH-1:0] : '0;

    // Moving a bit back to the shorter path skips one sample. Stay on the
    // longer path while that sample is a pulse of one cycle, so that no
    // change is lost and none overtakes an earlier one.
    for (int b = 0; b < WIDTH; b++) begin
      if (random_on && late_r[b] && !late_nxt[b]
          && (history_r[STAGES-1][b] !== history_r[STAGES][b])
          && (history_r[STAGES-1][b] !== history_r[STAGES-2][b])) begin
        late_nxt[b] = 1'b1;
      end
    end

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

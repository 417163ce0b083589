// =============================================================================
// asb_pas_pkg.sv : Assabet-PAS parameters, types and tables
// =============================================================================

package asb_pas_pkg;

  import asb_pas_binom_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Block and group
  // ---------------------------------------------------------------------------
  localparam int N = 128;  // amplitude bits per block
  localparam int GROUP_BITS = 640;  // amplitude bits per beat
  localparam int L = GROUP_BITS / N;  // blocks per group
  localparam int N_MAX = BINOM_P;  // largest N the table serves

  // ---------------------------------------------------------------------------
  // Field widths, fixed at the largest N
  // ---------------------------------------------------------------------------
  localparam int W_W = 7;  // weight, 0..64
  localparam int K_W = 8;  // input bits per block, 0..128
  localparam int FRAME_W = 12;  // FRAME_GROUPS, 1..4095
  localparam int RANK_W = COEF_W + 1;  // ranks below C(128, 64) < 2^125
  localparam int CNT_W = 32;  // event counters
  localparam int BLK_CNT_W = 8;  // blocks of one group, 0..L

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;

  // ---------------------------------------------------------------------------
  // Pipelines and buffers
  // ---------------------------------------------------------------------------
  // Latencies of the unit pipelines, in cycles from input to output valid
  function automatic int match_latency(input int n);
    return 2 * n;
  endfunction

  function automatic int dematch_latency(input int n);
    return 2 * n + 1;
  endfunction

  // Group FIFO depth: the pipeline and its credit loop, with margin
  function automatic int fifo_depth(input int n);
    return 2 * n + 64;
  endfunction

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  // C(p, j) of the generated table, zero outside it
  function automatic logic [RANK_W-1:0] binom(input int p, input int j);
    if (p < 0 || p >= BINOM_P || j < 0 || j >= BINOM_J) return '0;
    return RANK_W'(BINOM[p][j]);
  endfunction

  // C(n, w) for n up to N_MAX, by one step of Pascal's rule
  function automatic logic [RANK_W-1:0] binom_full(input int n, input int w);
    if (n < 1) return (w == 0) ? RANK_W'(1) : '0;
    return binom(n - 1, w) + binom(n - 1, w - 1);
  endfunction

  // k = floor(log2 C(n, w)), the input bits of one shaped block
  function automatic int k_of(input int n, input int w);
    logic [RANK_W-1:0] count;
    int                k;
    count = binom_full(n, w);
    k = 0;
    for (int b = 0; b < RANK_W; b++) begin
      if (count[b]) k = b;
    end
    return k;
  endfunction

  typedef logic [K_W-1:0] k_table_t[2**W_W];

  // k per weight at block length n, zero for weights outside 1..n/2
  function automatic k_table_t k_table(input int n);
    k_table_t table_out;
    for (int w = 0; w < 2 ** W_W; w++) begin
      table_out[w] = (w >= 1 && w <= n / 2) ? K_W'(k_of(n, w)) : '0;
    end
    return table_out;
  endfunction

  // ---------------------------------------------------------------------------
  // Path configuration, from the register unit
  // ---------------------------------------------------------------------------
  // The register unit holds the written values. Each path takes mode, weight,
  // frame length and k at the first beat of a frame.
  typedef struct packed {
    logic               enable;
    logic               soft_reset;
    logic               bypass;
    logic [W_W-1:0]     weight;
    logic [FRAME_W-1:0] frame_groups;
    logic [K_W-1:0]     k;             // N in bypass
  } pas_cfg_t;

  // ---------------------------------------------------------------------------
  // Group tags, carried beside the pipelines
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic last;         // last group of the frame
    logic frame_error;  // length error or soft-reset fill
  } pas_tx_tag_t;

  typedef struct packed {
    logic           last;         // last group of the frame
    logic           frame_error;  // length error or soft-reset fill
    logic           flagged;      // input beat had TUSER set
    logic [K_W-1:0] k;            // bits kept per block, N in bypass
  } pas_rx_tag_t;

  // ---------------------------------------------------------------------------
  // Events, one pulse or count per cycle, to the counters
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic group;       // group issued to the matcher
    logic frame;       // last group of a frame issued
    logic len_error;   // packet of wrong length, once per packet
    logic reset_done;  // soft reset has cleared the path
  } pas_tx_evt_t;

  typedef struct packed {
    logic group;
    logic frame;
    logic len_error;
    logic reset_done;
    logic flagged;  // beat with TUSER set, counts L blocks
  } pas_rx_in_evt_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

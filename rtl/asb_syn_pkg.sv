// =============================================================================
// asb_syn_pkg.sv : arrival types and constant syndrome tables
// =============================================================================

package asb_syn_pkg;

  import asb_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Arrival schedule
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int EVT_TICKS_W   = 8;
  localparam int ROW_POS_W     = 3;                      // row of a row group, 0..6
  localparam int PEND_W        = 3;
  localparam int CW_BANK_W     = 6;                      // codeword or row modulo 48
  localparam int ARR_CNT_W     = 4;                      // blocks since restart, saturating
  localparam int DELIVER_FROM  = 9;                      // first arriving block whose exiting block is delivered
  localparam int FIRST_TICKS   = 219;                    // restart tick to the event of B(0)
  localparam int BANK_ENTRIES  = (BLK_ROWS + BANKS - 1) / BANKS;    // 11
  // verilog_format: on

  // ticks from the event of block k-1 to the event of block k (entry 7 unused)
  localparam logic [7:0][EVT_TICKS_W-1:0] BLK_TICKS = {8'd0, 8'd218, 8'd219, 8'd219, 8'd218, 8'd219, 8'd219, 8'd218};

  // ---------------------------------------------------------------------------
  // Tick record from the emitter to the syndrome stages and the memories
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                    valid;
    ch_t                                     ch;
    logic [SLOT_W-1:0]                       slot;       // arriving block slot
    logic [MAX_ROWS_TICK-1:0]                row_valid;
    logic [MAX_ROWS_TICK-1:0][ROW_W-1:0]     row;
    logic [MAX_ROWS_TICK-1:0][CW_BANK_W-1:0] bank;
    logic [MAX_ROWS_TICK-1:0][CW_HI_W-1:0]   hi;
    logic                                    wr;
    logic                                    rd;
    rd_tag_t                                 tag;
    logic                                    evt;        // B(n+1) completes with this tick
    logic                                    wipe;       // restart of the channel
    logic                                    live;       // chain active after this tick
    logic [SLOT_W-1:0]                       arr_blk;    // state after this tick
    logic [1:0]                              sf_cnt;
    logic [2:0]                              nblk;
    epoch_t                                  epoch;
    logic [EVT_TICKS_W-1:0]                  evt_ticks;
  } syn_tick_t;

  // ---------------------------------------------------------------------------
  // Per-bank copies of the store controls
  // ---------------------------------------------------------------------------
  // accumulator terms of a tick, one copy per bank
  typedef struct packed {
    logic                                add;     // a row of the tick is written
    ch_t                                 ch;
    logic [MAX_ROWS_TICK-1:0]            row_en;
    logic [MAX_ROWS_TICK-1:0][SYN_W-1:0] pos;     // P(r) of each lane
  } acc_ctl_t;

  // store operations of a tick common to every bank, one copy per channel
  typedef struct packed {
    logic              wipe;
    logic              load;
    ch_t               ch;
    logic [SLOT_W-1:0] slot;       // arriving block slot
    logic [SLOT_W-1:0] load_slot;  // FROZEN slot
  } store_op_t;

  // store operations of a tick in the syndrome stage, one copy per channel and bank
  typedef struct packed {
    logic               wipe;
    logic               load;
    ch_t                ch;
    logic [SLOT_W-1:0]  slot;       // arriving block slot
    logic [SLOT_W-1:0]  load_slot;  // FROZEN slot
    logic               arr;        // a written row falls in this bank
    logic [CW_HI_W-1:0] arr_hi;
  } bank_ctl_t;

  // ---------------------------------------------------------------------------
  // Small constant divisions by multiply and shift, exact below 512
  // ---------------------------------------------------------------------------
  function automatic logic [CW_HI_W-1:0] div48(logic [ROW_W-1:0] r);
    logic [ROW_W+11-1:0] prod;
    prod  = (ROW_W + 11)'(r) * 20'd1366;
    div48 = CW_HI_W'(prod >> 16);
  endfunction

  function automatic logic [5:0] div15(logic [ROW_W-1:0] r);
    logic [ROW_W+13-1:0] prod;
    prod  = (ROW_W + 13)'(r) * 22'd4370;
    div15 = 6'(prod >> 16);
  endfunction

  // ---------------------------------------------------------------------------
  // Position syndrome tables
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_times_alpha(gf_t x);
    logic [GF_M:0] s;
    s = {x, 1'b0};
    if (s[GF_M]) s ^= GF_POLY;
    gf_times_alpha = s[GF_M-1:0];
  endfunction

  function automatic logic [SYN_W-1:0] syn_of(gf_t x);
    gf_t x2;
    gf_t x3;
    gf_t x5;
    x2 = gf_mul(x, x);
    x3 = gf_mul(x2, x);
    x5 = gf_mul(x3, x2);
    syn_of = {x5, x3, x};
  endfunction

  // P(i) for bit index i = 0..509, the column half of a codeword
  function automatic logic [BLK_ROWS-1:0][SYN_W-1:0] col_pos_table();
    gf_t x;
    x = gf_t'(1);
    for (int k = 0; k < BCH_N - 1 - (BLK_ROWS - 1); k++) x = gf_times_alpha(x);
    for (int i = BLK_ROWS - 1; i >= 0; i--) begin
      col_pos_table[i] = syn_of(x);
      x = gf_times_alpha(x);
    end
  endfunction

  // bit i of mask j is bit j of P(510 + i), the row half of a codeword
  function automatic logic [SYN_W-1:0][ROW_BITS-1:0] row_mask_table();
    gf_t              x;
    logic [SYN_W-1:0] s;
    x = gf_t'(1);
    for (int i = ROW_BITS - 1; i >= 0; i--) begin
      s = syn_of(x);
      for (int j = 0; j < SYN_W; j++) row_mask_table[j][i] = s[j];
      x = gf_times_alpha(x);
    end
  endfunction

  // verilog_format: off
  localparam logic [BLK_ROWS-1:0][SYN_W-1:0] COL_POS  = col_pos_table();
  localparam logic [SYN_W-1:0][ROW_BITS-1:0] ROW_MASK = row_mask_table();
  // verilog_format: on

  /* verilator lint_on UNUSEDPARAM */

endpackage

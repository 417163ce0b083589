// =============================================================================
// asb_tx_pkg.sv : transmit path constants and code tables
// =============================================================================

package asb_tx_pkg;

  import asb_pkg::*;

  // Not every build uses every constant.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Client buffer
  // ---------------------------------------------------------------------------
  localparam int BEAT_BYTES = LINE_BITS / 8;  // 160
  localparam int WORD_BITS = 32;
  localparam int LINE_WORDS = LINE_BITS / WORD_BITS;  // 40
  localparam int ROW_WORDS = ROW_INFO / WORD_BITS;  // 15
  localparam int OH_ROW_WORDS = (ROW_INFO - OH_PER_ROW) / WORD_BITS;  // 14
  localparam int OFF_W = 8;  // byte offset in a line
  localparam int CNT_W = 8;  // bytes in a beat, 0..160
  localparam int WOFF_W = 6;  // word offset in a line
  localparam int SPACE_W = TX_SPACE_W;
  localparam int SPACE_MAX = 15;
  localparam int OUT_DEPTH = 4;  // output FIFO entries
  localparam int REM_COLS = 30;  // columns per remainder slice
  localparam int GRP_OFF_W = 3;  // row in a row group, 0..6
  localparam int CHUNK_W = 2;  // rows encoded in one engine cycle, 0..3

  // rows encoded per engine cycle, by the largest weight the channel can take
  function automatic int ch_lanes(int ch);
    ch_lanes = (ch == 0) ? 3 : ((ch == 1) ? 2 : 1);
  endfunction

  // buffer lines of one beat each, enough to start with the first row groups
  // and their pipeline already in hand
  function automatic int ch_lines(int ch);
    ch_lines = (ch == 0) ? 10 : ((ch == 1) ? 9 : 8);
  endfunction

  // ---------------------------------------------------------------------------
  // Polynomials modulo g(x), bit e holding the coefficient of x^e
  // ---------------------------------------------------------------------------
  typedef logic [ROW_PAR-1:0] rem_t;

  function automatic rem_t rem_mul_x(rem_t t);
    rem_mul_x = t[ROW_PAR-1] ? ((t << 1) ^ BCH_GEN[ROW_PAR-1:0]) : (t << 1);
  endfunction

  // g(0) = 1, so x is invertible and t / x is one conditional XOR away
  function automatic rem_t rem_div_x(rem_t t);
    rem_div_x = t[0] ? {1'b1, t[ROW_PAR-1:1] ^ BCH_GEN[ROW_PAR-1:1]} : {1'b0, t[ROW_PAR-1:1]};
  endfunction

  function automatic rem_t rem_xpow(int e);
    rem_t t;
    t = rem_t'(1);
    for (int i = 0; i < e; i++) t = rem_mul_x(t);
    rem_xpow = t;
  endfunction

  // column term x^(1019 - r) of block row r = 0
  localparam rem_t COL_TERM0 = rem_xpow(BCH_N - 1);

  // remainder bit i collects the information columns k whose term x^(509 - k) has bit i
  function automatic logic [ROW_PAR-1:0][ROW_INFO-1:0] row_rem_masks();
    rem_t t;
    for (int i = 0; i < ROW_PAR; i++) row_rem_masks[i] = '0;
    t = rem_xpow(ROW_PAR);
    for (int k = ROW_INFO - 1; k >= 0; k--) begin
      for (int i = 0; i < ROW_PAR; i++) row_rem_masks[i][k] = t[i];
      t = rem_mul_x(t);
    end
  endfunction

  localparam logic [ROW_PAR-1:0][ROW_INFO-1:0] ROW_REM_MASK = row_rem_masks();

  // ---------------------------------------------------------------------------
  // Scrambler: the generator is linear in its start state, so the sequence of
  // row R is a fixed base XOR the basis rows of the set bits of R
  // ---------------------------------------------------------------------------
  localparam int SCR_W = 31;

  function automatic logic [ROW_INFO-1:0] scr_seq(logic [SCR_W-1:0] init);
    logic [SCR_W-1:0] s;
    logic             b;
    s = init;
    scr_seq = '0;
    for (int k = 0; k < ROW_INFO; k++) begin
      b          = s[30] ^ s[27];
      scr_seq[k] = b;
      s          = {s[29:0], b};
    end
  endfunction

  function automatic logic [SF_ROW_W-1:0][ROW_INFO-1:0] scr_basis();
    for (int b = 0; b < SF_ROW_W; b++) scr_basis[b] = scr_seq(SCR_W'(1) << (12 + b));
  endfunction

  localparam logic [ROW_INFO-1:0] SCR_BASE = scr_seq({SCR_INIT_HI, 12'h000, SCR_INIT_LO});
  localparam logic [SF_ROW_W-1:0][ROW_INFO-1:0] SCR_BASIS = scr_basis();

  // ---------------------------------------------------------------------------
  // Fill of the cycles a channel sends before its superframe: the scrambler
  // generator from the state of row 4095, which no superframe uses, run on
  // for 1,190 outputs a line cycle. Output k and the state after a cycle are
  // parities of the state at the start of the cycle over these masks.
  // ---------------------------------------------------------------------------
  localparam logic [SCR_W-1:0] FILL_INIT = {SCR_INIT_HI, 12'hFFF, SCR_INIT_LO};

  typedef logic [SCR_W-1:0][SCR_W-1:0] lfsr_masks_t;

  function automatic lfsr_masks_t lfsr_unit();
    for (int i = 0; i < SCR_W; i++) lfsr_unit[i] = SCR_W'(1) << i;
  endfunction

  function automatic logic [INFO_BITS-1:0][SCR_W-1:0] fill_out_masks();
    lfsr_masks_t             s;
    logic        [SCR_W-1:0] b;
    s = lfsr_unit();
    for (int k = 0; k < INFO_BITS; k++) begin
      b                 = s[30] ^ s[27];
      fill_out_masks[k] = b;
      s                 = {s[SCR_W-2:0], b};
    end
  endfunction

  function automatic lfsr_masks_t fill_step_masks();
    lfsr_masks_t             s;
    logic        [SCR_W-1:0] b;
    s = lfsr_unit();
    for (int k = 0; k < INFO_BITS; k++) begin
      b = s[30] ^ s[27];
      s = {s[SCR_W-2:0], b};
    end
    fill_step_masks = s;
  endfunction

  localparam logic [INFO_BITS-1:0][SCR_W-1:0] FILL_OUT = fill_out_masks();
  localparam lfsr_masks_t FILL_STEP = fill_step_masks();

  // ---------------------------------------------------------------------------
  // Overhead row layout
  // ---------------------------------------------------------------------------
  localparam int OH_GROUP = 30;  // columns per marker bit
  localparam int OH_GROUP_DATA = OH_GROUP - 2;  // client columns per group

  function automatic logic [ROW_INFO-1:0] oh_col_mask();
    oh_col_mask = '0;
    for (int k = 0; k < ROW_INFO; k++) oh_col_mask[k] = is_oh_col(k);
  endfunction

  localparam logic [ROW_INFO-1:0] OH_COL_MASK = oh_col_mask();

  // ---------------------------------------------------------------------------
  // Hamming parity masks over the 119 information bits
  // ---------------------------------------------------------------------------
  function automatic logic [HAM_R-1:0][HAM_K-1:0] ham_masks();
    logic [HAM_R-1:0] h;
    ham_masks = '0;
    for (int j = 0; j < HAM_K; j++) begin
      h = ham_col(j);
      for (int i = 0; i < HAM_R; i++) ham_masks[i][j] = h[i];
    end
  endfunction

  // overall parity folds in the parity bits: info bit j counts once plus the weight of h(j)
  function automatic logic [HAM_K-1:0] ham_overall_mask();
    ham_overall_mask = '0;
    for (int j = 0; j < HAM_K; j++) ham_overall_mask[j] = ~(^ham_col(j));
  endfunction

  localparam logic [HAM_R-1:0][HAM_K-1:0] HAM_MASK = ham_masks();
  localparam logic [HAM_K-1:0] HAM_ALL_MASK = ham_overall_mask();

  // ---------------------------------------------------------------------------
  // Interleaver: group bit (row-major, 510 bits a row) of info bit j of word w
  // ---------------------------------------------------------------------------
  function automatic int ilv_src(int w, int j);
    int p;
    p       = ilv_pos(w, j);
    ilv_src = ilv_row(p) * ROW_BITS + ilv_col(p);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage

// =============================================================================
// asb_pkg.sv : shared parameters, types and code constants
// =============================================================================

package asb_pkg;

  // Not every build uses every constant.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Line
  // ---------------------------------------------------------------------------
  localparam int SYMS = 160;
  localparam int BITS_PER_SYM = 8;
  localparam int LINE_BITS = SYMS * BITS_PER_SYM;  // 1280
  localparam int LLR_W = 5;
  localparam int LLR_MAX = 15;
  localparam int SCALE_W = 8;

  // ---------------------------------------------------------------------------
  // Inner code, extended Hamming (128,119)
  // ---------------------------------------------------------------------------
  localparam int HAM_N = 128;
  localparam int HAM_K = 119;
  localparam int HAM_R = 8;  // parity bits besides overall parity
  localparam int HAM_WORDS = LINE_BITS / HAM_N;  // 10
  localparam int INFO_BITS = HAM_WORDS * HAM_K;  // 1190
  localparam int FLIP_CNT_W = 3;  // bits changed per word, 0..5

  // ---------------------------------------------------------------------------
  // Outer code, staircase of BCH(1020,990) over GF(2^10)
  // ---------------------------------------------------------------------------
  localparam int GF_M = 10;
  localparam int GF_ORDER = 1023;
  localparam logic [GF_M:0] GF_POLY = 11'h409;  // x^10 + x^3 + 1
  localparam int BCH_N = 1020;
  localparam int BCH_K = 990;
  localparam int BCH_T = 3;
  localparam int SYN_W = 3 * GF_M;  // S1, S3, S5
  localparam logic [30:0] BCH_GEN = 31'h50A9_1113;  // m1(x) m3(x) m5(x)
  localparam int POS_W = 10;  // bit index in a codeword

  localparam int ROW_BITS = 510;
  localparam int ROW_INFO = 480;
  localparam int ROW_PAR = 30;
  localparam int BLK_ROWS = 510;
  localparam int ROW_W = 9;  // row or column index
  localparam int GRP_TICKS = 3;  // channel cycles per row group
  localparam int GRP_ROWS = 7;  // rows per row group
  localparam int GRP_BITS = GRP_ROWS * ROW_BITS;  // 3570
  localparam int MAX_ROWS_TICK = 3;  // rows emitted per channel cycle, at most

  // ---------------------------------------------------------------------------
  // Superframe
  // ---------------------------------------------------------------------------
  localparam int SF_BLOCKS = 7;
  localparam int SF_TICKS = 1530;
  localparam int SF_ROWS = SF_BLOCKS * BLK_ROWS;  // 3570
  localparam int SF_POS_W = 11;
  localparam int SF_ROW_W = 12;
  localparam int BLK_W = 3;  // block index in superframe
  localparam int OH_ROWS = 4;  // overhead rows in block 0
  localparam int OH_PER_ROW = 32;  // columns 30m and 30m+1, m = 0..15
  localparam int OH_BITS = 128;
  localparam logic [63:0] FRAME_MARKER = 64'h3B5F_9C06_A1E4_72D8;
  localparam logic [6:0] SCR_INIT_HI = 7'h55;  // scrambler state {7'h55, row, 12'hA5C}
  localparam logic [11:0] SCR_INIT_LO = 12'hA5C;

  // ---------------------------------------------------------------------------
  // Channels and calendar
  // ---------------------------------------------------------------------------
  localparam int MAX_CH = 4;
  localparam int CH_W = 2;
  localparam int SLOTS = 4;
  localparam int CAL_SLOT_W = 2;  // calendar slot, 0..3
  localparam int SF_CNT_W = 2;  // superframe count, modulo 4
  localparam int EPOCH_W = 4;
  localparam int GEN_W = 2;

  typedef logic [CH_W-1:0] ch_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [GEN_W-1:0] gen_t;

  typedef enum logic [1:0] {
    MAP_1X400 = 2'd0,
    MAP_2X200 = 2'd1,
    MAP_1X200_2X100 = 2'd2,
    MAP_4X100 = 2'd3
  } map_e;

  // calendar owner of each slot
  function automatic ch_t slot_owner(map_e map, logic [CAL_SLOT_W-1:0] slot);
    unique case (map)
      MAP_1X400:       slot_owner = 2'd0;
      MAP_2X200:       slot_owner = {1'b0, slot[0]};
      MAP_1X200_2X100: slot_owner = slot[0] ? ((slot[1]) ? 2'd2 : 2'd1) : 2'd0;
      default:         slot_owner = slot;
    endcase
  endfunction

  // slots per calendar round, 0 for a channel absent from the map
  function automatic logic [2:0] ch_weight(map_e map, ch_t ch);
    unique case (map)
      MAP_1X400:       ch_weight = (ch == 2'd0) ? 3'd4 : 3'd0;
      MAP_2X200:       ch_weight = (ch <= 2'd1) ? 3'd2 : 3'd0;
      MAP_1X200_2X100: ch_weight = (ch == 2'd0) ? 3'd2 : ((ch == 2'd3) ? 3'd0 : 3'd1);
      default:         ch_weight = 3'd1;
    endcase
  endfunction

  // lowest slot of a channel, where its superframes start (weights 1 and 2)
  function automatic logic [CAL_SLOT_W-1:0] ch_first_slot(map_e map, ch_t ch);
    unique case (map)
      MAP_1X400:       ch_first_slot = 2'd0;
      MAP_2X200:       ch_first_slot = {1'b0, ch[0]};
      MAP_1X200_2X100: ch_first_slot = (ch == 2'd2) ? 2'd3 : {1'b0, ch[0]};
      default:         ch_first_slot = ch;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Window and decoder
  // ---------------------------------------------------------------------------
  localparam int WIN_SLOTS = 7;  // block and group slots per channel
  localparam int SLOT_W = 3;
  localparam int POOL_LANES = 48;
  localparam int CW_HI_W = 4;  // codeword c = lane + 48 * hi
  localparam int BANKS = 48;
  localparam int PASSES = 3;
  localparam int GROUPS_DEC = 5;  // G1 .. G5
  localparam int NBLK_W = 3;  // blocks arrived in the window, 0..7
  localparam int HIST_SLOTS_W = 10;  // slots granted in a block time, 0..1023

  // group role relative to the arriving block index a: slot = (a - role) mod 7
  typedef enum logic [2:0] {
    ROLE_FIN    = 3'd0,  // finishing G(n+1), slot a
    ROLE_G5     = 3'd1,  // newest
    ROLE_G4     = 3'd2,
    ROLE_G3     = 3'd3,
    ROLE_G2     = 3'd4,
    ROLE_G1     = 3'd5,  // tail
    ROLE_FROZEN = 3'd6
  } role_e;

  function automatic logic [SLOT_W-1:0] slot_sub(logic [SLOT_W-1:0] a, logic [SLOT_W-1:0] d);
    logic [SLOT_W:0] diff;
    diff = {1'b0, a} + 4'd7 - {1'b0, d};
    slot_sub = (diff >= 4'd7) ? SLOT_W'(diff - 4'd7) : diff[SLOT_W-1:0];
  endfunction

  function automatic logic [SLOT_W-1:0] slot_add(logic [SLOT_W-1:0] a, logic [SLOT_W-1:0] d);
    logic [SLOT_W:0] sum;
    sum = {1'b0, a} + {1'b0, d};
    slot_add = (sum >= 4'd7) ? SLOT_W'(sum - 4'd7) : sum[SLOT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // GF(2^10) helpers, for constant tables and small logic
  // ---------------------------------------------------------------------------
  typedef logic [GF_M-1:0] gf_t;

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GF_M-2:0] prod;
    prod = '0;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) prod ^= (2 * GF_M - 1)'(a) << i;
    end
    for (int i = 2 * GF_M - 2; i >= GF_M; i--) begin
      if (prod[i]) prod ^= (2 * GF_M - 1)'(GF_POLY) << (i - GF_M);
    end
    gf_mul = prod[GF_M-1:0];
  endfunction

  function automatic gf_t gf_alpha_pow(int e);
    gf_t r;
    int  k;
    k = e % GF_ORDER;
    if (k < 0) k += GF_ORDER;
    r = gf_t'(1);
    for (int i = 0; i < k; i++) r = gf_mul(r, gf_t'(2));
    gf_alpha_pow = r;
  endfunction

  // ---------------------------------------------------------------------------
  // Hamming parity-check columns
  //
  // Information bit j takes the j-th 8-bit value of weight two or more, in
  // increasing order. Parity bit 119 + i takes the unit vector e_i, and bit
  // 127 is the overall even parity.
  // ---------------------------------------------------------------------------
  function automatic logic [HAM_R-1:0] ham_col(int j);
    int n;
    n = -1;
    ham_col = '0;
    for (int v = 1; v < 256; v++) begin
      if ($countones(v) >= 2) begin
        n++;
        if (n == j) ham_col = HAM_R'(v);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Interleaver
  //
  // Information bit j of word w = 10 c + l of a row group goes to group
  // position p = 30 j + w. A position p below 3360 is row p / 480, column
  // p % 480, and a higher one is row (p - 3360) / 30, column
  // 480 + (p - 3360) % 30.
  // ---------------------------------------------------------------------------
  function automatic int ilv_pos(int w, int j);
    ilv_pos = 30 * j + w;
  endfunction

  function automatic int ilv_row(int p);
    ilv_row = (p < GRP_ROWS * ROW_INFO) ? (p / ROW_INFO) : ((p - GRP_ROWS * ROW_INFO) / ROW_PAR);
  endfunction

  function automatic int ilv_col(int p);
    ilv_col = (p < GRP_ROWS * ROW_INFO) ? (p % ROW_INFO) : (ROW_INFO + (p - GRP_ROWS * ROW_INFO) % ROW_PAR);
  endfunction

  // overhead column of block 0, rows 0..3
  function automatic logic is_oh_col(int k);
    is_oh_col = (k < ROW_INFO) && ((k % 30) <= 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [7:0] yq;
    logic signed [7:0] yi;
    logic signed [7:0] xq;
    logic signed [7:0] xi;
  } sym_t;

  typedef sym_t [SYMS-1:0] sym_bus_t;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef llr_t [LINE_BITS-1:0] llr_bus_t;

  // receive cycle tag, set by the frame aligner
  typedef struct packed {
    logic                  live;    // channel locked, cycle is part of its chain
    ch_t                   ch;
    logic [CAL_SLOT_W-1:0] slot;    // calendar slot
    logic [SF_POS_W-1:0]   sf_pos;  // channel cycle in superframe, 0..1529
    epoch_t                epoch;
  } rx_tag_t;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;
  localparam int REG_WORD_W = 4;  // register word in a counter or histogram page, 0..15
  localparam int FRM_CFG_W = 4;  // marker mismatches, lock and unlock counts, 0..15
  localparam int TX_SPACE_W = 4;  // free client lines, 0..15
  localparam int KEEP_CODE_W = 2;  // egress beat keep: full, tail, tail of block 0, none

  // receive configuration from the register file
  typedef struct packed {
    map_e                 map;
    logic [MAX_CH-1:0]    rx_rst;      // per-channel receive soft reset
    logic [MAX_CH-1:0]    tx_rst;      // per-channel transmit soft reset
    logic [SCALE_W-1:0]   scale_x;
    logic [SCALE_W-1:0]   scale_y;
    logic [FRM_CFG_W-1:0] sync_thr;    // marker mismatches allowed
    logic [FRM_CFG_W-1:0] lock_cnt;
    logic [FRM_CFG_W-1:0] unlock_cnt;
  } cfg_t;

  // group decode issued to the pool, common to all lanes of one issue cycle
  typedef struct packed {
    ch_t                 ch;
    logic [SLOT_W-1:0]   slot;     // group slot = block index of its newer block
    role_e               role;     // ROLE_G1 .. ROLE_G5
    epoch_t              epoch;
    logic [SF_CNT_W-1:0] sf_cnt;   // channel superframe count at issue
    logic [SLOT_W-1:0]   arr_blk;  // arriving block index at issue
  } iss_t;

  // readout tick tag, common to the rows read in one channel cycle
  typedef struct packed {
    logic [BLK_W-1:0] blk;      // block index in superframe
    logic             deliver;  // exiting block goes to the client
    logic             uncorr;   // exiting block left with nonzero syndromes
    epoch_t           epoch;
  } rd_tag_t;

  // ---------------------------------------------------------------------------
  // Statistics increments towards the register file, per channel
  // ---------------------------------------------------------------------------
  localparam int PREFEC_W = 6;  // inner decoder bit changes per cycle, 0..50
  localparam int CORR_W = 11;  // toggles delivered per cycle, 0..1530
  localparam int EVT_W = 6;  // pool events per cycle, 0..48

  typedef struct packed {
    logic [PREFEC_W-1:0] prefec;         // inner decoder bit changes this cycle
    logic [CORR_W-1:0]   corrected;      // toggles delivered this cycle
    logic                uncorr_blk;     // block delivered with TUSER
    logic                slot_used;
    logic                slot_lent;
    logic                slot_borrowed;
    logic [EVT_W-1:0]    tail_reject;    // decodes rejected by the snapshot rule
    logic [EVT_W-1:0]    dec_fail;       // decodes the component decoder failed
    logic                abandon;        // program unfinished at a block event
    logic [EVT_W-1:0]    late_reject;    // codewords rejected by the landing deadline
    logic                flip_stall;     // cycle with the flip-path share full
    logic [EVT_W-1:0]    stale;          // operations of an old epoch or slot discarded
    logic                egr_drop;       // packet cut by egress overflow
    logic                tx_underrun;    // transmit row zero-filled
    logic                tx_discard;     // transmit beat discarded
    logic                lof;            // loss of frame
    logic                lock;           // lock acquired
  } stat_t;

  localparam int HIST_BINS = 16;
  localparam int HIST_SHIFT = 4;  // bin = min(15, slots / 16)

  /* verilator lint_on UNUSEDPARAM */

endpackage

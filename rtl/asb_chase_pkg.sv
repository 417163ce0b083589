// =============================================================================
// asb_chase_pkg.sv : inner decoder widths and Hamming tables
// =============================================================================

package asb_chase_pkg;

  import asb_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int REL_W    = LLR_W - 1;                   // reliability |LLR|, 0..15
  localparam int IDX_W    = $clog2(HAM_N);               // bit index in a word
  localparam int LRP      = 4;                           // least reliable positions
  localparam int PATTERNS = 1 << LRP;
  localparam int SUM_W    = REL_W + 2;                   // sum of up to four reliabilities
  localparam int METRIC_W = REL_W + 3;                   // sum of up to five reliabilities
  localparam int SYN_VALS = 1 << HAM_R;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Latencies, input to o_info
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int SOFT_LAT = 9;
  localparam int HARD_LAT = 2;
  // verilog_format: on

  typedef logic [REL_W-1:0] rel_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [HAM_R-1:0] syn_t;

  // correction for one syndrome with odd overall parity
  typedef struct packed {
    logic ok;   // syndrome names a bit
    idx_t pos;
  } fix_t;

  // ---------------------------------------------------------------------------
  // Parity-check column of every word bit; bit 127 is outside the syndrome
  // ---------------------------------------------------------------------------
  function automatic logic [HAM_N-1:0][HAM_R-1:0] column_table();
    for (int t = 0; t < HAM_N; t++) begin
      if (t < HAM_K) begin
        column_table[t] = ham_col(t);
      end else if (t < HAM_N - 1) begin
        column_table[t] = HAM_R'(1) << (t - HAM_K);
      end else begin
        column_table[t] = '0;
      end
    end
  endfunction

  localparam logic [HAM_N-1:0][HAM_R-1:0] COLUMN = column_table();

  // ---------------------------------------------------------------------------
  // Bit corrected for each syndrome under odd parity; zero names bit 127
  // ---------------------------------------------------------------------------
  function automatic fix_t [SYN_VALS-1:0] fix_table();
    for (int s = 0; s < SYN_VALS; s++) begin
      fix_table[s] = '0;
    end
    for (int t = 0; t < HAM_N; t++) begin
      fix_table[COLUMN[t]] = '{ok: 1'b1, pos: idx_t'(t)};
    end
  endfunction

  localparam fix_t [SYN_VALS-1:0] FIX = fix_table();

  // ---------------------------------------------------------------------------
  // Sorted lists of the least reliable positions
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rel_t rel;
    idx_t idx;
  } entry_t;

  typedef entry_t [LRP-1:0] list_t;

  // Merges two sorted lists of SIZE entries and keeps the first four. Every
  // index of the low list is below every index of the high list, so a tie in
  // reliability goes to the low list and only reliabilities are compared. The
  // merged place of an entry is its own rank plus the number of entries of the
  // other list ahead of it, and places of four or more drop. Entries past
  // twice SIZE are left at zero.
  function automatic list_t merge_lists(list_t lo, list_t hi, int size);
    logic [LRP-1:0][LRP-1:0] lo_first;
    logic [LRP-1:0][    2:0] lo_place;
    logic [LRP-1:0][    2:0] hi_place;

    for (int i = 0; i < LRP; i++) begin
      lo_place[i] = 3'(i);
      hi_place[i] = 3'(i);
      for (int k = 0; k < LRP; k++) begin
        lo_first[i][k] = (lo[i].rel <= hi[k].rel);
      end
    end

    for (int i = 0; i < size; i++) begin
      for (int k = 0; k < size; k++) begin
        if (i + k < LRP) begin
          lo_place[i] = lo_place[i] + 3'(!lo_first[i][k]);
          hi_place[k] = hi_place[k] + 3'(lo_first[i][k]);
        end
      end
    end

    merge_lists = '0;
    for (int j = 0; j < LRP; j++) begin
      for (int i = 0; i < size; i++) begin
        if (lo_place[i] == 3'(j)) merge_lists[j] = merge_lists[j] | lo[i];
        if (hi_place[i] == 3'(j)) merge_lists[j] = merge_lists[j] | hi[i];
      end
    end
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage

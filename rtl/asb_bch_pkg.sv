// =============================================================================
// asb_bch_pkg.sv : component decoder constants and GF(2^10) tables
// =============================================================================

package asb_bch_pkg;

  import asb_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes and latency
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int GF_SIZE     = 1 << GF_M;                // 1024 field elements
  localparam int LANE_STAGES = 4;                        // i_valid to o_valid, cycles
  localparam int SNAP_STAGE  = 2;                        // register stage feeding the snapshot test
  localparam int NERR_W      = 2;                        // errors located, 0..3
  // verilog_format: on

  typedef gf_t [GF_M-1:0] gf_mat_t;  // GF(2)-linear map, image of each bit
  typedef gf_t [GF_SIZE-1:0] gf_tbl_t;

  // table entry with a found flag
  typedef struct packed {
    logic ok;
    gf_t  val;
  } gf_ent_t;

  // two of the three roots of u^3 + u + k, the third being their sum
  typedef struct packed {
    logic ok;
    gf_t  u1;
    gf_t  u0;
  } cub_ent_t;

  // bit index 1019 - log(z) of a root
  typedef struct packed {
    logic             ok;
    logic [POS_W-1:0] idx;
  } log_ent_t;

  // ---------------------------------------------------------------------------
  // Elaboration-time field arithmetic
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_times_alpha(gf_t x);
    gf_times_alpha = {x[GF_M-2:0], 1'b0} ^ (x[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
  endfunction

  function automatic gf_tbl_t exp_table();
    gf_t x;
    x = gf_t'(1);
    for (int e = 0; e < GF_SIZE; e++) begin
      exp_table[e] = (e < GF_ORDER) ? x : '0;
      x = gf_times_alpha(x);
    end
  endfunction

  // x^(2^k), a linear map
  function automatic gf_mat_t frobenius_matrix(int k);
    gf_tbl_t pw;
    int      e;
    pw = exp_table();
    for (int j = 0; j < GF_M; j++) begin
      e = j;
      for (int n = 0; n < k; n++) e = (2 * e) % GF_ORDER;
      frobenius_matrix[j] = pw[e];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Logic helpers
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_lin(gf_mat_t m, gf_t x);
    gf_lin = '0;
    for (int j = 0; j < GF_M; j++) begin
      if (x[j]) gf_lin ^= m[j];
    end
  endfunction

  // verilog_format: off
  localparam gf_mat_t POW2    = frobenius_matrix(1);
  localparam gf_mat_t POW4    = frobenius_matrix(2);
  localparam gf_mat_t SQRT    = frobenius_matrix(GF_M - 1);
  // verilog_format: on

  // primitive cube root of unity, alpha^341
  localparam gf_t OMEGA = gf_alpha_pow(GF_ORDER / 3);

  // ---------------------------------------------------------------------------
  // (x)^(-1/2), zero at zero
  // ---------------------------------------------------------------------------
  function automatic gf_tbl_t inv_sqrt_table();
    gf_tbl_t pw;
    int      e_out;
    pw = exp_table();
    inv_sqrt_table[0] = '0;
    for (int e = 0; e < GF_ORDER; e++) begin
      // 512 is the inverse of 2 modulo 1023
      e_out = (GF_ORDER - ((GF_SIZE / 2) * e) % GF_ORDER) % GF_ORDER;
      inv_sqrt_table[pw[e]] = pw[e_out];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cube root of each nonzero cube
  // ---------------------------------------------------------------------------
  function automatic gf_ent_t [GF_SIZE-1:0] cube_root_table();
    gf_tbl_t pw;
    gf_t     cube;
    pw = exp_table();
    for (int n = 0; n < GF_SIZE; n++) begin
      cube_root_table[n] = '0;
    end
    for (int e = 0; e < GF_ORDER; e++) begin
      cube = pw[(3*e)%GF_ORDER];
      if (!cube_root_table[cube].ok) cube_root_table[cube] = '{ok: 1'b1, val: pw[e]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Roots of u^3 + u + k, kept for the values of k that give three distinct
  // roots in the field
  // ---------------------------------------------------------------------------
  function automatic cub_ent_t [GF_SIZE-1:0] cubic_table();
    logic    [GF_SIZE-1:0][1:0] count;
    gf_tbl_t                    first;
    gf_tbl_t                    second;
    gf_t                        u;
    gf_t                        k;
    for (int n = 0; n < GF_SIZE; n++) begin
      count[n]  = '0;
      first[n]  = '0;
      second[n] = '0;
    end
    for (int n = 0; n < GF_SIZE; n++) begin
      u = gf_t'(n);
      k = gf_mul(gf_mul(u, u), u) ^ u;
      if (count[k] == 2'd0) first[k] = u;
      if (count[k] == 2'd1) second[k] = u;
      if (count[k] != 2'd3) count[k] = count[k] + 2'd1;
    end
    for (int n = 0; n < GF_SIZE; n++) begin
      cubic_table[n] = (count[n] == 2'd3) ? '{ok: 1'b1, u1: second[n], u0: first[n]} : '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bit index of each locator; zero and the shortened exponents 1020..1022
  // have none
  // ---------------------------------------------------------------------------
  function automatic log_ent_t [GF_SIZE-1:0] log_index_table();
    gf_tbl_t pw;
    pw = exp_table();
    for (int n = 0; n < GF_SIZE; n++) begin
      log_index_table[n] = '0;
    end
    for (int e = 0; e < BCH_N; e++) begin
      log_index_table[pw[e]] = '{ok: 1'b1, idx: POS_W'(BCH_N - 1 - e)};
    end
  endfunction

  // verilog_format: off
  localparam gf_tbl_t                INV_SQRT  = inv_sqrt_table();
  localparam gf_ent_t  [GF_SIZE-1:0] CUBE_ROOT = cube_root_table();
  localparam cub_ent_t [GF_SIZE-1:0] CUBIC     = cubic_table();
  localparam log_ent_t [GF_SIZE-1:0] LOG_INDEX = log_index_table();
  // verilog_format: on

  /* verilator lint_on UNUSEDPARAM */

endpackage

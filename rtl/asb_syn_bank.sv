// =============================================================================
// asb_syn_bank.sv : syndrome store bank of one channel
// =============================================================================

// Hierarchy kept in synthesis, so that each of the two forms is built once.
// A flat build of the 192 copies needs more memory than synthesis is given.
(* keep_hierarchy *)
module asb_syn_bank
  import asb_pkg::*;
#(
  parameter int ENTRIES = 11
) (
  input logic i_clk,
  input logic i_rst_n,

  // restart and block event
  input logic              i_wipe,
  input logic              i_load,
  input logic [SLOT_W-1:0] i_load_slot,

  // accumulator terms: P(r) of each emitted row whose column is set
  input logic                                        i_acc_add,
  input logic                                        i_acc_clr,
  input logic [MAX_ROWS_TICK-1:0]                    i_acc_row_en,
  input logic [      ENTRIES-1:0][MAX_ROWS_TICK-1:0] i_acc_bits,
  input logic [MAX_ROWS_TICK-1:0][        SYN_W-1:0] i_acc_pos,

  // entry operations
  input logic               i_clr,
  input logic [ SLOT_W-1:0] i_clr_slot,
  input logic [CW_HI_W-1:0] i_clr_hi,
  input logic               i_upd,
  input logic [ SLOT_W-1:0] i_upd_slot,
  input logic [CW_HI_W-1:0] i_upd_hi,
  input logic [  SYN_W-1:0] i_upd_val,
  input logic               i_arr,
  input logic [ SLOT_W-1:0] i_arr_slot,
  input logic [CW_HI_W-1:0] i_arr_hi,
  input logic [  SYN_W-1:0] i_arr_val,

  // read and flags
  input  logic                              i_rd,
  input  logic [   SLOT_W-1:0]              i_rd_slot,
  input  logic [  CW_HI_W-1:0]              i_rd_hi,
  output logic [    SYN_W-1:0]              o_rd_syn,
  output logic [WIN_SLOTS-1:0][ENTRIES-1:0] o_nz,
  output logic [WIN_SLOTS-1:0]              o_nzany_r
);

  logic [  SYN_W-1:0] syn_r  [WIN_SLOTS] [ENTRIES];
  logic [  SYN_W-1:0] syn_nxt[WIN_SLOTS] [ENTRIES];
  logic [  SYN_W-1:0] acc_r  [  ENTRIES];

  // ---------------------------------------------------------------------------
  // Reset copies, one per group slot and one for the accumulator and flags
  // ---------------------------------------------------------------------------
  // Each copy resets some 330 flops. The entries leave reset one cycle after
  // the bank input, before any operation can reach them.
  logic [WIN_SLOTS:0] rst_n;

  for (genvar s = 0; s <= WIN_SLOTS; s++) begin : g_rst
    (* keep *) logic rst_n_r;

    always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

    assign rst_n[s] = rst_n_r;
  end

  // ---------------------------------------------------------------------------
  // Group slots: clear, then XOR; a wipe or a load replaces the entry
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < WIN_SLOTS; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        syn_nxt[s][e] = syn_r[s][e];
        if (i_clr && (i_clr_slot == SLOT_W'(s)) && (i_clr_hi == CW_HI_W'(e))) syn_nxt[s][e] = '0;
        if (i_upd && (i_upd_slot == SLOT_W'(s)) && (i_upd_hi == CW_HI_W'(e))) syn_nxt[s][e] ^= i_upd_val;
        if (i_arr && (i_arr_slot == SLOT_W'(s)) && (i_arr_hi == CW_HI_W'(e))) syn_nxt[s][e] ^= i_arr_val;
        if (i_load && (i_load_slot == SLOT_W'(s))) syn_nxt[s][e] = acc_r[e];
        if (i_wipe) syn_nxt[s][e] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WIN_SLOTS; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        syn_r[s][e] <= rst_n[s] ? syn_nxt[s][e] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  logic [SYN_W-1:0] acc_term[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      acc_term[e] = '0;
      for (int k = 0; k < MAX_ROWS_TICK; k++) begin
        acc_term[e] ^= i_acc_pos[k] & {SYN_W{i_acc_add && i_acc_row_en[k] && i_acc_bits[e][k]}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n[WIN_SLOTS]) begin
        acc_r[e] <= '0;
      end else begin
        acc_r[e] <= (i_acc_clr ? '0 : acc_r[e]) ^ acc_term[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read and flags
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rd_syn = '0;
    for (int s = 0; s < WIN_SLOTS; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        o_nz[s][e] = |syn_r[s][e];
        if (i_rd && (i_rd_slot == SLOT_W'(s)) && (i_rd_hi == CW_HI_W'(e))) o_rd_syn = syn_r[s][e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WIN_SLOTS; s++) begin
      o_nzany_r[s] <= rst_n[WIN_SLOTS] && (|o_nz[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  // The bank input reset is itself a register copy that starts undefined, so
  // the operation checks start once it has been seen low.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (i_rst_n === 1'b0) reset_seen_r <= 1'b1;
  end

  // a restart tick emits no rows and completes no block
  a_wipe_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_wipe |-> !i_load && !i_arr);

  // arrivals go to the finishing slot, the load to the one after it
  a_load_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_load && i_arr |-> (i_arr_slot != i_load_slot));

  a_load_range : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_load |-> (int'(i_load_slot) < WIN_SLOTS));
  a_clr_range : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_clr |-> (int'(i_clr_slot) < WIN_SLOTS) && (int'(i_clr_hi) < ENTRIES));
  a_upd_in_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_upd |-> (int'(i_upd_slot) < WIN_SLOTS) && (int'(i_upd_hi) < ENTRIES));
  a_arr_range : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_arr |-> (int'(i_arr_slot) < WIN_SLOTS) && (int'(i_arr_hi) < ENTRIES));

  // rows of a tick fill the lanes from 0
  a_acc_rows_lead : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    (i_acc_row_en & (i_acc_row_en + 1'b1)) == '0);
  a_acc_add_rows : assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_acc_add |-> (|i_acc_row_en));

  // every reset copy empties what it drives at the next edge
  for (genvar s = 0; s < WIN_SLOTS; s++) begin : g_chk_slot
    a_reset_slot : assert property (@(posedge i_clk)
      !rst_n[s] |=> (o_nz[s] == '0));
  end

  logic [ENTRIES-1:0] acc_nz;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) acc_nz[e] = |acc_r[e];
  end

  a_reset_acc : assert property (@(posedge i_clk)
    !rst_n[WIN_SLOTS] |=> (acc_nz == '0) && (o_nzany_r == '0));
  // verilog_format: on
`endif

endmodule

// =============================================================================
// asb_syn_store.sv : group syndrome store and column accumulator
// =============================================================================

module asb_syn_store
  import asb_pkg::*;
  import asb_syn_pkg::*;
#(
  parameter int NUM_CH      = MAX_CH,
  parameter int BUILT_BANKS = BANKS
) (
  input logic i_clk,
  input logic i_rst_n,

  // tick in the emission stage and the syndromes of its rows
  /* verilator lint_off UNUSEDSIGNAL */
  input syn_tick_t                                i_tick,  // lanes only, the rest in assertions
  /* verilator lint_on UNUSEDSIGNAL */
  input logic      [MAX_ROWS_TICK-1:0][SYN_W-1:0] i_syn,
  input logic      [       NUM_CH-1:0]            i_wipe,  // assertions only

  // accumulator terms of the emitted rows, controls per bank
  input acc_ctl_t [        BANKS-1:0]               i_acc,
  input logic     [MAX_ROWS_TICK-1:0][ROW_BITS-1:0] i_acc_rows,

  // store operations of the tick common to every bank, one copy per channel
  input store_op_t [NUM_CH-1:0] i_op,

  // issue read
  input  logic                          i_iss_valid,
  input  iss_t                          i_iss,
  input  logic [BANKS-1:0]              i_iss_lane_valid,
  input  logic [BANKS-1:0][CW_HI_W-1:0] i_iss_lane_hi,
  output logic                          o_rd_valid,
  output iss_t                          o_rd_iss,
  output logic [BANKS-1:0]              o_rd_lane_valid,
  output logic [BANKS-1:0][CW_HI_W-1:0] o_rd_lane_hi,
  output logic [BANKS-1:0][  SYN_W-1:0] o_rd_syn,

  // own clears
  input logic [ BANKS-1:0]              i_clr_valid,
  input ch_t                            i_clr_ch,
  input logic [SLOT_W-1:0]              i_clr_slot,
  input logic [ BANKS-1:0][CW_HI_W-1:0] i_clr_hi,

  // crossing updates, one per channel and bank
  input logic [NUM_CH-1:0][BANKS-1:0]              i_upd_valid,
  input logic [NUM_CH-1:0][BANKS-1:0][ SLOT_W-1:0] i_upd_slot,
  input logic [NUM_CH-1:0][BANKS-1:0][CW_HI_W-1:0] i_upd_hi,
  input logic [NUM_CH-1:0][BANKS-1:0][  SYN_W-1:0] i_upd_val,

  // flags
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0][BLK_ROWS-1:0] o_nz,
  output logic [NUM_CH-1:0][WIN_SLOTS-1:0]               o_nzany
);

  // entries of bank b: codewords b + 48 hi below 510
  function automatic int bank_entries(int b);
    bank_entries = (BLK_ROWS - b + BANKS - 1) / BANKS;
  endfunction

  // ---------------------------------------------------------------------------
  // Store operations of the syndrome stage, decoded per bank
  // ---------------------------------------------------------------------------
  // The operations of a tick and the row syndrome of the lane that falls in a
  // bank are decoded in the emission stage and registered once for each
  // channel and bank, to avoid one register driving the entries of every
  // channel. The operations common to every bank come from the channel's own
  // copy in the emitter.
  logic      [MAX_ROWS_TICK-1:0]                  lane_wr;
  bank_ctl_t [       NUM_CH-1:0][BUILT_BANKS-1:0] ctl_nxt;
  logic      [  BUILT_BANKS-1:0][      SYN_W-1:0] arr_val_nxt;

  always_comb begin
    for (int k = 0; k < MAX_ROWS_TICK; k++) lane_wr[k] = i_tick.valid && i_tick.wr && i_tick.row_valid[k];
  end

  for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_ctl
    logic               arr;
    logic [CW_HI_W-1:0] arr_hi;

    always_comb begin
      arr            = 1'b0;
      arr_hi         = '0;
      arr_val_nxt[b] = '0;
      for (int k = 0; k < MAX_ROWS_TICK; k++) begin
        if (lane_wr[k] && (i_tick.bank[k] == CW_BANK_W'(b))) begin
          arr            = 1'b1;
          arr_hi         = i_tick.hi[k];
          arr_val_nxt[b] = i_syn[k];
        end
      end

      for (int c = 0; c < NUM_CH; c++) begin
        ctl_nxt[c][b].wipe      = i_op[c].wipe;
        ctl_nxt[c][b].load      = i_op[c].load;
        ctl_nxt[c][b].ch        = i_op[c].ch;
        ctl_nxt[c][b].slot      = i_op[c].slot;
        ctl_nxt[c][b].load_slot = i_op[c].load_slot;
        ctl_nxt[c][b].arr       = arr;
        ctl_nxt[c][b].arr_hi    = arr_hi;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One bank instance per channel and bank, holding every group slot
  // ---------------------------------------------------------------------------
  logic [    BANKS-1:0][       SYN_W-1:0] bank_rd   [NUM_CH];
  logic [    BANKS-1:0][   WIN_SLOTS-1:0] bank_nzany[NUM_CH];
  logic [WIN_SLOTS-1:0][BANK_ENTRIES-1:0] bank_nz   [NUM_CH] [BANKS];

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic ch_clr;
    logic ch_rd;

    assign ch_clr = (i_clr_ch == ch_t'(c));
    assign ch_rd  = (i_iss.ch == ch_t'(c));

    for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_bank
      localparam int ENTRIES = bank_entries(b);

      // syndrome stage copies, and the bank's own copy of the reset
      (* keep *)logic                  rst_n_r;
      (* keep *)bank_ctl_t             ctl_r;
      (* keep *)logic      [SYN_W-1:0] arr_val_r;

      always_ff @(posedge i_clk) begin
        rst_n_r   <= i_rst_n;
        ctl_r     <= ctl_nxt[c][b];
        arr_val_r <= arr_val_nxt[b];
        if (!i_rst_n) begin
          ctl_r.wipe <= 1'b0;
          ctl_r.load <= 1'b0;
          ctl_r.arr  <= 1'b0;
        end
      end

      logic                                    own;
      logic                                    wipe;
      logic                                    load;
      logic                                    acc_add;
      logic [  ENTRIES-1:0][MAX_ROWS_TICK-1:0] acc_bits;
      logic [WIN_SLOTS-1:0][      ENTRIES-1:0] nz;

      assign own     = (ctl_r.ch == ch_t'(c));
      assign wipe    = ctl_r.wipe && own;
      assign load    = ctl_r.load && own;
      assign acc_add = i_acc[b].add && (i_acc[b].ch == ch_t'(c));

      for (genvar e = 0; e < ENTRIES; e++) begin : g_acc
        for (genvar k = 0; k < MAX_ROWS_TICK; k++) begin : g_row
          assign acc_bits[e][k] = i_acc_rows[k][b+BANKS*e];
        end
      end

      asb_syn_bank #(
        .ENTRIES(ENTRIES)
      ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n_r),
        .i_wipe      (wipe),
        .i_load      (load),
        .i_load_slot (ctl_r.load_slot),
        .i_acc_add   (acc_add),
        .i_acc_clr   (wipe || load),
        .i_acc_row_en(i_acc[b].row_en),
        .i_acc_bits  (acc_bits),
        .i_acc_pos   (i_acc[b].pos),
        .i_clr       (i_clr_valid[b] && ch_clr),
        .i_clr_slot  (i_clr_slot),
        .i_clr_hi    (i_clr_hi[b]),
        .i_upd       (i_upd_valid[c][b]),
        .i_upd_slot  (i_upd_slot[c][b]),
        .i_upd_hi    (i_upd_hi[c][b]),
        .i_upd_val   (i_upd_val[c][b]),
        .i_arr       (ctl_r.arr && own),
        .i_arr_slot  (ctl_r.slot),
        .i_arr_hi    (ctl_r.arr_hi),
        .i_arr_val   (arr_val_r),
        .i_rd        (ch_rd),
        .i_rd_slot   (i_iss.slot),
        .i_rd_hi     (i_iss_lane_hi[b]),
        .o_rd_syn    (bank_rd[c][b]),
        .o_nz        (nz),
        .o_nzany_r   (bank_nzany[c][b])
      );

      for (genvar s = 0; s < WIN_SLOTS; s++) begin : g_slot
        assign bank_nz[c][b][s] = BANK_ENTRIES'(nz[s]);
      end
    end

    // banks left out of a layout build read as empty
    for (genvar b = BUILT_BANKS; b < BANKS; b++) begin : g_absent
      assign bank_rd[c][b]    = '0;
      assign bank_nzany[c][b] = '0;
      assign bank_nz[c][b]    = '0;
    end
  end

  // codeword order
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < WIN_SLOTS; s++) begin
        o_nz[c][s] = '0;
        for (int b = 0; b < BANKS; b++) begin
          for (int e = 0; e < BANK_ENTRIES; e++) begin
            if (b + BANKS * e < BLK_ROWS) o_nz[c][s][b+BANKS*e] = bank_nz[c][b][s][e];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue read, registered
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][SYN_W-1:0] rd_syn;

  always_comb begin
    rd_syn = '0;
    for (int c = 0; c < NUM_CH; c++) rd_syn |= bank_rd[c];
  end

  always_ff @(posedge i_clk) begin
    o_rd_valid      <= i_iss_valid;
    o_rd_iss        <= i_iss;
    o_rd_lane_valid <= i_iss_valid ? i_iss_lane_valid : '0;
    o_rd_lane_hi    <= i_iss_lane_hi;
    o_rd_syn        <= rd_syn;
    if (!i_rst_n) begin
      o_rd_valid      <= 1'b0;
      o_rd_lane_valid <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot nonzero flags, two register stages behind the store
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][WIN_SLOTS-1:0] nzany;

  always_comb begin
    nzany = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BANKS; b++) nzany[c] |= bank_nzany[c][b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_nzany <= '0;
    end else begin
      o_nzany <= nzany;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_iss_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_iss_valid |-> (int'(i_iss.ch) < NUM_CH) && (int'(i_iss.slot) < WIN_SLOTS));
  a_clr_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_clr_valid) |-> (int'(i_clr_ch) < NUM_CH) && (int'(i_clr_slot) < WIN_SLOTS));
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk_ch
    a_load_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op[c].load |-> (int'(i_op[c].load_slot) < WIN_SLOTS));

    // every channel copy holds the operations of the tick beside it
    // verilog_format: off
    a_op_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_op[c].wipe == (i_tick.valid && i_tick.wipe)) && (i_op[c].load == (i_tick.valid && i_tick.evt))
      && (i_op[c].ch == i_tick.ch) && (i_op[c].slot == i_tick.slot)
      && (i_op[c].load_slot == slot_add(i_tick.slot, SLOT_W'(1))));
    // verilog_format: on

    for (genvar b = 0; b < BANKS; b++) begin : g_chk_bank
      // verilog_format: off
      a_upd_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_upd_valid[c][b] |-> (int'(i_upd_slot[c][b]) < WIN_SLOTS)
                              && (int'(i_upd_hi[c][b]) < bank_entries(b)));
      // verilog_format: on
    end

    // every bank copy wipes exactly the channels that the stage tick restarts
    for (genvar b = 0; b < BUILT_BANKS; b++) begin : g_chk_copy
      a_wipe_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) g_ch[c].g_bank[b].wipe == i_wipe[c]);
    end
  end
`endif

endmodule

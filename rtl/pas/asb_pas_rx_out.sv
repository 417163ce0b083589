// =============================================================================
// asb_pas_rx_out.sv : receive group FIFO, gearbox and client stream
// =============================================================================

module asb_pas_rx_out
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N,
  parameter int BYTES      = GROUP_BITS / 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // from the dematcher
  input logic                           i_valid,
  input logic        [LANES-1:0][N-1:0] i_bits,
  input logic        [LANES-1:0]        i_invalid,
  input logic        [LANES-1:0]        i_range,
  input pas_rx_tag_t                    i_tag,

  // client stream
  output logic                  o_tvalid,
  input  logic                  i_tready,
  output logic [GROUP_BITS-1:0] o_tdata,
  output logic [     BYTES-1:0] o_tkeep,
  output logic [           1:0] o_tuser,
  output logic                  o_tlast,

  // credits, idle and block counts
  output logic                 o_credit,
  output logic                 o_idle,
  output logic [BLK_CNT_W-1:0] o_invalid_count,
  output logic [BLK_CNT_W-1:0] o_range_count
);

  // ---------------------------------------------------------------------------
  // Widths and entry format
  // ---------------------------------------------------------------------------
  localparam int POS_W = $clog2(2 * GROUP_BITS + 1);  // bit positions of the gearbox
  localparam int AW = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam int STORED_W = $clog2(FIFO_DEPTH + 1);

  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    logic                  last;
    logic                  frame_error;
    logic [LANES-1:0]      bad;          // invalid, out-of-range or flagged block
    logic [K_W-1:0]        k;
    pos_t                  size;         // L k bits
    logic [GROUP_BITS-1:0] bits;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // Input register and block counts
  // ---------------------------------------------------------------------------
  logic                        in_valid_r;
  logic [LANES-1:0][    N-1:0] in_bits_r;
  logic [LANES-1:0]            in_bad_r;
  logic                        in_last_r;
  logic                        in_error_r;
  logic [  K_W-1:0]            in_k_r;
  logic [LANES-1:0][POS_W-1:0] in_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r      <= 1'b0;
      o_invalid_count <= '0;
      o_range_count   <= '0;
    end else begin
      in_valid_r      <= i_valid;
      o_invalid_count <= i_valid ? BLK_CNT_W'($countones(i_invalid)) : '0;
      o_range_count   <= i_valid ? BLK_CNT_W'($countones(i_range)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    in_bits_r  <= i_bits;
    in_bad_r   <= i_invalid | i_range | {LANES{i_tag.flagged}};
    in_last_r  <= i_tag.last;
    in_error_r <= i_tag.frame_error;
    in_k_r     <= i_tag.k;
    for (int j = 0; j < LANES; j++) begin
      in_offset_r[j] <= POS_W'(j) * POS_W'(i_tag.k);
    end
  end

  // ---------------------------------------------------------------------------
  // Compaction
  // ---------------------------------------------------------------------------
  // Lane j moves to bit j k of the group. The bits above k are masked, so the
  // padding of the last client byte is zero whatever the dematcher leaves there.
  logic   [GROUP_BITS-1:0] packed_bits;
  logic   [         N-1:0] k_mask;
  entry_t                  wr_entry;
  logic                    wr_valid_r;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      k_mask[p] = (p < int'(in_k_r));
    end
    packed_bits = '0;
    for (int j = 0; j < LANES; j++) begin
      packed_bits |= GROUP_BITS'(in_bits_r[j] & k_mask) << in_offset_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_valid_r <= 1'b0;
    else wr_valid_r <= in_valid_r;
  end

  always_ff @(posedge i_clk) begin
    wr_entry.last        <= in_last_r;
    wr_entry.frame_error <= in_error_r;
    wr_entry.bad         <= in_bad_r;
    wr_entry.k           <= in_k_r;
    wr_entry.size        <= POS_W'(LANES) * POS_W'(in_k_r);
    wr_entry.bits        <= packed_bits;
  end

  // ---------------------------------------------------------------------------
  // Group FIFO
  // ---------------------------------------------------------------------------
  entry_t                rd_entry;
  logic   [      AW-1:0] wr_ptr_r;
  logic   [      AW-1:0] rd_ptr_r;
  logic   [STORED_W-1:0] stored_r;
  logic                  rd_issue;
  logic                  rd_inflight_r;

  asb_ram_1r1w #(
    .DEPTH(FIFO_DEPTH),
    .WIDTH(ENTRY_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (wr_valid_r),
    .i_waddr(wr_ptr_r),
    .i_wdata(wr_entry),
    .i_re   (rd_issue),
    .i_raddr(rd_ptr_r),
    .o_rdata(rd_entry)
  );

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(FIFO_DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      stored_r      <= '0;
      rd_inflight_r <= 1'b0;
      o_credit      <= 1'b0;
    end else begin
      if (wr_valid_r) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (rd_issue) rd_ptr_r <= next_ptr(rd_ptr_r);
      stored_r      <= stored_r + STORED_W'(wr_valid_r) - STORED_W'(rd_issue);
      rd_inflight_r <= rd_issue;
      o_credit      <= rd_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Head and skid registers
  // ---------------------------------------------------------------------------
  entry_t       head_r;
  entry_t       skid_r;
  logic         head_valid_r;
  logic         skid_valid_r;
  logic         pop;
  logic         head_keep;
  logic   [1:0] held;

  assign head_keep = head_valid_r && !pop;
  assign held      = 2'(head_keep) + 2'(skid_valid_r) + 2'(rd_inflight_r);

  // a read is issued only when its entry will find a free register
  assign rd_issue  = (stored_r != '0) && (held <= 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_keep || skid_valid_r || rd_inflight_r;
      skid_valid_r <= (head_keep && (skid_valid_r || rd_inflight_r)) || (skid_valid_r && rd_inflight_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!head_keep) head_r <= skid_valid_r ? skid_r : rd_entry;
    if (head_keep != skid_valid_r) skid_r <= rd_entry;
  end

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  // Two beat slots. Slot 0 is the client beat on the output. The gearbox
  // counts complete slots (full, or closed by the last group of a frame) and
  // the bits of the partial slot behind them. A frame's last group rounds the
  // count up to the next slot, so the next frame starts on a beat boundary.
  typedef struct packed {
    logic             last;
    logic [BYTES-1:0] keep;
    logic             flagged;  // TUSER[0]
    logic             error;    // TUSER[1]
  } slot_t;

  localparam slot_t SLOT_EMPTY = '{last: 1'b0, keep: '1, flagged: 1'b0, error: 1'b0};

  logic  [1:0][GROUP_BITS-1:0] data_r;
  slot_t [1:0]                 slot_r;
  logic  [1:0]                 full_r;  // complete slots, 0 to 2
  pos_t                        part_r;  // bits in the partial slot
  logic                        frame_bad_r;
  logic                        valid_r;

  function automatic logic [BYTES-1:0] keep_of(pos_t bits);
    logic [BYTES-1:0] keep;
    for (int i = 0; i < BYTES; i++) begin
      keep[i] = (bits > pos_t'(8 * i));
    end
    return keep;
  endfunction

  // placement of the head group behind the partial slot
  logic [2*GROUP_BITS-1:0] shifted;
  pos_t                    end_pos;  // partial bits plus the group
  pos_t                    room;  // free bits of the partial slot
  logic                    fit_stay;
  logic                    spill;
  logic                    bad_low;
  logic                    bad_high;
  logic                    group_bad;

  always_comb begin
    shifted  = (2 * GROUP_BITS)'(head_r.bits) << part_r;
    end_pos  = part_r + head_r.size;
    room     = pos_t'(GROUP_BITS) - part_r;
    spill    = end_pos > pos_t'(GROUP_BITS);
    fit_stay = (full_r == 2'd0) || ((full_r == 2'd1) && !spill);

    // blocks with bits in the partial slot, and in the slot after it
    bad_low  = 1'b0;
    bad_high = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      if (pos_t'(j) * pos_t'(head_r.k) < room) bad_low |= head_r.bad[j];
      if (pos_t'(j + 1) * pos_t'(head_r.k) > room) bad_high |= head_r.bad[j];
    end
    group_bad = (|head_r.bad) || head_r.frame_error;
  end

  // Both outcomes of the output handshake are prepared from registers, and
  // TREADY only selects between them, to keep the input port off the long
  // paths of the gearbox.
  logic                              emit;
  logic  [      1:0][GROUP_BITS-1:0] data_next  [2];
  slot_t [      1:0]                 slot_next  [2];
  logic  [      1:0]                 full_next  [2];
  pos_t                              part_next  [2];
  logic                              bad_next   [2];
  logic  [BYTES-1:0]                 tail_keep;
  logic                              tail_error;

  // An emission leaves at most one complete slot, and a complete slot has
  // no partial bits behind it, so every group fits after an emission.
  assign emit = valid_r && i_tready;
  assign pop = head_valid_r && (emit || fit_stay);

  assign tail_keep = keep_of(spill ? end_pos - pos_t'(GROUP_BITS) : end_pos);
  assign tail_error = frame_bad_r || group_bad;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [1:0] base;  // complete slots after the emission
      logic       take;
      logic       occupied_low;
      logic       occupied_high;

      base            = (e == 1) ? full_r - 2'd1 : full_r;
      take            = head_valid_r && ((e == 1) || fit_stay);
      occupied_low    = (base != 2'd0) || (part_r != '0);
      occupied_high   = (base == 2'd2) || ((base == 2'd1) && (part_r != '0));

      // emission
      data_next[e][0] = (e == 1) ? data_r[1] : data_r[0];
      data_next[e][1] = (e == 1) ? '0 : data_r[1];
      slot_next[e][0] = (e == 1) ? slot_r[1] : slot_r[0];
      slot_next[e][1] = (e == 1) ? SLOT_EMPTY : slot_r[1];

      // slots that hold no bits may hold stale data after reset
      if (!occupied_low) data_next[e][0] = '0;
      if (!occupied_high) data_next[e][1] = '0;

      full_next[e] = base;
      part_next[e] = part_r;
      bad_next[e]  = frame_bad_r;

      // placement of the head group
      if (take) begin
        if (base == 2'd0) begin
          data_next[e][0] |= shifted[GROUP_BITS-1:0];
          data_next[e][1] |= shifted[2*GROUP_BITS-1:GROUP_BITS];
          slot_next[e][0].flagged |= bad_low;
          slot_next[e][1].flagged |= bad_high;
        end else begin
          data_next[e][1] |= shifted[GROUP_BITS-1:0];
          slot_next[e][1].flagged |= bad_low;
        end

        if (head_r.last) begin
          if (spill || (base != 2'd0)) begin
            slot_next[e][1].last  = 1'b1;
            slot_next[e][1].keep  = tail_keep;
            slot_next[e][1].error = tail_error;
            full_next[e]          = 2'd2;
          end else begin
            slot_next[e][0].last  = 1'b1;
            slot_next[e][0].keep  = tail_keep;
            slot_next[e][0].error = tail_error;
            full_next[e]          = 2'd1;
          end
          part_next[e] = '0;
          bad_next[e]  = 1'b0;
        end else begin
          if (end_pos >= pos_t'(GROUP_BITS)) begin
            full_next[e] = base + 2'd1;
            part_next[e] = end_pos - pos_t'(GROUP_BITS);
          end else begin
            part_next[e] = end_pos;
          end
          bad_next[e] = frame_bad_r || group_bad;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r      <= {SLOT_EMPTY, SLOT_EMPTY};
      full_r      <= '0;
      part_r      <= '0;
      frame_bad_r <= 1'b0;
      valid_r     <= 1'b0;
    end else begin
      slot_r      <= slot_next[emit];
      full_r      <= full_next[emit];
      part_r      <= part_next[emit];
      frame_bad_r <= bad_next[emit];
      valid_r     <= (full_next[emit] != 2'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_next[emit];
  end

  // ---------------------------------------------------------------------------
  // Client stream and idle
  // ---------------------------------------------------------------------------
  assign o_tvalid = valid_r && i_rst_n;
  assign o_tdata  = data_r[0];
  assign o_tkeep  = slot_r[0].keep;
  assign o_tlast  = slot_r[0].last;
  assign o_tuser  = {slot_r[0].error, slot_r[0].flagged};

  // The idle flag lags the state by one cycle. This is safe because a group
  // read from the FIFO is held in the head registers before its credit is
  // counted by the intake, and the intake waits for every credit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_idle <= 1'b0;
    else
      o_idle <= !in_valid_r && !wr_valid_r && (stored_r == '0) && !rd_inflight_r && !head_valid_r && !skid_valid_r
                && (full_r == 2'd0) && (part_r == '0);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> (stored_r < STORED_W'(FIFO_DEPTH)) || rd_issue;
  endproperty
  a_no_overflow: assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> stored_r != '0;
  endproperty
  a_no_underflow: assert property (p_no_underflow);

  property p_held;
    @(posedge i_clk) disable iff (!i_rst_n) held <= 2'd2;
  endproperty
  a_held: assert property (p_held);

  property p_partial;
    @(posedge i_clk) disable iff (!i_rst_n) (part_r < pos_t'(GROUP_BITS)) && ((full_r != 2'd2) || (part_r == '0));
  endproperty
  a_partial: assert property (p_partial);

  property p_valid_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && !i_tready) |=> o_tvalid;
  endproperty
  a_valid_stable: assert property (p_valid_stable);

  property p_payload_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_tvalid && !i_tready) |=> $stable({o_tdata, o_tkeep, o_tlast, o_tuser});
  endproperty
  a_payload_stable: assert property (p_payload_stable);

  property p_keep_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid |-> o_tkeep[0] && ((o_tkeep & (o_tkeep + BYTES'(1))) == '0);
  endproperty
  a_keep_contiguous: assert property (p_keep_contiguous);

  property p_keep_full;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && !o_tlast) |-> (o_tkeep == '1);
  endproperty
  a_keep_full: assert property (p_keep_full);

  property p_error_on_last;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && !o_tlast) |-> !o_tuser[1];
  endproperty
  a_error_on_last: assert property (p_error_on_last);

  property p_reset_valid;
    @(posedge i_clk) !i_rst_n |-> !o_tvalid;
  endproperty
  a_reset_valid: assert property (p_reset_valid);
`endif
  // verilog_format: on

endmodule

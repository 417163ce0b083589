// =============================================================================
// asb_egress_fifo.sv : shared egress FIFO with registered stream output
// =============================================================================

module asb_egress_fifo
  import asb_pkg::*;
#(
  parameter int DEPTH = 64,
  parameter int AW    = $clog2(DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // write side
  input logic                   i_push,
  input logic [  LINE_BITS-1:0] i_data,
  input logic [KEEP_CODE_W-1:0] i_keep,
  input logic                   i_last,
  input logic [       CH_W-1:0] i_dest,
  input logic                   i_user,

  // stream side
  output logic                   o_tvalid,
  input  logic                   i_tready,
  output logic [  LINE_BITS-1:0] o_tdata,
  output logic [LINE_BITS/8-1:0] o_tkeep,
  output logic                   o_tlast,
  output logic [       CH_W-1:0] o_tdest,
  output logic                   o_tuser
);

  // ---------------------------------------------------------------------------
  // Entry format
  // ---------------------------------------------------------------------------
  localparam int KEEP_BYTES = LINE_BITS / 8;

  typedef enum logic [KEEP_CODE_W-1:0] {
    KEEP_FULL  = 2'd0,
    KEEP_TAIL  = 2'd1,  // 40 bytes
    KEEP_TAIL0 = 2'd2,  // 24 bytes, block 0
    KEEP_NONE  = 2'd3
  } keep_e;

  typedef struct packed {
    logic                   user;
    logic [CH_W-1:0]        dest;
    logic                   last;
    logic [KEEP_CODE_W-1:0] keep;
    logic [LINE_BITS-1:0]   data;
  } entry_t;

  typedef struct packed {
    logic                  user;
    logic [CH_W-1:0]       dest;
    logic                  last;
    logic [KEEP_BYTES-1:0] keep;
    logic [LINE_BITS-1:0]  data;
  } beat_t;

  localparam int ENTRY_W = $bits(entry_t);

  function automatic logic [KEEP_BYTES-1:0] keep_mask(logic [KEEP_CODE_W-1:0] code);
    unique case (keep_e'(code))
      KEEP_FULL:  keep_mask = '1;
      KEEP_TAIL:  keep_mask = KEEP_BYTES'({40{1'b1}});
      KEEP_TAIL0: keep_mask = KEEP_BYTES'({24{1'b1}});
      default:    keep_mask = '0;
    endcase
  endfunction

  function automatic beat_t expand(entry_t e);
    beat_t b;
    b.user = e.user;
    b.dest = e.dest;
    b.last = e.last;
    b.keep = keep_mask(e.keep);
    for (int i = 0; i < KEEP_BYTES; i++) begin
      b.data[8*i +: 8] = b.keep[i] ? e.data[8*i +: 8] : 8'd0;
    end
    expand = b;
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  entry_t          wr_entry;
  entry_t          rd_entry;
  logic   [AW-1:0] wr_ptr_r;
  logic   [AW-1:0] rd_ptr_r;
  logic   [  AW:0] ram_cnt_r;
  logic            rd_issue;
  logic            rd_inflight_r;

  assign wr_entry = '{user: i_user, dest: i_dest, last: i_last, keep: i_keep, data: i_data};

  asb_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(ENTRY_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (i_push),
    .i_waddr(wr_ptr_r),
    .i_wdata(wr_entry),
    .i_re   (rd_issue),
    .i_raddr(rd_ptr_r),
    .o_rdata(rd_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      ram_cnt_r     <= '0;
      rd_inflight_r <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_r + AW'(1);
      if (rd_issue) rd_ptr_r <= rd_ptr_r + AW'(1);
      ram_cnt_r     <= ram_cnt_r + (AW + 1)'(i_push) - (AW + 1)'(rd_issue);
      rd_inflight_r <= rd_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Output head and skid registers
  // ---------------------------------------------------------------------------
  beat_t       head_r;
  beat_t       skid_r;
  beat_t       rd_beat;
  logic        head_v_r;
  logic        skid_v_r;
  logic        pop;
  logic        head_keep;
  logic  [1:0] held;

  assign rd_beat   = expand(rd_entry);
  assign pop       = head_v_r && i_tready;
  assign head_keep = head_v_r && !pop;
  assign held      = 2'(head_keep) + 2'(skid_v_r) + 2'(rd_inflight_r);

  // a read is issued only when its data will find a free register
  assign rd_issue  = (ram_cnt_r != '0) && (held <= 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_v_r <= 1'b0;
      skid_v_r <= 1'b0;
    end else begin
      head_v_r <= head_keep || skid_v_r || rd_inflight_r;
      skid_v_r <= (head_keep && (skid_v_r || rd_inflight_r)) || (skid_v_r && rd_inflight_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!head_keep) begin
      head_r <= skid_v_r ? skid_r : rd_beat;
    end
    if (head_keep && !skid_v_r) begin
      skid_r <= rd_beat;
    end else if (!head_keep && skid_v_r) begin
      skid_r <= rd_beat;
    end
  end

  assign o_tvalid = head_v_r;
  assign o_tdata  = head_r.data;
  assign o_tkeep  = head_r.keep;
  assign o_tlast  = head_r.last;
  assign o_tdest  = head_r.dest;
  assign o_tuser  = head_r.user;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (ram_cnt_r < (AW+1)'(DEPTH));
  endproperty
  a_no_overflow: assert property (p_no_overflow);

  property p_held;
    @(posedge i_clk) disable iff (!i_rst_n) held <= 2'd2;
  endproperty
  a_held: assert property (p_held);

  property p_valid_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && !i_tready) |=> o_tvalid;
  endproperty
  a_valid_stable: assert property (p_valid_stable);

  property p_payload_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_tvalid && !i_tready) |=> $stable({o_tdata, o_tkeep, o_tlast, o_tdest, o_tuser});
  endproperty
  a_payload_stable: assert property (p_payload_stable);
`endif
  // verilog_format: on

endmodule

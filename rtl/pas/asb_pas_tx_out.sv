// =============================================================================
// asb_pas_tx_out.sv : transmit group FIFO and amplitude stream
// =============================================================================

module asb_pas_tx_out
  import asb_pas_pkg::*;
#(
  parameter int N          = asb_pas_pkg::N,
  parameter int GROUP_BITS = asb_pas_pkg::GROUP_BITS,
  parameter int FIFO_DEPTH = fifo_depth(N),
  parameter int LANES      = GROUP_BITS / N
) (
  input logic i_clk,
  input logic i_rst_n,

  // from the matcher
  input logic                           i_valid,
  input logic        [LANES-1:0][N-1:0] i_block,
  input pas_tx_tag_t                    i_tag,

  // amplitude stream
  output logic                  o_tvalid,
  input  logic                  i_tready,
  output logic [GROUP_BITS-1:0] o_tdata,
  output logic                  o_tlast,
  output logic                  o_tuser,

  // one FIFO place freed per pulse
  output logic o_credit
);

  localparam int AW = $clog2(FIFO_DEPTH);
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    pas_tx_tag_t           tag;
    logic [GROUP_BITS-1:0] data;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  entry_t               wr_entry;
  entry_t               rd_entry;
  logic   [     AW-1:0] wr_ptr_r;
  logic   [     AW-1:0] rd_ptr_r;
  logic   [COUNT_W-1:0] ram_count_r;
  logic                 rd_issue;
  logic                 rd_inflight_r;

  assign wr_entry = '{tag: '{last: i_tag.last, frame_error: i_tag.last && i_tag.frame_error}, data: i_block};

  asb_ram_1r1w #(
    .DEPTH(FIFO_DEPTH),
    .WIDTH(ENTRY_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (i_valid),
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
      ram_count_r   <= '0;
      rd_inflight_r <= 1'b0;
    end else begin
      if (i_valid) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (rd_issue) rd_ptr_r <= next_ptr(rd_ptr_r);
      ram_count_r   <= ram_count_r + COUNT_W'(i_valid) - COUNT_W'(rd_issue);
      rd_inflight_r <= rd_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Output head and skid registers
  // ---------------------------------------------------------------------------
  logic        [GROUP_BITS-1:0] head_data_r;
  pas_tx_tag_t                  head_tag_r;  // clear while no beat is shown
  entry_t                       skid_r;
  logic                         head_valid_r;
  logic                         skid_valid_r;
  logic                         pop;
  logic                         head_keep;
  logic        [           1:0] held;

  assign pop       = head_valid_r && i_tready;
  assign head_keep = head_valid_r && !pop;
  assign held      = 2'(head_keep) + 2'(skid_valid_r) + 2'(rd_inflight_r);

  // a read is issued only when its data will find a free register
  assign rd_issue  = (ram_count_r != '0) && (held <= 2'd1);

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
    if (!head_keep) head_data_r <= skid_valid_r ? skid_r.data : rd_entry.data;
    if (head_keep != skid_valid_r) skid_r <= rd_entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_tag_r <= '0;
    end else if (!head_keep) begin
      head_tag_r <= skid_valid_r ? skid_r.tag : (rd_inflight_r ? rd_entry.tag : '0);
    end
  end

  assign o_tvalid = i_rst_n && head_valid_r;
  assign o_tdata  = head_data_r;
  assign o_tlast  = head_tag_r.last;
  assign o_tuser  = head_tag_r.frame_error;

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit <= 1'b0;
    end else begin
      o_credit <= pop;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic [COUNT_W:0] stored;

  assign stored = (COUNT_W + 1)'(ram_count_r) + (COUNT_W + 1)'(rd_inflight_r) + (COUNT_W + 1)'(head_valid_r)
                + (COUNT_W + 1)'(skid_valid_r);

  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (stored < (COUNT_W + 1)'(FIFO_DEPTH)));
  a_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue |-> (ram_count_r != '0));
  a_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held <= 2'd2);
  a_valid_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> o_tvalid);
  a_payload_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> $stable({o_tdata, o_tlast, o_tuser}));
  a_user_on_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !o_tlast) |-> !o_tuser);
  a_valid_in_reset: assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid);
`endif
  // verilog_format: on

endmodule

// =============================================================================
// asb_csr_apb.sv : APB4 slave and request side of the core crossing
// =============================================================================

module asb_csr_apb #(
  parameter int APB_ADDR_W = 12,
  parameter int APB_DATA_W = 32,
  parameter int APB_STRB_W = APB_DATA_W / 8,
  parameter int GRACE      = 32,              // APB cycles to wait for the crossing
  parameter int SETTLE     = 14               // APB cycles before the echo is believed
) (
  input logic i_pclk,
  input logic i_presetn,

  // APB4
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  // towards the core domain
  output logic                  o_req,
  output logic                  o_tag,
  output logic                  o_write,
  output logic [APB_ADDR_W-1:0] o_addr,
  output logic [APB_DATA_W-1:0] o_wdata,
  output logic [APB_STRB_W-1:0] o_strb,
  output logic                  o_link_rst,

  // from the core domain
  input logic                  i_ack,
  input logic                  i_link_echo,
  input logic                  i_busy,
  input logic [APB_DATA_W-1:0] i_rdata,
  input logic                  i_err,
  input logic                  i_applied,
  input logic                  i_retry
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_REQ  = 2'd1,
    ST_DONE = 2'd2   // PREADY cycle of an answered access
  } state_e;

  localparam int GRACE_W = $clog2(GRACE + 1);
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  logic ack_s;
  logic echo_s;
  logic busy_s;

  asb_sync #(
    .WIDTH (3),
    .STAGES(2)
  ) u_sync (
    .i_clk  (i_pclk),
    .i_rst_n(i_presetn),
    .i_d    ({i_ack, i_link_echo, i_busy}),
    .o_q    ({ack_s, echo_s, busy_s})
  );

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------
  // The APB reset moves the request toggle back to zero. The reset
  // indication is held until the core echoes it, and the link opens only
  // once the echo has fallen again. The core drops its echo only when it is
  // idle and in step with the toggle it sees, so the first request after
  // the link opens is never confused with one sent before the reset.
  //
  // An echo launched before the core saw this reset can still arrive up to
  // four core cycles plus four APB cycles after the reset began, and would
  // open the link early after resets in quick succession. The echo is
  // therefore ignored for SETTLE APB cycles after the reset, which covers
  // that time while the core clock period is at most twice the APB period.
  logic                link_rst_r;
  logic                link_up_r;
  logic [SETTLE_W-1:0] settle_r;
  logic                ready;

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      link_rst_r <= 1'b1;
      link_up_r  <= 1'b0;
      settle_r   <= '0;
    end else begin
      if (settle_r != SETTLE_W'(SETTLE)) settle_r <= settle_r + SETTLE_W'(1);
      if (echo_s && (settle_r == SETTLE_W'(SETTLE))) link_rst_r <= 1'b0;
      if (!link_rst_r && !echo_s) link_up_r <= 1'b1;
    end
  end

  assign o_link_rst = link_rst_r;

  // The core reset indication only holds requests back. The answer word
  // alone decides the outcome of a request, so neither a late nor a missed
  // indication can change it.
  assign ready = link_up_r && !echo_s && !busy_s;

  // ---------------------------------------------------------------------------
  // Access state
  // ---------------------------------------------------------------------------
  state_e               state_r;
  state_e               state_nxt;
  logic   [GRACE_W-1:0] grace_r;
  logic                 access;
  logic                 in_step;
  logic                 start;
  logic                 done_ok;
  logic                 done_err;
  logic                 pready_r;

  assign access  = i_psel && i_penable && !pready_r;
  assign in_step = (ack_s == o_req);

  always_comb begin
    state_nxt = state_r;
    start     = 1'b0;
    done_ok   = 1'b0;
    done_err  = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (access) begin
          if (ready && in_step) begin
            start     = 1'b1;
            state_nxt = ST_REQ;
          end else if (grace_r == GRACE_W'(GRACE)) begin
            done_err = 1'b1;
          end
        end
      end
      ST_REQ: begin
        // An applied request completes. A request refused by a core in reset
        // ends with PSLVERR, and one refused while the core was realigning
        // after an APB reset is sent again.
        if (in_step) begin
          if (i_applied) begin
            done_ok   = 1'b1;
            state_nxt = ST_DONE;
          end else if (i_retry) begin
            state_nxt = ST_IDLE;
          end else begin
            done_err  = 1'b1;
            state_nxt = ST_DONE;
          end
        end
      end
      ST_DONE: begin
        state_nxt = ST_IDLE;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      state_r   <= ST_IDLE;
      grace_r   <= '0;
      pready_r  <= 1'b0;
      o_pslverr <= 1'b0;
      o_prdata  <= '0;
    end else begin
      state_r   <= state_nxt;
      pready_r  <= done_ok || done_err;
      o_pslverr <= done_err || (done_ok && i_err);
      if (done_ok) o_prdata <= i_rdata;
      else if (done_err) o_prdata <= '0;

      // the wait for the crossing counts from the first access cycle
      if (!access) grace_r <= '0;
      else if (grace_r != GRACE_W'(GRACE)) grace_r <= grace_r + GRACE_W'(1);
    end
  end

  // PREADY is gated by the reset input itself, so that no access completes
  // at an edge that resets the slave, the first one included.
  assign o_pready = i_presetn && pready_r;

  // ---------------------------------------------------------------------------
  // Request toggle and payload
  // ---------------------------------------------------------------------------
  // The payload is data, held from a start until the next one. Its tag is
  // the toggle value of that start, so the core can tell a toggle moved back
  // by an APB reset, which leaves the tag behind, from a new request.
  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      o_req <= 1'b0;
    end else if (start) begin
      o_req <= !o_req;
    end
  end

  always_ff @(posedge i_pclk) begin
    if (i_presetn && start) begin
      o_tag   <= !o_req;
      o_write <= i_pwrite;
      o_addr  <= i_paddr;
      o_wdata <= i_pwdata;
      o_strb  <= i_pwrite ? i_pstrb : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  property p_pready_pulse;
    @(posedge i_pclk) disable iff (!i_presetn) o_pready |=> !o_pready;
  endproperty
  a_pready_pulse: assert property (p_pready_pulse);

  property p_payload_stable;
    @(posedge i_pclk) disable iff (!i_presetn) !in_step |=> $stable({o_tag, o_write, o_addr, o_wdata, o_strb});
  endproperty
  a_payload_stable: assert property (p_payload_stable);

  // a completion needs an access in its access phase
  property p_done_in_access;
    @(posedge i_pclk) disable iff (!i_presetn) (done_ok || done_err) |-> access;
  endproperty
  a_done_in_access: assert property (p_done_in_access);

  // a new request only once the last one has been answered
  property p_one_request;
    @(posedge i_pclk) disable iff (!i_presetn) start |-> (state_r == ST_IDLE) && in_step && ready;
  endproperty
  a_one_request: assert property (p_one_request);

  // the toggle moves only by a start or an APB reset
  property p_toggle_source;
    @(posedge i_pclk) disable iff (!i_presetn) $changed(o_req) |-> $past(start) || $past(!i_presetn);
  endproperty
  a_toggle_source: assert property (p_toggle_source);

  // the tag of a request equals its toggle
  property p_tag_follows;
    @(posedge i_pclk) disable iff (!i_presetn) $past(i_presetn && start) |-> (o_tag == o_req);
  endproperty
  a_tag_follows: assert property (p_tag_follows);

  // the link opens only through its join step
  property p_link_order;
    @(posedge i_pclk) disable iff (!i_presetn) $rose(link_up_r) |-> $past(!link_rst_r);
  endproperty
  a_link_order: assert property (p_link_order);

  property p_no_ready_in_reset;
    @(posedge i_pclk) !i_presetn |-> !o_pready;
  endproperty
  a_no_ready_in_reset: assert property (p_no_ready_in_reset);
`endif
  // verilog_format: on

endmodule

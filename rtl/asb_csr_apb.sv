// =============================================================================
// asb_csr_apb.sv : APB4 slave and request side of the core crossing
// =============================================================================

module asb_csr_apb #(
  parameter int GRACE = 32                               // APB cycles to wait for the link to open
) (
  input  logic        i_pclk,
  input  logic        i_presetn,

  // APB4
  input  logic        i_psel,
  input  logic        i_penable,
  input  logic        i_pwrite,
  input  logic [11:0] i_paddr,
  input  logic [31:0] i_pwdata,
  input  logic [3:0]  i_pstrb,
  output logic [31:0] o_prdata,
  output logic        o_pready,
  output logic        o_pslverr,

  // towards the core domain
  output logic        o_req,
  output logic        o_write,
  output logic [11:0] o_addr,
  output logic [31:0] o_wdata,
  output logic [3:0]  o_strb,
  output logic        o_link_rst,
  output logic        o_link_echo,

  // from the core domain
  input  logic        i_ack,
  input  logic        i_link_rst,
  input  logic        i_link_echo,
  input  logic        i_link_up,
  input  logic [31:0] i_rdata,
  input  logic        i_err
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_REQ  = 2'd1,
    ST_DONE = 2'd2                                       // PREADY cycle of a served access
  } state_e;

  localparam int GRACE_W = $clog2(GRACE + 1);

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  logic ack_s;
  logic core_rst_s;
  logic core_echo_s;
  logic core_up_s;

  asb_sync #(
    .WIDTH  (4),
    .STAGES (2)
  ) u_sync (
    .i_clk   (i_pclk),
    .i_rst_n (i_presetn),
    .i_d     ({i_ack, i_link_rst, i_link_echo, i_link_up}),
    .o_q     ({ack_s, core_rst_s, core_echo_s, core_up_s})
  );

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------
  // The reset indication is held until the core echoes it and the echo has
  // gone again, so a short APB reset is never missed by a slower core clock
  // and a stale echo of an earlier reset never opens the link. The three
  // link states are kept in two flops that each change alone, because both
  // cross to the core.
  logic link_rst_r;
  logic link_up_r;
  logic link_echo_r;
  logic ready;

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      link_rst_r  <= 1'b1;
      link_up_r   <= 1'b0;
      link_echo_r <= 1'b0;
    end else begin
      link_echo_r <= core_rst_s;
      if (core_echo_s) link_rst_r <= 1'b0;
      if (!link_rst_r && !core_echo_s) link_up_r <= 1'b1;
    end
  end

  assign o_link_rst  = link_rst_r;
  assign o_link_echo = link_echo_r;

  // Requests wait for the core link to be seen open, not only for its reset
  // indication to fall, because the indication also falls for a moment when
  // a second core reset cuts the core's join step.
  assign ready = link_up_r && core_up_s && !core_rst_s;

  // ---------------------------------------------------------------------------
  // Access state
  // ---------------------------------------------------------------------------
  state_e             state_r;
  state_e             state_nxt;
  logic [GRACE_W-1:0] grace_r;
  logic               step_r;
  logic               sent_r;
  logic               access;
  logic               in_step;
  logic               start;
  logic               done_ok;
  logic               done_err;
  logic               pready_r;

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
          end else if (!ready && (grace_r == GRACE_W'(GRACE))) begin
            done_err = 1'b1;
          end
        end
      end
      ST_REQ: begin
        // A core reset ends the access at once. The answer is taken only when
        // the toggles have agreed for two cycles, so an acknowledge cleared by
        // a core reset one cycle ahead of its reset indication is not taken.
        //
        // A reset indication seen in the first cycle after the request was
        // sent belongs to a reset that began before it, possibly one so short
        // that it has already ended. The core answers such a request unapplied,
        // so the access goes back to wait for the link and is sent again.
        if (core_rst_s) begin
          done_err  = !sent_r;
          state_nxt = ST_IDLE;
        end else if (in_step && step_r) begin
          done_ok   = 1'b1;
          state_nxt = ST_DONE;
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
      step_r    <= 1'b0;
      sent_r    <= 1'b0;
      pready_r  <= 1'b0;
      o_pslverr <= 1'b0;
      o_prdata  <= '0;
    end else begin
      state_r   <= state_nxt;
      step_r    <= in_step && !start;
      sent_r    <= start;
      pready_r  <= done_ok || done_err;
      o_pslverr <= done_err || (done_ok && i_err);
      if (done_ok) o_prdata <= i_rdata;
      else if (done_err) o_prdata <= '0;

      // the wait for a closed link counts from the first access cycle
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
  // A core reset never moves the toggle back, because a withdrawn request
  // would read as a new one at a core that has already taken it. The core
  // answers a request it cannot serve instead. The payload is data, held
  // from a start until the next one.
  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      o_req <= 1'b0;
    end else if (start) begin
      o_req <= !o_req;
    end
  end

  always_ff @(posedge i_pclk) begin
    if (i_presetn && start) begin
      o_write <= i_pwrite;
      o_addr  <= i_paddr;
      o_wdata <= i_pwdata;
      o_strb  <= i_pwrite ? i_pstrb : 4'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_pready_pulse;
    @(posedge i_pclk) disable iff (!i_presetn) o_pready |=> !o_pready;
  endproperty
  a_pready_pulse: assert property (p_pready_pulse);

  property p_payload_stable;
    @(posedge i_pclk) disable iff (!i_presetn) !in_step |=> $stable({o_write, o_addr, o_wdata, o_strb});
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
    @(posedge i_pclk) $changed(o_req) |-> $past(i_presetn && start) || $past(!i_presetn);
  endproperty
  a_toggle_source: assert property (p_toggle_source);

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

endmodule

// =============================================================================
// asb_csr_apb.sv : APB4 slave and request side of the core crossing
// =============================================================================

module asb_csr_apb #(
  parameter int GRACE = 16                               // APB cycles to wait for a core leaving reset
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

  // from the core domain
  input  logic        i_ack,
  input  logic        i_rdy,
  input  logic [31:0] i_rdata,
  input  logic        i_err
);

  typedef enum logic [2:0] {
    ST_IDLE = 3'd2,
    ST_REQ  = 3'd3,
    ST_DONE = 3'd4                                       // PREADY cycle of a served access
  } state_e;

  localparam int GRACE_W = $clog2(GRACE + 1);

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  // These see through both resets: after an APB reset the slave must read the
  // core's real handshake state, not a cleared copy of it.
  logic ack_s;
  logic rdy_s;
  logic in_step;

  asb_sync #(
    .WIDTH  (2),
    .STAGES (2)
  ) u_sync (
    .i_clk   (i_pclk),
    .i_rst_n (1'b1),
    .i_d     ({i_ack, i_rdy}),
    .o_q     ({ack_s, rdy_s})
  );

  // no request in flight
  assign in_step = (ack_s == o_req);

  // ---------------------------------------------------------------------------
  // Access state
  // ---------------------------------------------------------------------------
  state_e             state_r;
  state_e             state_nxt;
  logic [GRACE_W-1:0] grace_r;
  logic               access;
  logic               start;
  logic               done_ok;
  logic               done_err;

  assign access = i_psel && i_penable && !o_pready;

  always_comb begin
    state_nxt = state_r;
    start     = 1'b0;
    done_ok   = 1'b0;
    done_err  = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (access && in_step) begin
          if (rdy_s) begin
            start     = 1'b1;
            state_nxt = ST_REQ;
          end else if (grace_r == GRACE_W'(GRACE)) begin
            done_err = 1'b1;
          end
        end
      end
      ST_REQ: begin
        if (in_step) begin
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
      o_pready  <= 1'b0;
      o_pslverr <= 1'b0;
      o_prdata  <= '0;
    end else begin
      state_r   <= state_nxt;
      o_pready  <= done_ok || done_err;
      o_pslverr <= done_err || (done_ok && i_err);
      if (done_ok) o_prdata <= i_rdata;
      else if (done_err) o_prdata <= '0;

      // wait a few cycles for a core that is leaving reset
      if (access && !rdy_s && (grace_r != GRACE_W'(GRACE))) grace_r <= grace_r + GRACE_W'(1);
      else if (!access || rdy_s || done_err) grace_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Request toggle and payload
  // ---------------------------------------------------------------------------
  // The request toggle and its payload are not reset. An abandoned request
  // is then still answered exactly once, and the next access waits for that
  // answer. The core reset aligns the acknowledge with the toggle.
  always_ff @(posedge i_pclk) begin
    if (i_presetn && start) begin
      o_req   <= !o_req;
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
    @(posedge i_pclk) disable iff (!i_presetn) start |-> (state_r == ST_IDLE) && in_step && rdy_s;
  endproperty
  a_one_request: assert property (p_one_request);

  // the toggle moves only by a start
  property p_toggle_source;
    @(posedge i_pclk) $changed(o_req) |-> $past(i_presetn && start);
  endproperty
  a_toggle_source: assert property (p_toggle_source);
`endif

endmodule

// =============================================================================
// asb_csr_crossing.sv : APB4 slave and register crossing to the core
// =============================================================================

module asb_csr_crossing #(
  parameter int APB_ADDR_W = 12,
  parameter int APB_DATA_W = 32,
  parameter int APB_STRB_W = APB_DATA_W / 8
) (
  input logic i_clk,
  input logic i_rst_n,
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

  // register file, core domain: one access applied in each o_exec cycle
  output logic                  o_exec,
  output logic                  o_write,
  output logic [APB_ADDR_W-1:0] o_addr,
  output logic [APB_DATA_W-1:0] o_wdata,
  output logic [APB_STRB_W-1:0] o_strb,
  input  logic [APB_DATA_W-1:0] i_rdata,
  input  logic                  i_err
);

  // ---------------------------------------------------------------------------
  // APB side
  // ---------------------------------------------------------------------------
  logic                  apb_req;
  logic                  apb_tag;
  logic                  apb_write;
  logic [APB_ADDR_W-1:0] apb_addr;
  logic [APB_DATA_W-1:0] apb_wdata;
  logic [APB_STRB_W-1:0] apb_strb;
  logic                  apb_link_rst;
  logic                  core_ack_r;
  logic                  link_echo_r;
  logic                  core_busy_r;
  logic [APB_DATA_W-1:0] resp_rdata_r;
  logic                  resp_err_r;
  logic                  resp_applied_r;
  logic                  resp_retry_r;

  asb_csr_apb #(
    .APB_ADDR_W(APB_ADDR_W),
    .APB_DATA_W(APB_DATA_W),
    .APB_STRB_W(APB_STRB_W)
  ) u_apb (
    .i_pclk     (i_pclk),
    .i_presetn  (i_presetn),
    .i_psel     (i_psel),
    .i_penable  (i_penable),
    .i_pwrite   (i_pwrite),
    .i_paddr    (i_paddr),
    .i_pwdata   (i_pwdata),
    .i_pstrb    (i_pstrb),
    .o_prdata   (o_prdata),
    .o_pready   (o_pready),
    .o_pslverr  (o_pslverr),
    .o_req      (apb_req),
    .o_tag      (apb_tag),
    .o_write    (apb_write),
    .o_addr     (apb_addr),
    .o_wdata    (apb_wdata),
    .o_strb     (apb_strb),
    .o_link_rst (apb_link_rst),
    .i_ack      (core_ack_r),
    .i_link_echo(link_echo_r),
    .i_busy     (core_busy_r),
    .i_rdata    (resp_rdata_r),
    .i_err      (resp_err_r),
    .i_applied  (resp_applied_r),
    .i_retry    (resp_retry_r)
  );

  // ---------------------------------------------------------------------------
  // Core side of the crossing
  // ---------------------------------------------------------------------------
  // The core reset leaves this side of the crossing running, so that a
  // request the core has applied keeps its answer through a later core
  // reset and a request it has not applied is answered as refused. Its
  // state is reset instead by the APB reset, through the link indication:
  // a cleared acknowledge or synchronizer would read as a new request.
  typedef enum logic {
    CS_IDLE = 1'b0,
    CS_EXEC = 1'b1
  } core_state_e;

  logic                         req_s;
  logic                         apb_rst_s;
  logic                         pending;
  logic                         fresh;
  logic                         take;
  core_state_e                  cs_r;
  logic                         cap_write_r;
  logic        [APB_ADDR_W-1:0] cap_addr_r;
  logic        [APB_DATA_W-1:0] cap_wdata_r;
  logic        [APB_STRB_W-1:0] cap_strb_r;
  logic                         exec;

  // The flops fill from the APB side's toggle and indication, which the APB
  // reset defines, so they need no reset of their own.
  asb_sync #(
    .WIDTH (2),
    .STAGES(2)
  ) u_sync (
    .i_clk  (i_clk),
    .i_rst_n(1'b1),
    .i_d    ({apb_req, apb_link_rst}),
    .o_q    ({req_s, apb_rst_s})
  );

  // A toggle that differs from the acknowledge is a new request only while
  // the payload tag matches it. A toggle moved back by an APB reset is
  // answered without being applied.
  assign pending = (req_s != core_ack_r);
  assign fresh   = (apb_tag == req_s);
  assign take    = pending && fresh && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (apb_rst_s) begin
      cs_r       <= CS_IDLE;
      core_ack_r <= req_s;
    end else begin
      unique case (cs_r)
        CS_IDLE: begin
          if (take) cs_r <= CS_EXEC;
          else if (pending) core_ack_r <= req_s;
        end
        CS_EXEC: begin
          cs_r       <= CS_IDLE;
          core_ack_r <= !core_ack_r;
        end
        default: begin
          cs_r <= CS_IDLE;
        end
      endcase
    end
  end

  // The echo rises with the APB indication, which also serves as its reset,
  // and falls only once the core is idle and in step with the toggle. Its
  // fall opens the link on the APB side.
  always_ff @(posedge i_clk) begin
    link_echo_r <= apb_rst_s || (link_echo_r && (pending || (cs_r != CS_IDLE)));
  end

  // the core reset indication, a hint that holds requests back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_busy_r <= 1'b1;
    end else begin
      core_busy_r <= 1'b0;
    end
  end

  // payload capture, stable on the APB side while the request is pending
  always_ff @(posedge i_clk) begin
    if (!apb_rst_s && (cs_r == CS_IDLE) && take) begin
      cap_write_r <= apb_write;
      cap_addr_r  <= apb_addr;
      cap_wdata_r <= apb_wdata;
      cap_strb_r  <= apb_strb;
    end
  end

  assign exec = (cs_r == CS_EXEC) && i_rst_n && !apb_rst_s;

  assign o_exec = exec;
  assign o_write = cap_write_r;
  assign o_addr = cap_addr_r;
  assign o_wdata = cap_wdata_r;
  assign o_strb = cap_strb_r;

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  // The answer is data, written exactly when the acknowledge moves and held
  // until it moves again. It says whether the request was applied, and if
  // not, whether the APB side may send it again.
  logic answer;

  assign answer = apb_rst_s ? pending : ((cs_r == CS_EXEC) || (pending && !take));

  always_ff @(posedge i_clk) begin
    if (exec) begin
      resp_rdata_r   <= cap_write_r ? '0 : i_rdata;
      resp_err_r     <= i_err;
      resp_applied_r <= 1'b1;
      resp_retry_r   <= 1'b0;
    end else if (answer) begin
      resp_rdata_r   <= '0;
      resp_err_r     <= 1'b1;
      resp_applied_r <= 1'b0;
      resp_retry_r   <= apb_rst_s || ((cs_r == CS_IDLE) && !fresh);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // The core side of the crossing is checked once the APB indication has
  // defined it, because the core reset does not.
  /* verilator lint_off PROCASSINIT */
  logic aligned_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (apb_rst_s === 1'b1) aligned_r <= 1'b1;
  end

  // the acknowledge moves exactly with an answer
  property p_ack_answers;
    @(posedge i_clk) disable iff (!aligned_r) $past(aligned_r) |-> ($past(answer) == $changed(core_ack_r));
  endproperty
  a_ack_answers: assert property (p_ack_answers);

  // a request is applied once, in the cycle after it was taken
  property p_exec_taken;
    @(posedge i_clk) disable iff (!aligned_r) exec |-> $past(take && !apb_rst_s && (cs_r == CS_IDLE));
  endproperty
  a_exec_taken: assert property (p_exec_taken);

  // the answer changes only with the acknowledge
  property p_resp_stable;
    @(posedge i_clk) disable iff (!aligned_r) !answer && !$isunknown(resp_applied_r)
      |=> $stable({resp_rdata_r, resp_err_r, resp_applied_r, resp_retry_r});
  endproperty
  a_resp_stable: assert property (p_resp_stable);

  // the core reset never applies an access
  property p_no_exec_in_reset;
    @(posedge i_clk) !i_rst_n |-> !exec;
  endproperty
  a_no_exec_in_reset: assert property (p_no_exec_in_reset);

  property p_one_exec_per_request;
    @(posedge i_clk) disable iff (!aligned_r) exec |=> !exec;
  endproperty
  a_one_exec_per_request: assert property (p_one_exec_per_request);
`endif
  // verilog_format: on

endmodule

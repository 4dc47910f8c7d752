// APB4 slave front end shared by the register files.
module wwk_apb_slave #(
    parameter type         apb_req_t = wwk_pkg::apb_req_t,
    parameter type         apb_rsp_t = wwk_pkg::apb_rsp_t,
    parameter bit          TmrEnable = 1'b1,
    parameter int unsigned AddrW     = 12,
    parameter int unsigned DataW     = 32,
    parameter int unsigned StrbW     = DataW / 8
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  apb_req_t             apb_req_i,
    output apb_rsp_t             apb_rsp_o,
    // OFFERED ACCESS
    output logic                 valid_o,
    output logic                 write_o,
    output logic     [AddrW-1:0] addr_o,
    output logic     [DataW-1:0] wdata_o,
    output logic     [StrbW-1:0] strb_o,
    // ANSWER
    input  logic                 done_i,
    input  logic     [DataW-1:0] rdata_i,
    input  logic                 error_i,
    output logic     [      1:0] tmr_err_o
);

  // RESPONSE REGISTERS
  logic             ready_q;
  logic [DataW-1:0] rdata_q;
  logic             error_q;

  // REQUEST
  // The transfer is offered in its setup cycle, and again in every access cycle that finds no
  // answer pending. A register file that answers at once sees it again only after an upset of
  // PREADY, and one that answers later must not issue it twice.
  logic             setup;
  logic             waiting;

  assign setup   = apb_req_i.psel && !apb_req_i.penable;
  assign waiting = apb_req_i.psel && apb_req_i.penable && !ready_q;

  assign valid_o = setup || waiting;
  assign write_o = apb_req_i.pwrite;
  assign addr_o  = apb_req_i.paddr;
  assign wdata_o = apb_req_i.pwdata;
  assign strb_o  = apb_req_i.pstrb;

  // Protection attributes are not checked.
  (* maybe_unused *) logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  // RESPONSE
  // PREADY decides when the host's transfer ends, so it is voted. Read data and error are data.
  wwk_tmr_reg #(
      .Width     (1),
      .TmrEnable (TmrEnable),
      .ResetValue(1'b0)
  ) u_ready (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (done_i),
      .q_o       (ready_q),
      .disagree_o(tmr_err_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (done_i) begin
      rdata_q <= rdata_i;
      error_q <= error_i;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = ready_q;
    apb_rsp_o.prdata  = rdata_q;
    apb_rsp_o.pslverr = ready_q && error_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic access_phase;
  logic wait_state;

  assign access_phase = apb_req_i.psel && apb_req_i.penable;
  assign wait_state   = access_phase && !apb_rsp_o.pready;

  initial begin
    assert ($bits(
        apb_req_i.paddr
    ) == AddrW && $bits(
        apb_req_i.pwdata
    ) == DataW && $bits(
        apb_req_i.pstrb
    ) == StrbW)
    else $fatal(1, "APB request fields do not match AddrW, DataW and StrbW");
  end

  ready_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> access_phase)
  else $error("PREADY outside the access phase");

  error_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready)
  else $error("PSLVERR without PREADY");

  setup_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access_phase)
  else $error("setup phase not followed by an access phase");

  wait_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_state |=> access_phase)
  else $error("APB access dropped during a wait state");

  wait_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_state |=> $stable(apb_req_i))
  else $error("APB request changed during a wait state");

  done_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> valid_o)
  else $error("register file answered an access that was not offered");

  one_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> !done_i)
  else $error("register file answered a transfer twice");
`endif

endmodule

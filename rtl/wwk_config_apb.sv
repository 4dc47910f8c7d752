// APB4 front end of the configuration port.
module wwk_config_apb #(
    parameter type apb_req_t    = wwk_pkg::apb_req_t,
    parameter type apb_rsp_t    = wwk_pkg::apb_rsp_t,
    parameter type access_req_t = wwk_config_pkg::access_req_t,
    parameter type access_rsp_t = wwk_config_pkg::access_rsp_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  apb_req_t    apb_req_i,
    output apb_rsp_t    apb_rsp_o,
    output access_req_t access_req_o,
    input  access_rsp_t access_rsp_i
);

  // OUT OF RESET
  // PREADY is combinational from the pins, so it is gated by a flop that is low in reset. The flop
  // is not triplicated because an upset can only cost one wait state.
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ACCESS PHASE ONLY
  always_comb begin
    access_req_o       = '0;
    access_req_o.valid = running_q && apb_req_i.psel && apb_req_i.penable;
    access_req_o.write = apb_req_i.pwrite;
    access_req_o.addr  = apb_req_i.paddr;
    access_req_o.wdata = apb_req_i.pwdata;
    access_req_o.strb  = apb_req_i.pstrb;
  end

  // RESPONSE
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = access_rsp_i.done;
    apb_rsp_o.prdata  = access_rsp_i.rdata;
    apb_rsp_o.pslverr = access_rsp_i.done && (access_rsp_i.addr_error || access_rsp_i.table_error);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic setup_phase;
  logic access_phase;
  logic waiting;

  assign setup_phase = apb_req_i.psel && !apb_req_i.penable;
  assign access_phase = apb_req_i.psel && apb_req_i.penable;
  assign waiting = access_phase && !apb_rsp_o.pready;

  ready_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> access_phase)
  else $error("PREADY outside the access phase");

  error_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready)
  else $error("PSLVERR without PREADY");

  setup_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> access_phase)
  else $error("setup phase not followed by an access phase");

  wait_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> access_phase)
  else $error("APB access dropped during a wait state");

  wait_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> $stable(apb_req_i))
  else $error("APB request changed during a wait state");
`endif

endmodule

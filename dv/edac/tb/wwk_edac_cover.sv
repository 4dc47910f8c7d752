// Cover points of the EDAC controller's test plan, on the ports of the harness.
module wwk_edac_cover
  import wwk_edac_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input edac_req_t   req,
    input logic        req_valid,
    input logic        req_ready,
    input edac_rsp_t   rsp,
    input logic        rsp_valid,
    input logic        rsp_ready,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic        irq
);

  localparam int unsigned Words = DefaultCfg.Banks * DefaultCfg.BankWords;

  logic req_take;
  logic rsp_take;
  logic partial_take;
  logic apb_setup_write;

  assign req_take        = req_valid && req_ready;
  assign rsp_take        = rsp_valid && rsp_ready;
  assign partial_take    = req_take && req.write && req.strb != '1;
  assign apb_setup_write = apb_psel && !apb_penable && apb_pwrite;

  // RESPONSES
  cover_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && rsp.corrected);
  cover_error :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && rsp.error);
  cover_rsp_held :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready [* 4]);

  // REQUESTS
  cover_take_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) req_take [* 8]);
  cover_partial_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) partial_take ##1 partial_take);
  cover_past_memory :
  cover property (@(posedge clk) disable iff (!rst_n) req_take && 32'(req.addr) >= Words);
  cover_port_stopped_by_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready && rsp_valid && !rsp_ready);

  // REGISTERS AND INTERRUPT
  cover_apb_write_with_take :
  cover property (@(posedge clk) disable iff (!rst_n) apb_setup_write && req_take);
  cover_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

endmodule

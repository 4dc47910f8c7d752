// Flat-vector harness that lets cocotb drive the router.
module wwk_tb
  import wwk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,

    // CODEC CHARACTERS
    // port p sits at index p-1 of every vector
    input  logic [NumLinks*CharW-1:0]     rx_char,
    input  logic [NumLinks-1:0]           rx_valid,
    output logic [NumLinks-1:0]           rx_ready,
    output logic [NumLinks*CharW-1:0]     tx_char,
    output logic [NumLinks-1:0]           tx_valid,
    input  logic [NumLinks-1:0]           tx_ready,
    input  logic [NumLinks-1:0]           link_up,
    input  logic [NumLinks-1:0]           link_err,

    // TIME-CODES
    input  logic [NumLinks-1:0]           tc_valid_in,
    input  logic [NumLinks*TimecodeW-1:0] tc_code_in,
    output logic [NumLinks-1:0]           tc_valid_out,
    output logic [NumLinks*TimecodeW-1:0] tc_code_out,

    // APB
    input  logic                          apb_psel,
    input  logic                          apb_penable,
    input  logic                          apb_pwrite,
    input  logic [2:0]                    apb_pprot,
    input  logic [11:0]                   apb_paddr,
    input  logic [31:0]                   apb_pwdata,
    input  logic [3:0]                    apb_pstrb,
    output logic                          apb_pready,
    output logic [31:0]                   apb_prdata,
    output logic                          apb_pslverr,

    output logic                          irq
);

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  assign apb_req = '{
      psel: apb_psel,
      penable: apb_penable,
      pwrite: apb_pwrite,
      pprot: apb_pprot,
      paddr: apb_paddr,
      pwdata: apb_pwdata,
      pstrb: apb_pstrb
  };
  assign apb_pready = apb_rsp.pready;
  assign apb_prdata = apb_rsp.prdata;
  assign apb_pslverr = apb_rsp.pslverr;

  wwk_router u_router (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .rx_char_i (rx_char),
      .rx_valid_i(rx_valid),
      .rx_ready_o(rx_ready),
      .tx_char_o (tx_char),
      .tx_valid_o(tx_valid),
      .tx_ready_i(tx_ready),
      .link_up_i (link_up),
      .link_err_i(link_err),
      .tc_valid_i(tc_valid_in),
      .tc_code_i (tc_code_in),
      .tc_valid_o(tc_valid_out),
      .tc_code_o (tc_code_out),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_o     (irq)
  );

endmodule

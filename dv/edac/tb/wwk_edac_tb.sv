// Flat-signal harness of the payload EDAC controller for cocotb.
module wwk_edac_tb
  import wwk_edac_pkg::AddrW;
  import wwk_edac_pkg::DataW;
  import wwk_edac_pkg::StrbW;
  import wwk_edac_pkg::edac_req_t;
  import wwk_edac_pkg::edac_rsp_t;
  import wwk_pkg::apb_req_t;
  import wwk_pkg::apb_rsp_t;
(
    input  logic             clk,
    input  logic             rst_n,

    // HOST REQUESTS
    input  logic             req_write,
    input  logic [AddrW-1:0] req_addr,
    input  logic [DataW-1:0] req_wdata,
    input  logic [StrbW-1:0] req_strb,
    input  logic             req_valid,
    output logic             req_ready,

    // HOST RESPONSES
    output logic [DataW-1:0] rsp_rdata,
    output logic             rsp_corrected,
    output logic             rsp_error,
    output logic             rsp_valid,
    input  logic             rsp_ready,

    // APB
    input  logic             apb_psel,
    input  logic             apb_penable,
    input  logic             apb_pwrite,
    input  logic [2:0]       apb_pprot,
    input  logic [11:0]      apb_paddr,
    input  logic [31:0]      apb_pwdata,
    input  logic [3:0]       apb_pstrb,
    output logic             apb_pready,
    output logic [31:0]      apb_prdata,
    output logic             apb_pslverr,

    output logic             irq
);

  edac_req_t req;
  edac_rsp_t rsp;
  apb_req_t  apb_req;
  apb_rsp_t  apb_rsp;

  assign req = '{write: req_write, addr: req_addr, wdata: req_wdata, strb: req_strb};
  assign rsp_rdata = rsp.rdata;
  assign rsp_corrected = rsp.corrected;
  assign rsp_error = rsp.error;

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

  wwk_edac_cover u_cover (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .rsp        (rsp),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .irq        (irq)
  );

  wwk_edac u_edac (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .rsp_o      (rsp),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .irq_o      (irq)
  );

endmodule

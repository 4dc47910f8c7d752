// EDAC controller at a small size, its environment and its checker.
module wwk_edac_formal
  import wwk_edac_pkg::*;
#(
    parameter  int unsigned Banks       = 1,
    parameter  int unsigned BankWords   = 2,
    parameter  int unsigned ScrubStarve = 2,
    parameter  int unsigned ScrubPeriod = 2,
    parameter  bit          Tmr         = 1'b1,
    localparam int unsigned BankAddrW   = $clog2(BankWords)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input edac_req_t           req_i,
    input logic                req_valid_i,
    input logic                rsp_ready_i,
    input wwk_pkg::apb_req_t   apb_req_i
);

  localparam edac_cfg_t Cfg = '{
      TmrEnable: Tmr,
      Banks: Banks,
      BankWords: BankWords,
      ScrubStarve: ScrubStarve,
      ScrubPeriodReset: ScrubPeriod
  };

  logic              req_ready;
  edac_rsp_t         rsp;
  logic              rsp_valid;
  wwk_pkg::apb_rsp_t apb_rsp;
  logic              irq;

  wwk_edac #(
      .Cfg(Cfg)
  ) u_edac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .rsp_o      (rsp),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready_i),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp),
      .irq_o      (irq)
  );

  // DESIGN STATE
  // The top level's nets between its units, the only internal signals read here.
  edac_ctrl_t                                  ctrl;
  edac_status_t                                status;
  host_stage_t                                 host_stage;
  logic                                        push_valid;
  edac_rsp_t                                   push_rsp;
  correction_t                                 host_correction;
  correction_t                                 scrub_correction;
  scrub_req_t                                  scrub_req;
  logic                                        scrub_gnt;
  init_write_t                                 init_write;
  logic        [Banks-1:0]                     bank_ce;
  logic        [Banks-1:0]                     bank_we;
  logic        [Banks-1:0][BankAddrW-1:0]      bank_addr;
  code_t       [Banks-1:0]                     bank_wdata;
  code_t       [Banks-1:0]                     bank_rdata;

  assign ctrl = u_edac.ctrl;
  assign status = u_edac.status;
  assign host_stage = u_edac.host_stage;
  assign push_valid = u_edac.rsp_push.valid;
  assign push_rsp = u_edac.rsp_push.rsp;
  assign host_correction = u_edac.host_correction;
  assign scrub_correction = u_edac.scrub_correction;
  assign scrub_req = u_edac.scrub_req;
  assign scrub_gnt = u_edac.scrub_gnt;
  assign init_write = u_edac.init_write;
  assign bank_ce = u_edac.bank_ce;
  assign bank_we = u_edac.bank_we;
  assign bank_addr = u_edac.bank_addr;
  assign bank_wdata = u_edac.bank_wdata;
  assign bank_rdata = u_edac.bank_rdata;

  wwk_edac_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_i             (req_i),
      .req_valid_i       (req_valid_i),
      .req_ready_i       (req_ready),
      .rsp_i             (rsp),
      .rsp_valid_i       (rsp_valid),
      .rsp_ready_i       (rsp_ready_i),
      .ctrl_i            (ctrl),
      .status_i          (status),
      .host_stage_i      (host_stage),
      .push_valid_i      (push_valid),
      .push_rsp_i        (push_rsp),
      .host_correction_i (host_correction),
      .scrub_correction_i(scrub_correction),
      .scrub_req_i       (scrub_req),
      .scrub_gnt_i       (scrub_gnt),
      .init_write_i      (init_write),
      .bank_ce_i         (bank_ce),
      .bank_we_i         (bank_we),
      .bank_addr_i       (bank_addr),
      .bank_wdata_i      (bank_wdata),
      .bank_rdata_i      (bank_rdata)
  );

  // RESET
  // One reset at the start, then none.
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // ENVIRONMENT
  // A request is held with its payload until it is taken. Software writes and reads CTRL and
  // SCRUB_PERIOD only, so no injection is armed and every counter and the log are left out.
  logic      waiting_q;
  edac_req_t waiting_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q     <= 1'b0;
      waiting_req_q <= '0;
    end else begin
      waiting_q     <= req_valid_i && !req_ready;
      waiting_req_q <= req_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (waiting_q) assume (req_valid_i && req_i == waiting_req_q);
`ifdef EDAC_NARROW
      assume (req_i.wdata >> `EDAC_NARROW == '0);
`endif
      if (apb_req_i.psel) assume (apb_req_i.paddr[11:2] inside {10'h001, 10'h004});
    end
  end
endmodule

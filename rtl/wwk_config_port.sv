// Configuration port: the register file behind APB4 and command packets.
module wwk_config_port #(
    parameter wwk_pkg::cfg_t Cfg         = wwk_pkg::DefaultCfg,
    parameter type           apb_req_t   = wwk_pkg::apb_req_t,
    parameter type           apb_rsp_t   = wwk_pkg::apb_rsp_t,
    parameter type           table_req_t = wwk_pkg::table_req_t,
    parameter type           table_rsp_t = wwk_pkg::table_rsp_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // APB4
    input  apb_req_t                                        apb_req_i,
    output apb_rsp_t                                        apb_rsp_o,
    // COMMANDS FROM OUTPUT 0
    input  wwk_pkg::char_t                                  cmd_char_i,
    input  logic                                            cmd_valid_i,
    output logic                                            cmd_ready_o,
    // REPLIES INTO INPUT 0
    output wwk_pkg::char_t                                  reply_char_o,
    output logic                                            reply_valid_o,
    input  logic                                            reply_ready_i,
    // ROUTING TABLE
    output table_req_t                                      table_req_o,
    input  table_rsp_t                                      table_rsp_i,
    input  logic                                            table_ready_i,
    // CONTROL AND STATUS
    output wwk_pkg::ctrl_t                                  ctrl_o,
    input  logic                   [   wwk_pkg::NumLinks:1] link_up_i,
    input  logic                   [wwk_pkg::TimecodeW-1:0] last_timecode_i,
    input  wwk_pkg::fault_status_t                          fault_status_i,
    output wwk_pkg::fault_ctrl_t                            fault_ctrl_o,
    output logic                                            parity_err_o,
    output logic                                            cmd_dropped_o,
    output logic                   [                   1:0] tmr_err_o
);

  // FRONT-END ACCESSES
  wwk_config_pkg::access_req_t       apb_access_req;
  wwk_config_pkg::access_rsp_t       apb_access_rsp;
  wwk_config_pkg::access_req_t       cmd_access_req;
  wwk_config_pkg::access_rsp_t       cmd_access_rsp;
  logic                              apb_error;
  logic                        [1:0] apb_tmr_err;
  logic                        [1:0] cmd_tmr_err;
  logic                        [1:0] regs_tmr_err;

  // APB goes first in the register file, so a register access is performed in its setup cycle.
  // A table-window access is offered again in every access cycle until the table has answered,
  // and the register file keeps it from being issued twice.
  wwk_apb_slave #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .TmrEnable(Cfg.TmrEnable),
      .AddrW    (wwk_config_pkg::AddrW),
      .DataW    (wwk_config_pkg::DataW),
      .StrbW    (wwk_config_pkg::StrbW)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .valid_o  (apb_access_req.valid),
      .write_o  (apb_access_req.write),
      .addr_o   (apb_access_req.addr),
      .wdata_o  (apb_access_req.wdata),
      .strb_o   (apb_access_req.strb),
      .done_i   (apb_access_rsp.done),
      .rdata_i  (apb_access_rsp.rdata),
      .error_i  (apb_error),
      .tmr_err_o(apb_tmr_err)
  );

  assign apb_error = apb_access_rsp.addr_error || apb_access_rsp.table_error;

  wwk_config_cmd #(
      .Cfg         (Cfg),
      .access_req_t(wwk_config_pkg::access_req_t),
      .access_rsp_t(wwk_config_pkg::access_rsp_t)
  ) u_cmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_char_i   (cmd_char_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .reply_char_o (reply_char_o),
      .reply_valid_o(reply_valid_o),
      .reply_ready_i(reply_ready_i),
      .access_req_o (cmd_access_req),
      .access_rsp_i (cmd_access_rsp),
      .dropped_o    (cmd_dropped_o),
      .tmr_err_o    (cmd_tmr_err)
  );

  // REGISTER FILE
  wwk_config_regs #(
      .Cfg         (Cfg),
      .access_req_t(wwk_config_pkg::access_req_t),
      .access_rsp_t(wwk_config_pkg::access_rsp_t),
      .table_req_t (table_req_t),
      .table_rsp_t (table_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_access_req),
      .apb_rsp_o      (apb_access_rsp),
      .cmd_req_i      (cmd_access_req),
      .cmd_rsp_o      (cmd_access_rsp),
      .table_req_o    (table_req_o),
      .table_rsp_i    (table_rsp_i),
      .table_ready_i  (table_ready_i),
      .ctrl_o         (ctrl_o),
      .link_up_i      (link_up_i),
      .last_timecode_i(last_timecode_i),
      .fault_status_i (fault_status_i),
      .fault_ctrl_o   (fault_ctrl_o),
      .parity_err_o   (parity_err_o),
      .tmr_err_o      (regs_tmr_err)
  );

  assign tmr_err_o = apb_tmr_err | cmd_tmr_err | regs_tmr_err;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked in reset itself, so it carries no disable and samples the reset on purpose.
  // verilator lint_off SYNCASYNCNET
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready && !cmd_ready_o && !reply_valid_o)
  else $error("handshake output active in reset");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

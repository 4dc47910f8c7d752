// Configuration port: the register file behind APB4 and command packets.
module wwk_config_port #(
    parameter wwk_pkg::cfg_t Cfg         = wwk_pkg::DefaultCfg,
    parameter type           apb_req_t   = wwk_pkg::apb_req_t,
    parameter type           apb_rsp_t   = wwk_pkg::apb_rsp_t,
    parameter type           table_req_t = wwk_pkg::table_req_t,
    parameter type           table_rsp_t = wwk_pkg::table_rsp_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // APB4
    input  apb_req_t                                  apb_req_i,
    output apb_rsp_t                                  apb_rsp_o,
    // COMMANDS FROM OUTPUT 0
    input  wwk_pkg::char_t                            cmd_char_i,
    input  logic                                      cmd_valid_i,
    output logic                                      cmd_ready_o,
    // REPLIES INTO INPUT 0
    output wwk_pkg::char_t                            reply_char_o,
    output logic                                      reply_valid_o,
    input  logic                                      reply_ready_i,
    // ROUTING TABLE
    output table_req_t                                table_req_o,
    input  table_rsp_t                                table_rsp_i,
    input  logic                                      table_ready_i,
    // CONTROL AND STATUS
    output wwk_pkg::ctrl_t                            ctrl_o,
    input  logic [wwk_pkg::NumLinks:1]                link_up_i,
    input  logic [wwk_pkg::TimecodeW-1:0]             last_timecode_i,
    input  wwk_pkg::fault_status_t                    fault_status_i,
    output wwk_pkg::fault_ctrl_t                      fault_ctrl_o,
    output logic                                      cmd_dropped_o,
    output logic [2:0]                                tmr_err_o
);

endmodule

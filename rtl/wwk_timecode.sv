// Time-code distributor: sequence check and fan-out to every other up port.
module wwk_timecode #(
    parameter wwk_pkg::cfg_t Cfg = wwk_pkg::DefaultCfg,
    localparam int unsigned  NumLinks = Cfg.NumPorts - 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [NumLinks:1]                           tc_valid_i,
    input  logic [NumLinks:1][wwk_pkg::TimecodeW-1:0]   tc_code_i,
    output logic [NumLinks:1]                           tc_valid_o,
    output logic [NumLinks:1][wwk_pkg::TimecodeW-1:0]   tc_code_o,
    input  logic [NumLinks:1]                           link_up_i,
    input  logic [NumLinks:1]                           port_enable_i,
    output logic [wwk_pkg::TimecodeW-1:0]               last_code_o,
    output logic [2:0]                                  tmr_err_o
);

endmodule

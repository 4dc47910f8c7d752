// Allocator: request slots, age-ordered wait list, select and grant stages, output ownership.
module wwk_allocator #(
    parameter wwk_pkg::cfg_t Cfg         = wwk_pkg::DefaultCfg,
    parameter type           alloc_req_t = wwk_pkg::alloc_req_t,
    parameter type           alloc_rsp_t = wwk_pkg::alloc_rsp_t,
    localparam int unsigned  NumPorts    = Cfg.NumPorts,
    localparam int unsigned  PortW       = $clog2(NumPorts)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // INPUTS
    input  alloc_req_t [NumPorts-1:0]        req_i,
    output alloc_rsp_t [NumPorts-1:0]        rsp_o,
    // PORT STATE
    input  logic [NumPorts-1:0]              port_enable_i,
    input  logic [NumPorts-1:0]              link_up_i,
    // OWNERSHIP
    input  logic [NumPorts-1:0]              out_release_i,
    input  logic [NumPorts-1:0]              out_close_i,
    output logic [NumPorts-1:0]              out_owned_o,
    output logic [NumPorts-1:0]              out_closing_o,
    output logic [NumPorts-1:0][PortW-1:0]   out_owner_o,
    output logic [2:0]                       tmr_err_o
);

endmodule

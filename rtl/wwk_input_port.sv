// Input port: receive buffer, header decode, request, forwarding and spill.
module wwk_input_port #(
    parameter wwk_pkg::cfg_t Cfg          = wwk_pkg::DefaultCfg,
    parameter int unsigned   PortIndex    = 1,
    parameter type           lookup_req_t = wwk_pkg::lookup_req_t,
    parameter type           lookup_rsp_t = wwk_pkg::lookup_rsp_t,
    parameter type           alloc_req_t  = wwk_pkg::alloc_req_t,
    parameter type           alloc_rsp_t  = wwk_pkg::alloc_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // RECEIVE
    input  wwk_pkg::char_t                    rx_char_i,
    input  logic                              rx_valid_i,
    output logic                              rx_ready_o,
    input  logic                              link_up_i,
    input  logic                              link_err_i,
    // CONTROL
    input  wwk_pkg::port_mask_t               port_enable_i,
    input  logic                              tick_i,
    input  logic [wwk_pkg::TimeoutW-1:0]      timeout_limit_i,
    // ROUTING TABLE
    output lookup_req_t                       lookup_req_o,
    input  logic                              lookup_gnt_i,
    input  lookup_rsp_t                       lookup_rsp_i,
    // ALLOCATOR
    output alloc_req_t                        alloc_req_o,
    input  alloc_rsp_t                        alloc_rsp_i,
    // CROSSBAR
    output wwk_pkg::char_t                    fwd_char_o,
    output logic                              fwd_valid_o,
    output logic                              abandon_o,
    input  wwk_pkg::port_mask_t               out_room_i,
    // STATUS
    output logic                              timeout_o,
    output logic                              invalid_addr_o,
    output logic [2:0]                        tmr_err_o
);

endmodule

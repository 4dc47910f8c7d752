// Routing table: shared lookup pipeline, reset-time clear and configuration access on one RAM.
module wwk_route_table #(
    parameter wwk_pkg::cfg_t Cfg          = wwk_pkg::DefaultCfg,
    parameter type           lookup_req_t = wwk_pkg::lookup_req_t,
    parameter type           lookup_rsp_t = wwk_pkg::lookup_rsp_t,
    parameter type           table_req_t  = wwk_pkg::table_req_t,
    parameter type           table_rsp_t  = wwk_pkg::table_rsp_t,
    localparam int unsigned  NumPorts     = Cfg.NumPorts
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // LOOKUPS
    input  lookup_req_t [NumPorts-1:0]            lookup_req_i,
    output logic [NumPorts-1:0]                   lookup_gnt_o,
    output lookup_rsp_t                           lookup_rsp_o,
    // CONFIGURATION ACCESS
    input  table_req_t                            cfg_req_i,
    output table_rsp_t                            cfg_rsp_o,
    output logic                                  ready_o,
    // SCRUBBER
    input  logic [wwk_pkg::ScrubPeriodW-1:0]      scrub_period_i,
    // EVENTS
    output logic                                  ecc_corrected_o,
    output logic                                  ecc_uncorrectable_o,
    output logic [wwk_pkg::TableIndexW-1:0]       ecc_index_o,
    output logic [2:0]                            tmr_err_o
);

endmodule

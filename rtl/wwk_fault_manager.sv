// Fault manager: disagreement and ECC counters, sticky port flags and the interrupt.
module wwk_fault_manager #(
    parameter wwk_pkg::cfg_t Cfg = wwk_pkg::DefaultCfg
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  wwk_pkg::fault_event_t  event_i,
    input  wwk_pkg::fault_ctrl_t   ctrl_i,
    output wwk_pkg::fault_status_t status_o,
    output logic                   irq_o,
    output logic [2:0]             tmr_err_o
);

endmodule

// Output port: two-character buffer, EEP insertion for abandoned packets, flush on link loss.
module wwk_output_port #(
    parameter wwk_pkg::cfg_t Cfg = wwk_pkg::DefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // CROSSBAR
    input  wwk_pkg::char_t wr_char_i,
    input  logic           wr_valid_i,
    input  logic           abandon_i,
    output logic           room_o,
    // OWNERSHIP
    input  logic           owned_i,
    input  logic           closing_i,
    output logic           release_o,
    output logic           close_o,
    // TRANSMIT
    input  logic           link_up_i,
    input  logic           link_err_i,
    output wwk_pkg::char_t tx_char_o,
    output logic           tx_valid_o,
    input  logic           tx_ready_i,
    output logic [2:0]     tmr_err_o
);

endmodule

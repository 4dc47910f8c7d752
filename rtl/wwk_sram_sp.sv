// Single-port RAM wrapper: behavioral model in simulation, the PDK macro in synthesis.
module wwk_sram_sp #(
    parameter int unsigned  Words = 256,
    parameter int unsigned  Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

endmodule

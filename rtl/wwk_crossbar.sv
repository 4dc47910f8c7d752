// Crossbar: each output takes the character and abandon of the input that owns it.
module wwk_crossbar #(
    parameter int unsigned  NumPorts = wwk_pkg::NumPorts,
    localparam int unsigned PortW    = $clog2(NumPorts)
) (
    input  wwk_pkg::char_t [NumPorts-1:0]          in_char_i,
    input  logic [NumPorts-1:0]                    in_valid_i,
    input  logic [NumPorts-1:0]                    in_abandon_i,
    input  logic [NumPorts-1:0]                    out_owned_i,
    input  logic [NumPorts-1:0][PortW-1:0]         out_owner_i,
    output wwk_pkg::char_t [NumPorts-1:0]          out_char_o,
    output logic [NumPorts-1:0]                    out_valid_o,
    output logic [NumPorts-1:0]                    out_abandon_o
);

endmodule

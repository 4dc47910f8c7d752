// Hsiao SECDED functions of the payload words on ports, for the unit testbench.
module wwk_secded_harness
  import wwk_secded_pkg::*;
(
    input  hsiao_data_t data_i,
    input  hsiao_code_t code_i,
    output hsiao_code_t encoded_o,
    output hsiao_code_t zero_o,
    output hsiao_code_t corrected_o,
    output hsiao_data_t corrected_data_o,
    output logic        single_error_o,
    output logic        double_error_o
);

  hsiao_decode_t decoded;

  // ENCODE
  assign encoded_o = hsiao_encode(data_i);
  assign zero_o = HsiaoZero;

  // DECODE
  assign decoded = hsiao_decode(code_i);
  assign corrected_o = decoded.code;
  assign corrected_data_o = decoded.data;
  assign single_error_o = decoded.single_error;
  assign double_error_o = decoded.double_error;

endmodule

// Payload code on its own: every single flip corrected, every double flip and the stuck words reported.
module wwk_edac_code_formal
  import wwk_secded_pkg::*;
(
    input logic        clk_i,
    input hsiao_data_t data_i,
    input hsiao_code_t first_i,  // flip masks
    input hsiao_code_t second_i
);

  hsiao_code_t   code;
  hsiao_decode_t clean;
  hsiao_decode_t single;
  hsiao_decode_t double;
  hsiao_decode_t zeros;
  hsiao_decode_t ones;
  logic          first_one;
  logic          second_one;

  assign code = hsiao_encode(data_i);
  assign clean = hsiao_decode(code);
  assign single = hsiao_decode(code ^ first_i);
  assign double = hsiao_decode(code ^ first_i ^ second_i);
  assign zeros = hsiao_decode('0);
  assign ones = hsiao_decode('1);
  assign first_one = first_i != '0 && (first_i & (first_i - 1'b1)) == '0;
  assign second_one = second_i != '0 && (second_i & (second_i - 1'b1)) == '0;

  always_comb begin
    clean_p : assert (clean.code == code && clean.data == data_i && !clean.single_error && !clean.double_error);
    if (first_one) begin
      single_corrected_p : assert (single.data == data_i && single.code == code
          && single.single_error && !single.double_error);
    end
    if (first_one && second_one && first_i != second_i) begin
      double_reported_p : assert (double.double_error && !double.single_error);
    end
    stuck_reported_p : assert (zeros.double_error && ones.double_error);
  end

endmodule

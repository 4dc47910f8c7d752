// First set bit after the last one served, wrapping around to bit 0.
module wwk_alloc_rotate #(
    parameter  int unsigned Width  = 17,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] vector_i,
    input  logic [ Width-1:0] window_i,      // positions after the last one served
    output logic [ Width-1:0] onehot_o,
    output logic [IndexW-1:0] index_o,
    output logic              found_o,
    output logic [ Width-1:0] next_window_o  // window once the result is served
);

  logic [Width-1:0] upper_onehot;
  logic [Width-1:0] wrap_onehot;
  logic             upper_found;
  logic             wrap_found;

  // TWO SEARCHES
  wwk_find_first #(
      .Width(Width)
  ) u_upper (
      .vector_i(vector_i & window_i),
      .onehot_o(upper_onehot),
      .found_o (upper_found)
  );

  wwk_find_first #(
      .Width(Width)
  ) u_wrap (
      .vector_i(vector_i),
      .onehot_o(wrap_onehot),
      .found_o (wrap_found)
  );

  assign onehot_o = upper_found ? upper_onehot : wrap_onehot;
  assign found_o  = wrap_found;

  // WINDOW AFTER THE RESULT
  always_comb begin
    logic served;
    served = 1'b0;
    for (int unsigned position = 0; position < Width; position++) begin
      next_window_o[position] = served;
      served |= onehot_o[position];
    end
  end

  // INDEX OF THE RESULT
  always_comb begin
    index_o = '0;
    for (int unsigned position = 0; position < Width; position++) begin
      index_o |= onehot_o[position] ? IndexW'(position) : '0;
    end
  end

endmodule

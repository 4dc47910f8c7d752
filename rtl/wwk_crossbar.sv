// Crossbar: each output takes the character and abandon of its owner, which sees its room.
module wwk_crossbar #(
    parameter int unsigned  NumPorts = wwk_pkg::NumPorts,
    localparam int unsigned PortW    = $clog2(NumPorts)
) (
    input  wwk_pkg::char_t [NumPorts-1:0]            in_char_i,
    input  logic           [NumPorts-1:0]            in_valid_i,
    input  logic           [NumPorts-1:0]            in_abandon_i,
    input  logic           [NumPorts-1:0]            out_owned_i,
    input  logic           [NumPorts-1:0][PortW-1:0] out_owner_i,
    input  logic           [NumPorts-1:0]            out_room_i,
    output wwk_pkg::char_t [NumPorts-1:0]            out_char_o,
    output logic           [NumPorts-1:0]            out_valid_o,
    output logic           [NumPorts-1:0]            out_abandon_o,
    output logic           [NumPorts-1:0]            in_owned_o,     // the input owns an output
    output logic           [NumPorts-1:0]            in_room_o       // and that output has room
);

  // OWNER DECODE
  // An owner index above NumPorts-1 selects nothing, so the output sees no write.
  logic [NumPorts-1:0][NumPorts-1:0] select;  // [output][input]

  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned in = 0; in < NumPorts; in++) begin
        select[out][in] = out_owned_i[out] && (out_owner_i[out] == PortW'(in));
      end
    end
  end

  // AND-OR MULTIPLEXERS
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      logic [wwk_pkg::CharW-1:0] char_bits;
      char_bits          = '0;
      out_valid_o[out]   = 1'b0;
      out_abandon_o[out] = 1'b0;
      for (int unsigned in = 0; in < NumPorts; in++) begin
        char_bits |= {wwk_pkg::CharW{select[out][in]}} & wwk_pkg::CharW'(in_char_i[in]);
        out_valid_o[out] |= select[out][in] & in_valid_i[in];
        out_abandon_o[out] |= select[out][in] & in_abandon_i[in];
      end
      out_char_o[out] = char_bits;
    end
  end

  // OWNED OUTPUT SEEN BY EACH INPUT
  always_comb begin
    for (int unsigned in = 0; in < NumPorts; in++) begin
      in_owned_o[in] = 1'b0;
      in_room_o[in]  = 1'b0;
      for (int unsigned out = 0; out < NumPorts; out++) begin
        in_owned_o[in] |= select[out][in];
        in_room_o[in] |= select[out][in] & out_room_i[out];
      end
    end
  end

endmodule

// Crossbar: each output takes the character and abandon of the input that owns it.
module wwk_crossbar #(
    parameter int unsigned  NumPorts = wwk_pkg::NumPorts,
    localparam int unsigned PortW    = $clog2(NumPorts)
) (
    input  wwk_pkg::char_t [NumPorts-1:0]            in_char_i,
    input  logic           [NumPorts-1:0]            in_valid_i,
    input  logic           [NumPorts-1:0]            in_abandon_i,
    input  logic           [NumPorts-1:0]            out_owned_i,
    input  logic           [NumPorts-1:0][PortW-1:0] out_owner_i,
    output wwk_pkg::char_t [NumPorts-1:0]            out_char_o,
    output logic           [NumPorts-1:0]            out_valid_o,
    output logic           [NumPorts-1:0]            out_abandon_o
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

  // ASSERTIONS
`ifndef SYNTHESIS
  // The crossbar has no clock, so these are deferred immediate assertions. Each one is guarded
  // by a known strobe to keep a four-state simulator quiet before reset.
  for (genvar out = 0; out < NumPorts; out++) begin : gen_output_check
    always_comb begin
      if (out_owned_i[out] === 1'b1) begin
        assert final (out_owner_i[out] < PortW'(NumPorts))
        else $error("output %0d owned by input %0d, which does not exist", out, out_owner_i[out]);
      end
      if (out_valid_o[out] === 1'b1 || out_abandon_o[out] === 1'b1) begin
        assert final (out_owned_i[out])
        else $error("output %0d written while it has no owner", out);
      end
    end
  end

  for (genvar in = 0; in < NumPorts; in++) begin : gen_input_check
    localparam logic [PortW-1:0] InputIndex = in[PortW-1:0];
    logic [NumPorts-1:0] owned_by_input;

    always_comb begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        owned_by_input[out] = out_owned_i[out] && (out_owner_i[out] == InputIndex);
      end
    end

    always_comb begin
      if (!$isunknown(owned_by_input)) begin
        assert final ($onehot0(owned_by_input))
        else $error("input %0d owns more than one output", in);
      end
      if (in_valid_i[in] === 1'b1) begin
        assert final ($countones(owned_by_input) == 1)
        else $error("input %0d forwards a character without owning an output", in);
      end
      if (in_abandon_i[in] === 1'b1) begin
        assert final ($countones(owned_by_input) == 1 && in_valid_i[in] !== 1'b1)
        else $error("input %0d abandons without owning an output, or while it writes", in);
      end
    end
  end
`endif

endmodule

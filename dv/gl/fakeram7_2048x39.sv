// Behavioral model of the ASAP7 2048x39 single-port RAM macro for gate-level simulation.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] memory[2048];

  // Read data changes at every enabled edge, also on a write (old word), as the RAM wrapper's
  // model of the macro does.
  //
  // An unknown enable or address must not pass for an idle cycle, so it turns the read data to x,
  // and where a write cannot be ruled out it turns the word, or with an unknown address every
  // word, to x. The stored words then show any x that reaches the controls.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      rd_out <= $isunknown({ce_in, addr_in}) ? 'x : memory[addr_in];
      if (we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < 2048; word++) begin
            memory[word] <= 'x;
          end
        end else if ($isunknown({ce_in, we_in})) begin
          memory[addr_in] <= 'x;
        end else begin
          memory[addr_in] <= wd_in;
        end
      end
    end
  end

endmodule

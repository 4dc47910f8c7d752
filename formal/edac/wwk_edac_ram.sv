// Bank RAM of the EDAC proofs: the wrapper's behavioral model with nondeterministic bit flips.
module wwk_sram_sp #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] rdata_q;

  assign rdata_o = rdata_q;

`ifdef EDAC_FREE_RAM

  // FREE READ DATA
  // Every read returns any word, so the control proofs hold for every upset pattern.
  (* anyseq *) logic [Width-1:0] any_word;

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      rdata_q <= any_word;
    end
  end

`else

  // WORDS AND FLIPS
  // A word takes at most one flipped bit between two writes. A flip in the cycle of a write to
  // its word is lost, and the read of a flipped word in the flip's cycle still sees the old bits.
  logic [Width-1:0] memory  [Words];
  logic [Words-1:0] flipped_q;

  (* anyseq *) logic [Width-1:0] flip [Words];

`ifdef EDAC_NARROW
  // Data bits the host never sets are never flipped either (see the formal wrapper).
  localparam logic [Width-1:0] FlipMask = {{(Width - 32) {1'b0}}, {(32 - `EDAC_NARROW) {1'b1}},
                                           {`EDAC_NARROW{1'b0}}};
`endif

  always_comb begin
    for (int unsigned word = 0; word < Words; word++) begin
      assume ((flip[word] & (flip[word] - 1'b1)) == '0);
`ifdef EDAC_NARROW
      assume ((flip[word] & FlipMask) == '0);
`endif
      if (flipped_q[word]) assume (flip[word] == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      rdata_q <= memory[addr_i];
    end
    for (int unsigned word = 0; word < Words; word++) begin
      if (ce_i && we_i && addr_i == AddrW'(word)) begin
        memory[word]    <= wdata_i;
        flipped_q[word] <= 1'b0;
      end else begin
        memory[word]    <= memory[word] ^ flip[word];
        flipped_q[word] <= flipped_q[word] || flip[word] != '0;
      end
    end
  end

`endif

endmodule

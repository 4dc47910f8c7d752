// Disagreement pairs of a block, registered on entry and decoded into the odd replica.
module wwk_reg_disagree #(
    parameter int unsigned NumPairs = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [NumPairs-1:0][1:0] pairs_i,    // replicas a and b differ, b and c differ
    output logic [         2:0]      disagree_o  // the replica that left the other two
);

  // JOINED PAIRS
  logic [1:0] pairs;

  always_comb begin
    pairs = '0;
    for (int unsigned index = 0; index < NumPairs; index++) begin
      pairs |= pairs_i[index];
    end
  end

  // The pairs arrive through an OR tree that spans the block, so they are registered on entry
  // and counting and the interrupt see them one cycle late. The odd replica is named once for
  // the block, which is exact under a single upset.
  logic [1:0] pairs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_q <= '0;
    end else begin
      pairs_q <= pairs;
    end
  end

  // DECODE
  assign disagree_o[0] = pairs_q[0] && !pairs_q[1];
  assign disagree_o[1] = pairs_q[0] && pairs_q[1];
  assign disagree_o[2] = !pairs_q[0] && pairs_q[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  disagree_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(disagree_o))
  else $error("two replicas named in one cycle");
`endif

endmodule

// Control register held in three voted replicas, or in one flop without TMR.
module wwk_tmr_reg #(
    parameter int unsigned             Width      = 1,
    parameter bit                      TmrEnable  = 1'b1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic [      2:0] err_o    // replica that disagrees with the vote
);

  if (TmrEnable) begin : gen_tmr
    logic [Width-1:0] replica_a;
    logic [Width-1:0] replica_b;
    logic [Width-1:0] replica_c;

    // REPLICAS
    // Synthesis would merge the replicas because they share their input. The keep sits on the
    // block, not on the variables: a kept variable also pins its net, which costs an inverter per
    // replica, and dont_touch would build the next-state logic again in front of every replica.
    (* keep = "true" *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        replica_a <= ResetValue;
        replica_b <= ResetValue;
        replica_c <= ResetValue;
      end else begin
        replica_a <= d_i;
        replica_b <= d_i;
        replica_c <= d_i;
      end
    end

    // VOTE
    assign q_o = (replica_a & replica_b) | (replica_b & replica_c) | (replica_a & replica_c);

    // DISAGREEMENT FLAGS
    // A single bit compares each replica with the vote, which takes three XOR where the word
    // form takes two XOR and three gates. A word forms one flag per register, not per bit, to
    // save area. Under a single upset the odd replica is named exactly. Two replicas upset in
    // different bits of one word in one cycle blame replica b, which the counters accept because
    // the design assumes single upsets.
    if (Width == 1) begin : gen_flag_bit
      assign err_o = {replica_c, replica_b, replica_a} ^ {3{q_o}};
    end else begin : gen_flag_word
      // The per-bit differences are kept so that each maps to one XOR2 cell. Left free, synthesis
      // folds them into the vote and the OR tree as AO221 and AO32 cells behind inverters, which
      // is smaller in area but costs more cells.
      (* keep = "true" *) logic [Width-1:0] differ_ab;
      (* keep = "true" *) logic [Width-1:0] differ_bc;
      logic disagree_ab;
      logic disagree_bc;

      assign differ_ab = replica_a ^ replica_b;
      assign differ_bc = replica_b ^ replica_c;
      assign disagree_ab = |differ_ab;
      assign disagree_bc = |differ_bc;
      assign err_o[0] = disagree_ab && !disagree_bc;
      assign err_o[1] = disagree_ab && disagree_bc;
      assign err_o[2] = !disagree_ab && disagree_bc;
    end
  end else begin : gen_plain
    logic [Width-1:0] value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= ResetValue;
      end else begin
        value_q <= d_i;
      end
    end

    assign q_o   = value_q;
    assign err_o = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(err_o))
  else $error("more than one replica flagged");
`endif

endmodule

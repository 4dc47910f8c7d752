// Control register held in three voted replicas, or in one flop without TMR.
module wwk_tmr_reg #(
    parameter int unsigned      Width      = 1,
    parameter bit               TmrEnable  = 1'b1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic [      2:0] err_o  // replica that disagrees with the vote
);

  if (TmrEnable) begin : gen_tmr
    // Synthesis would merge the replicas because they share their input.
    (* keep = "true", dont_touch = "true" *) logic [Width-1:0] replica_a;
    (* keep = "true", dont_touch = "true" *) logic [Width-1:0] replica_b;
    (* keep = "true", dont_touch = "true" *) logic [Width-1:0] replica_c;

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

    logic [Width-1:0] diff_ab;
    logic [Width-1:0] diff_bc;
    logic [Width-1:0] diff_ac;

    assign diff_ab = replica_a ^ replica_b;
    assign diff_bc = replica_b ^ replica_c;
    assign diff_ac = replica_a ^ replica_c;

    assign q_o = (replica_a & replica_b) | (replica_b & replica_c) | (replica_a & replica_c);
    assign err_o[0] = |(diff_ab & diff_ac);
    assign err_o[1] = |(diff_ab & diff_bc);
    assign err_o[2] = |(diff_ac & diff_bc);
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

endmodule

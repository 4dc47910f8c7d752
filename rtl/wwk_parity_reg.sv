// Register checked by one parity bit, or plain flops without TMR.
module wwk_parity_reg #(
    parameter int unsigned             Width      = 1,
    parameter bit                      TmrEnable  = 1'b1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             ok_o     // parity holds, the consumer may act on q_o
);

  logic [Width-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= ResetValue;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

  if (TmrEnable) begin : gen_parity
    logic parity_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        parity_q <= ^ResetValue;
      end else begin
        parity_q <= ^d_i;
      end
    end

    assign ok_o = (^value_q) == parity_q;
  end else begin : gen_plain
    assign ok_o = 1'b1;
  end

endmodule

// Interrupt status with write-one-to-clear, its enable and the interrupt output, all voted.
module wwk_reg_irq #(
    parameter int unsigned Width     = 1,
    parameter bit          TmrEnable = 1'b1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] set_i,           // causes of this cycle
    // REGISTER WRITES
    input  logic             status_write_i,
    input  logic             enable_write_i,
    input  logic [Width-1:0] write_mask_i,    // bits of the written lanes
    input  logic [Width-1:0] write_ones_i,
    // STATE
    output logic [Width-1:0] status_o,
    output logic [Width-1:0] enable_o,
    output logic             irq_o,
    output logic [      1:0] disagree_o
);

  // ENABLE
  logic [Width-1:0] enable_d;
  logic [Width-1:0] enable_q;
  logic [      1:0] enable_pairs;

  assign enable_d = enable_write_i ? (enable_q & ~write_mask_i) | write_ones_i : enable_q;

  wwk_tmr_reg #(
      .Width     (Width),
      .TmrEnable (TmrEnable),
      .ResetValue('0)
  ) u_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (enable_d),
      .q_o       (enable_q),
      .disagree_o(enable_pairs)
  );

  // STATUS AND OUTPUT
  // The pending causes and the output decide whether software is called, so both are voted.
  typedef struct packed {
    logic [Width-1:0] status;
    logic             irq;
  } irq_t;

  logic [Width-1:0] clear;
  irq_t             irq_d;
  irq_t             irq_q;
  logic [      1:0] irq_pairs;

  assign clear = status_write_i ? write_ones_i : '0;
  assign irq_d = '{status: (irq_q.status & ~clear) | set_i, irq: |(irq_q.status & enable_q)};

  wwk_tmr_reg #(
      .Width     ($bits(irq_t)),
      .TmrEnable (TmrEnable),
      .ResetValue('0)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (irq_d),
      .q_o       (irq_q),
      .disagree_o(irq_pairs)
  );

  assign status_o   = irq_q.status;
  assign enable_o   = enable_q;
  assign irq_o      = irq_q.irq;
  assign disagree_o = enable_pairs | irq_pairs;

  // ASSERTIONS
`ifndef SYNTHESIS
  irq_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ($past(set_i) & ~irq_q.status) == '0)
  else $error("interrupt cause not recorded");

  irq_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(
      |(irq_q.status & enable_q)
  ))
  else $error("interrupt output does not follow status and enable");
`endif

endmodule

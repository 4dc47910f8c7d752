// Response buffer of the EDAC controller: in-order entries and the slots promised at issue.
module wwk_edac_rsp
  import wwk_edac_pkg::*;
#(
    parameter edac_cfg_t Cfg = wwk_edac_pkg::DefaultCfg,
    parameter type rsp_t = wwk_edac_pkg::edac_rsp_t,
    localparam type push_t = struct packed {
      logic valid;
      rsp_t rsp;
    }
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // DECODE AND ISSUE
    input  push_t       push_i,
    input  logic        slot_take_i,
    output logic        slot_free_o,
    // HOST
    output rsp_t        rsp_o,
    output logic        rsp_valid_o,
    input  logic        rsp_ready_i,
    // EVENTS
    output logic  [1:0] tmr_err_o
);

  localparam int unsigned Depth = RspDepth;
  localparam int unsigned SlotW = $clog2(Depth);
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned SumW = FillW + 1;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [FillW-1:0] fill_t;
  typedef logic [SumW-1:0] sum_t;

  if (Depth < 2) begin : gen_depth_check
    $error("wwk_edac_rsp: RspDepth must be at least 2");
  end

  function automatic slot_t slot_add(slot_t slot, fill_t step);
    int unsigned sum;
    sum = 32'(slot) + 32'(step);
    if (sum >= Depth) begin
      sum -= Depth;
    end
    return slot_t'(sum);
  endfunction

  // CONTROL REGISTERS
  typedef struct packed {
    slot_t head;
    fill_t fill;      // responses held
    fill_t promised;  // slots taken at issue whose response is not pushed yet
    logic  free;      // a slot can be promised in this cycle
  } ctrl_t;

  localparam ctrl_t CtrlReset = '{head: '0, fill: '0, promised: '0, free: 1'b1};

  ctrl_t             ctrl_q;
  ctrl_t             ctrl_d;

  // ENTRIES
  rsp_t  [Depth-1:0] entry_q;  // not reset
  logic              push;
  logic              pop;
  slot_t             tail;

  assign push = push_i.valid;
  assign pop  = rsp_valid_o && rsp_ready_i;
  assign tail = slot_add(ctrl_q.head, ctrl_q.fill);

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail] <= push_i.rsp;
    end
  end

  // COUNTS
  // The free flag is formed from the next counts, so the issue stage sees a flop and the pop of
  // the current cycle is not counted. At full rate an entry is promised, pushed and popped in
  // three consecutive cycles, so two slots in use still leave one free.
  fill_t fill_d;
  fill_t promised_d;
  sum_t  used_d;

  assign fill_d = ctrl_q.fill + fill_t'(push) - fill_t'(pop);
  assign promised_d = ctrl_q.promised + fill_t'(slot_take_i) - fill_t'(push);
  assign used_d = sum_t'(fill_d) + sum_t'(promised_d);

  assign ctrl_d = '{
          head: pop ? slot_add(ctrl_q.head, fill_t'(1)) : ctrl_q.head,
          fill: fill_d,
          promised: promised_d,
          free: used_d < sum_t'(Depth)
      };

  // PROTECTED REGISTERS
  logic [$bits(ctrl_t)-1:0] ctrl_bits;

  wwk_tmr_reg #(
      .Width     ($bits(ctrl_t)),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(CtrlReset)
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ctrl_d),
      .q_o       (ctrl_bits),
      .disagree_o(tmr_err_o)
  );

  assign ctrl_q      = ctrl_t'(ctrl_bits);

  // OUTPUTS
  assign slot_free_o = ctrl_q.free;
  assign rsp_valid_o = ctrl_q.fill != '0;
  assign rsp_o       = entry_q[ctrl_q.head];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset
  a_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !rsp_valid_o)
  else $error("response valid in reset");

  // Slots
  a_take_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_take_i |-> slot_free_o)
  else $error("slot taken with none free");

  a_push_promised :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> ctrl_q.promised != '0)
  else $error("response pushed without a promised slot");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> ctrl_q.fill < fill_t'(Depth))
  else $error("response pushed into a full buffer");

  a_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_t'(ctrl_q.fill) + sum_t'(ctrl_q.promised) <= sum_t'(Depth))
  else $error("more slots held and promised than entries");

  a_free_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_free_o == (sum_t'(ctrl_q.fill) + sum_t'(ctrl_q.promised) < sum_t'(Depth)))
  else $error("free flag disagrees with the counts");

  // Decode pushes the response of an issued access in the next cycle, every op included.
  a_push_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_take_i |=> push)
  else $error("no response pushed in the cycle after its slot was taken");

  a_take_before_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> $past(slot_take_i))
  else $error("response pushed without an access taken in the cycle before");

  // Full rate
  a_full_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ready_i |=> slot_free_o)
  else $error("no free slot in the cycle after the host was ready");

  // Host handshake
  // verilog_format: off
  property response_held;
    @(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o);
  endproperty
  // verilog_format: on

  a_response_held :
  assert property (response_held)
  else $error("response dropped or changed while stalled");

  // Order
  // Every entry carries the number of its push, and the head must carry the number of the next
  // pop, so a lost, doubled or reordered response fires at once.
  int unsigned pushed_q;
  int unsigned popped_q;
  int unsigned entry_order_q[Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 0;
      popped_q <= 0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1;
      end
      if (pop) begin
        popped_q <= popped_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_order_q[tail] <= pushed_q;
    end
  end

  a_fill_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ctrl_q.fill) == pushed_q - popped_q)
  else $error("buffer holds %0d responses, %0d unpopped pushes", ctrl_q.fill, pushed_q - popped_q);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> entry_order_q[ctrl_q.head] == popped_q)
  else $error("response %0d offered where %0d is due", entry_order_q[ctrl_q.head], popped_q);
`endif

endmodule

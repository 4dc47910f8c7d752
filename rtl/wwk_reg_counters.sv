// Saturating event counters of a register file, each read and cleared at its own word.
module wwk_reg_counters #(
    parameter int unsigned                              NumCounters = 1,
    parameter int unsigned                              CountW      = 16,
    parameter int unsigned                              StepW       = 1,
    parameter int unsigned                              WordW       = 10,
    parameter logic        [      WordW-1:0]            FirstWord   = '0,
    parameter logic        [NumCounters-1:0][StepW-1:0] MaxStep     = {NumCounters{StepW'(1)}},
    parameter logic        [NumCounters-1:0]            AddStep     = '0,
    parameter logic        [NumCounters-1:0]            SharedSum   = '0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NumCounters-1:0][StepW-1:0] step_i,   // events of this cycle
    // REGISTER ACCESS
    input  logic [      WordW-1:0]            word_i,
    input  logic                              clear_i,  // write with at least one lane
    output logic                              hit_o,    // word_i is a counter
    output logic [     CountW-1:0]            count_o   // counter at word_i, 0 elsewhere
);

  typedef logic [CountW-1:0] count_t;

  localparam logic [WordW-1:0] LastWord = FirstWord + WordW'(NumCounters - 1);

  // Highest counter of the shared sum
  function automatic bit shared_count_unset(int counter);
    return SharedSum >> (counter + 1) == '0;
  endfunction

  // Counters are data and stay in plain flops.
  logic   [NumCounters-1:0] count_clear;
  count_t [NumCounters-1:0] count_q;

  // SHARED SUM
  // The counters in SharedSum step from flops and at most one of them in a cycle, so they share
  // one adder. Their steps select its input.
  count_t                   shared_count;
  logic   [       CountW:0] shared_sum;
  count_t                   shared_stepped;

  // The last counter of the group is the default, so no step needs to be decoded for it.
  always_comb begin
    shared_count = '0;
    for (int counter = NumCounters - 1; counter >= 0; counter--) begin
      if (SharedSum[counter] && (shared_count_unset(counter) || step_i[counter] != '0)) begin
        shared_count = count_q[counter];
      end
    end
  end

  assign shared_sum = {1'b0, shared_count} + (CountW + 1)'(1);
  assign shared_stepped = shared_sum[CountW] ? '1 : shared_sum[CountW-1:0];

  // COUNTERS
  // Every possible sum is formed from the flops alone and the step only selects one, because
  // events can arrive late in the cycle. A counter in AddStep adds its step instead, which must
  // then come from a flop. A clear that meets an event leaves the event's count, so the event is
  // not lost.
  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter
    count_t count_d;

    if (SharedSum[counter]) begin : gen_shared_sum
      assign count_d = step_i[counter] != '0 ? shared_stepped : count_q[counter];
    end else if (AddStep[counter]) begin : gen_add
      logic [CountW:0] sum;

      assign sum = {1'b0, count_q[counter]} + (CountW + 1)'(step_i[counter]);
      assign count_d = sum[CountW] ? '1 : sum[CountW-1:0];
    end else begin : gen_select
      localparam int unsigned Sums = int'(MaxStep[counter]);

      count_t [Sums:1] stepped;

      for (genvar step = 1; step <= Sums; step++) begin : gen_sum
        logic [CountW:0] sum;

        assign sum = {1'b0, count_q[counter]} + (CountW + 1)'(step);
        assign stepped[step] = sum[CountW] ? '1 : sum[CountW-1:0];
      end

      always_comb begin
        count_d = count_q[counter];
        for (int unsigned step = 1; step <= Sums; step++) begin
          if (int'(step_i[counter]) >= step) begin
            count_d = stepped[step];
          end
        end
      end
    end

    assign count_clear[counter] = clear_i && word_i == FirstWord + WordW'(counter);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if (count_clear[counter]) begin
        count_q[counter] <= count_t'(step_i[counter]);
      end else begin
        count_q[counter] <= count_d;
      end
    end
  end

  // READ
  assign hit_o = word_i >= FirstWord && word_i <= LastWord;

  always_comb begin
    count_o = '0;
    for (int unsigned counter = 0; counter < NumCounters; counter++) begin
      if (word_i == FirstWord + WordW'(counter)) begin
        count_o = count_q[counter];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumCounters >= 1 && FirstWord <= LastWord)
    else $fatal(1, "the counters must fit the register words");
  end

  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter_check
    initial begin
      assert (MaxStep[counter] >= 1 && (!SharedSum[counter] || MaxStep[counter] == 1))
      else $fatal(1, "counter %0d has a step limit below 1, or above 1 in the shared sum", counter);
    end

    if (!AddStep[counter]) begin : gen_step_check
      assert property (@(posedge clk_i) disable iff (!rst_ni) step_i[counter] <= MaxStep[counter])
      else $error("counter %0d stepped past its sums", counter);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[counter] == '1 && !count_clear[counter] |=> count_q[counter] == '1)
    else $error("counter %0d wrapped", counter);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_clear[counter] |=> count_q[counter] == count_t'($past(
        step_i[counter]
    )))
    else $error("counter %0d clear lost its event", counter);
  end

  logic [NumCounters-1:0] stepping;

  always_comb begin
    for (int unsigned counter = 0; counter < NumCounters; counter++) begin
      stepping[counter] = step_i[counter] != '0;
    end
  end

  shared_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(SharedSum & stepping))
  else $error("two counters of the shared sum step in one cycle");
`endif

endmodule

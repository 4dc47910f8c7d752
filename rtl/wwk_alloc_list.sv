// Allocator wait list in order of entry, and the select stage that searches it.
module wwk_alloc_list #(
    parameter  wwk_pkg::cfg_t Cfg      = wwk_pkg::DefaultCfg,
    localparam int unsigned   NumPorts = Cfg.NumPorts,
    localparam int unsigned   PortW    = $clog2(NumPorts)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // SLOTS BY INPUT
    input  logic [NumPorts-1:0]               listed_i,
    input  logic [NumPorts-1:0]               high_i,
    input  logic [NumPorts-1:0]               drop_i,
    input  logic                              grant_i,
    input  logic [NumPorts-1:0][NumPorts-1:0] candidates_i,
    // INTAKE
    input  logic                              append_i,
    input  logic [   PortW-1:0]               append_input_i,
    // SELECT REGISTERS
    output logic                              select_valid_o,
    output logic [   PortW-1:0]               select_input_o,
    output logic [NumPorts-1:0]               select_candidates_o,
    // LIST CONTENTS
    output logic [NumPorts-1:0]               entry_valid_o,
    output logic [NumPorts-1:0][   PortW-1:0] entry_input_o,
    output logic [         2:0]               tmr_err_o
);

  localparam int unsigned IndexRange = 2 ** PortW;
  localparam int unsigned ListW = NumPorts * (PortW + 1);
  localparam int unsigned SelectW = 1 + PortW + NumPorts;

  logic [  NumPorts-1:0]               entry_valid_q;
  logic [  NumPorts-1:0]               entry_valid_d;
  logic [  NumPorts-1:0][   PortW-1:0] entry_input_q;
  logic [  NumPorts-1:0][   PortW-1:0] entry_input_d;
  logic [  NumPorts-1:0][NumPorts-1:0] holds;  // [position][input]
  logic [  NumPorts-1:0]               eligible;
  logic [  NumPorts-1:0]               entry_eligible;
  logic [  NumPorts-1:0]               entry_high;
  logic [  NumPorts-1:0]               entry_dropped;
  logic [  NumPorts-1:0]               entry_granted;
  logic [  NumPorts-1:0]               entry_removed;
  logic [IndexRange-1:0]               high_range;
  logic [IndexRange-1:0]               drop_range;
  logic [  NumPorts-1:0]               granted_ahead;
  logic [  NumPorts-1:0][   PortW-1:0] dropped_before;
  logic [  NumPorts-1:0][   PortW-1:0] dropped_before_plus;
  logic [  NumPorts-1:0]               high_onehot;
  logic [  NumPorts-1:0]               any_onehot;
  logic [  NumPorts-1:0]               chosen;
  logic [  NumPorts-1:0]               chosen_input;
  logic                                high_found;
  logic                                any_found;
  logic                                select_valid_d;
  logic [     PortW-1:0]               select_input_d;
  logic [  NumPorts-1:0]               select_candidates_d;
  logic [  NumPorts-1:0][   PortW-1:0] removed_before;
  logic [  NumPorts-1:0]               packed_valid;
  logic [  NumPorts-1:0][   PortW-1:0] packed_input;
  logic [           2:0]               list_err;
  logic [           2:0]               select_err;

  // POSITION DECODE
  // Decoded from the list registers early in the cycle. The late eligibility bits then pass
  // one AND-OR per position instead of a mux tree.
  always_comb begin
    for (int unsigned position = 0; position < NumPorts; position++) begin
      for (int unsigned input_index = 0; input_index < NumPorts; input_index++) begin
        holds[position][input_index] = entry_valid_q[position] &&
            entry_input_q[position] == PortW'(input_index);
      end
    end
  end

  // ELIGIBILITY
  // Masks are reduced per input before the positions pick their bits. The entry granted in
  // this cycle and every entry dropped in this cycle are excluded.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NumPorts; input_index++) begin
      eligible[input_index] = listed_i[input_index] & ~drop_i[input_index] &
          ~(grant_i && select_input_o == PortW'(input_index)) & (|candidates_i[input_index]);
    end
    high_range = '0;
    drop_range = '0;
    high_range[NumPorts-1:0] = high_i;
    drop_range[NumPorts-1:0] = drop_i;
    for (int unsigned position = 0; position < NumPorts; position++) begin
      entry_eligible[position] = |(holds[position] & eligible);
      entry_high[position] = high_range[entry_input_q[position]];
      entry_dropped[position] = entry_valid_q[position] & drop_range[entry_input_q[position]];
      entry_granted[position]  = entry_valid_q[position] &&
          entry_input_q[position] == select_input_o;
    end
  end

  // OLDEST ELIGIBLE ENTRY
  wwk_find_first #(
      .Width(NumPorts)
  ) u_first_high (
      .vector_i(entry_eligible & entry_high),
      .onehot_o(high_onehot),
      .found_o (high_found)
  );

  wwk_find_first #(
      .Width(NumPorts)
  ) u_first_any (
      .vector_i(entry_eligible),
      .onehot_o(any_onehot),
      .found_o (any_found)
  );

  assign chosen = high_found ? high_onehot : any_onehot;

  // SELECTED INPUT AND ITS CANDIDATES
  always_comb begin
    select_input_d      = '0;
    select_candidates_d = '0;
    for (int unsigned input_index = 0; input_index < NumPorts; input_index++) begin
      chosen_input[input_index] = 1'b0;
      for (int unsigned position = 0; position < NumPorts; position++) begin
        chosen_input[input_index] |= chosen[position] & holds[position][input_index];
      end
      select_input_d |= chosen_input[input_index] ? PortW'(input_index) : '0;
      select_candidates_d |= chosen_input[input_index] ? candidates_i[input_index] : '0;
    end
  end

  assign select_valid_d = any_found;

  wwk_tmr_reg #(
      .Width    (SelectW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_select (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({select_valid_d, select_input_d, select_candidates_d}),
      .q_o   ({select_valid_o, select_input_o, select_candidates_o}),
      .err_o (select_err)
  );

  // COMPACTION
  // Every kept entry moves down by the number of removed entries ahead of it. The count of
  // dropped entries is ready early, and the late grant only picks between it and the count
  // plus one. The shift is then applied one bit at a time from the least significant bit,
  // which never lets two kept entries meet in one position.
  always_comb begin
    logic [PortW:0] count;
    logic           ahead;
    count = '0;
    ahead = 1'b0;
    for (int unsigned position = 0; position < NumPorts; position++) begin
      dropped_before[position]      = count[PortW-1:0];
      dropped_before_plus[position] = count[PortW-1:0] + 1'b1;
      granted_ahead[position]       = ahead;
      count += (PortW + 1)'(entry_dropped[position]);
      ahead |= entry_granted[position] & ~entry_dropped[position];
    end
  end

  always_comb begin
    for (int unsigned position = 0; position < NumPorts; position++) begin
      entry_removed[position] = entry_dropped[position] | (grant_i & entry_granted[position]);
      removed_before[position] = (grant_i && granted_ahead[position]) ?
          dropped_before_plus[position] : dropped_before[position];
    end
  end

  always_comb begin
    logic [2*NumPorts-1:0]            stage_valid;
    logic [2*NumPorts-1:0][PortW-1:0] stage_input;
    logic [2*NumPorts-1:0][PortW-1:0] stage_shift;
    logic [  NumPorts-1:0]            next_valid;
    logic [  NumPorts-1:0][PortW-1:0] next_input;
    logic [  NumPorts-1:0][PortW-1:0] next_shift;
    logic                             stay;
    logic                             arrive;

    stage_valid = '0;
    stage_input = '0;
    stage_shift = '0;
    for (int unsigned position = 0; position < NumPorts; position++) begin
      stage_valid[position] = entry_valid_q[position] & ~entry_removed[position];
      stage_input[position] = stage_valid[position] ? entry_input_q[position] : '0;
      stage_shift[position] = removed_before[position];
    end

    for (int unsigned stage = 0; stage < PortW; stage++) begin
      for (int unsigned position = 0; position < NumPorts; position++) begin
        stay = stage_valid[position] & ~stage_shift[position][stage];
        arrive = stage_valid[position+(1<<stage)] & stage_shift[position+(1<<stage)][stage];
        next_valid[position] = stay | arrive;
        next_input[position] = (stay ? stage_input[position] : '0) |
            (arrive ? stage_input[position+(1<<stage)] : '0);
        next_shift[position] = (stay ? stage_shift[position] : '0) |
            (arrive ? stage_shift[position+(1<<stage)] : '0);
      end
      stage_valid = '0;
      stage_input = '0;
      stage_shift = '0;
      stage_valid[NumPorts-1:0] = next_valid;
      stage_input[NumPorts-1:0] = next_input;
      stage_shift[NumPorts-1:0] = next_shift;
    end

    packed_valid = stage_valid[NumPorts-1:0];
    packed_input = stage_input[NumPorts-1:0];
  end

  // APPEND AT THE TAIL
  always_comb begin
    entry_valid_d = packed_valid;
    entry_input_d = packed_input;
    for (int unsigned position = 0; position < NumPorts; position++) begin
      if (append_i && !packed_valid[position] && (position == 0 || packed_valid[position-1])) begin
        entry_valid_d[position] = 1'b1;
        entry_input_d[position] = append_input_i;
      end
    end
  end

  wwk_tmr_reg #(
      .Width    (ListW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_list (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({entry_valid_d, entry_input_d}),
      .q_o   ({entry_valid_q, entry_input_q}),
      .err_o (list_err)
  );

  assign entry_valid_o = entry_valid_q;
  assign entry_input_o = entry_input_q;
  assign tmr_err_o     = list_err | select_err;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar position = 1; position < NumPorts; position++) begin : gen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[position] |-> entry_valid_q[position-1])
    else $error("list position %0d holds an entry behind a gap", position);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_i |-> !entry_valid_q[NumPorts-1] || entry_removed != '0)
  else $error("append to a full list");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      entry_valid_d
  ) + $countones(
      entry_removed
  ) == $countones(
      entry_valid_q
  ) + $countones(
      append_i
  ))
  else $error("compaction lost or duplicated an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(chosen))
  else $error("select stage chose more than one position");
`endif

endmodule

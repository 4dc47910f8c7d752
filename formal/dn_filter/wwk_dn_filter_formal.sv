// Twin filter with short tags, its environment, its checker and the lemmas on its internal state.
module wwk_dn_filter_formal
  import wwk_dn_pkg::*;
#(
    parameter  int unsigned Entries   = 4,
    parameter  bit          Tmr       = 1'b1,
    parameter  int unsigned AgeMax    = 3,
    localparam int unsigned SourceW   = 2,
    localparam int unsigned SequenceW = 2
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [   NumNets-1:0]                request_i,
    input logic [   NumNets-1:0][  SourceW-1:0] source_i,
    input logic [   NumNets-1:0][SequenceW-1:0] sequence_i,
    input logic                                 age_tick_i,
    input logic [AgePeriodW-1:0]                age_period_i
);

  localparam dn_cfg_t Cfg = '{
      TmrEnable: Tmr,
      BufChars: DefaultCfg.BufChars,
      CommitDepth: DefaultCfg.CommitDepth,
      FilterEntries: Entries,
      AgeTickCycles: DefaultCfg.AgeTickCycles,
      AgeMax: AgeMax,
      PrescaleReset: DefaultCfg.PrescaleReset,
      TimeoutReset: DefaultCfg.TimeoutReset,
      NodeAddrReset: DefaultCfg.NodeAddrReset
  };

  typedef struct packed {
    logic [SourceW-1:0]   source;
    logic [SequenceW-1:0] sequence_number;
  } short_tag_t;

  typedef struct packed {
    logic       valid;
    short_tag_t tag;
  } short_req_t;

  typedef struct packed {
    logic valid;
    logic twin;
  } short_rsp_t;

  short_req_t [NumNets-1:0] check_req;
  logic       [NumNets-1:0] check_gnt;
  short_rsp_t [NumNets-1:0] check_rsp;
  logic                     twin;
  logic                     evicted;
  logic       [ExpireW-1:0] expired;
  logic                     parity_err;
  logic       [        1:0] tmr_err;

  for (genvar net = 0; net < NumNets; net++) begin : gen_request
    assign check_req[net] = '{
            valid: request_i[net],
            tag: '{source: source_i[net], sequence_number: sequence_i[net]}
        };
  end

  wwk_dn_filter #(
      .Cfg        (Cfg),
      .tag_t      (short_tag_t),
      .check_req_t(short_req_t),
      .check_rsp_t(short_rsp_t)
  ) u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_req_i (check_req),
      .check_gnt_o (check_gnt),
      .check_rsp_o (check_rsp),
      .age_tick_i  (age_tick_i),
      .age_period_i(age_period_i),
      .twin_o      (twin),
      .evicted_o   (evicted),
      .expired_o   (expired),
      .parity_err_o(parity_err),
      .tmr_err_o   (tmr_err)
  );

  // DESIGN STATE
  // The only internal signals read here. The checker takes the entries and the insertion pointer,
  // and the lemmas below tie the stage, the aging count, the parity bits and the replicas to the
  // checker's shadow so that the proof closes.
  logic       [        Entries-1:0] entry_valid;
  short_tag_t [        Entries-1:0] entry_tag;
  logic       [        Entries-1:0] entry_age;
  logic       [$clog2(Entries)-1:0] pointer;

  assign entry_valid = u_filter.valid_q;
  assign entry_tag = u_filter.tag_q;
  assign entry_age = u_filter.age_q;
  assign pointer = u_filter.pointer_q;

`ifdef FORMAL
`ifndef DN_FILTER_NO_LEMMAS
  always_comb begin
    if (rst_ni) begin
      stage_lemma :
      assert (u_filter.verdict_q.valid == u_check.stage_valid_q
          && (!u_check.stage_valid_q || (u_filter.verdict_q.net == u_check.stage_net_q
                                         && u_filter.verdict_q.twin == u_check.held
                                         && u_filter.stage_tag_q == u_check.stage_tag_q
                                         && u_filter.hit_q == u_check.match))
          && (u_check.stage_valid_q || u_filter.hit_q == '0));
      bad_hit_lemma : assert (!u_filter.bad_hit_q);
      last_net_lemma :
      assert (u_filter.last_net_q == (u_check.served_q ? u_check.last_net_q : 1'b1));
      count_lemma : assert (u_filter.remaining_q == u_check.period_q - u_check.ticks_q);
      parity_reg_lemma : assert (u_filter.hit_ok && u_filter.last_net_ok);
      stage_parity_lemma :
      assert (!u_check.stage_valid_q || u_filter.stage_tag_parity_q == ^u_filter.stage_tag_q);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_parity_lemma
    always_comb begin
      if (rst_ni) begin
        entry_parity_lemma :
        assert (!u_filter.valid_q[entry] || u_filter.parity_q[entry]
            == ^{1'b1, u_filter.age_q[entry], u_filter.tag_q[entry]});
      end
    end
  end

  if (Tmr) begin : gen_replica_lemma
    always_comb begin
      if (rst_ni) begin
        verdict_replica_lemma :
        assert (u_filter.u_verdict.gen_tmr.replica_a
            == u_filter.u_verdict.gen_tmr.replica_b && u_filter.u_verdict.gen_tmr.replica_b
            == u_filter.u_verdict.gen_tmr.replica_c);
        pointer_replica_lemma :
        assert (u_filter.u_pointer.gen_tmr.replica_a
            == u_filter.u_pointer.gen_tmr.replica_b && u_filter.u_pointer.gen_tmr.replica_b
            == u_filter.u_pointer.gen_tmr.replica_c);
        count_replica_lemma :
        assert (u_filter.u_remaining.gen_tmr.replica_a
            == u_filter.u_remaining.gen_tmr.replica_b && u_filter.u_remaining.gen_tmr.replica_b
            == u_filter.u_remaining.gen_tmr.replica_c);
      end
    end
  end
`endif
`endif

  wwk_dn_filter_check #(
      .Cfg        (Cfg),
      .tag_t      (short_tag_t),
      .check_req_t(short_req_t),
      .check_rsp_t(short_rsp_t)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_req_i  (check_req),
      .check_gnt_i  (check_gnt),
      .check_rsp_i  (check_rsp),
      .age_tick_i   (age_tick_i),
      .age_period_i (age_period_i),
      .twin_i       (twin),
      .evicted_i    (evicted),
      .expired_i    (expired),
      .parity_err_i (parity_err),
      .tmr_err_i    (tmr_err),
      .entry_valid_i(entry_valid),
      .entry_tag_i  (entry_tag),
      .entry_age_i  (entry_age),
      .pointer_i    (pointer)
  );

`ifdef FORMAL
  // RESET
  // One reset at the start, then none.
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // ENVIRONMENT
  // A request is held with its tag until granted, as the receivers do. A legal source is never 0.
  logic       [NumNets-1:0] waiting_q;
  short_tag_t [NumNets-1:0] waiting_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q     <= '0;
      waiting_tag_q <= '0;
    end else begin
      waiting_q <= request_i & ~check_gnt;
      for (int net = 0; net < NumNets; net++) begin
        waiting_tag_q[net] <= check_req[net].tag;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (age_period_i >= AgePeriodW'(1) && age_period_i <= AgePeriodW'(AgeMax));
      for (int net = 0; net < NumNets; net++) begin
        if (request_i[net]) assume (source_i[net] != '0);
        if (waiting_q[net]) assume (request_i[net] && check_req[net].tag == waiting_tag_q[net]);
      end
    end
  end

  // COVERS
  // A pair asked in one cycle is judged two cycles after its first grant. A pair that was not
  // asked in one cycle and is judged in adjacent cycles meets through the insertion bypass.
  logic pair_judged_q;
  logic adjacent_twins;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_judged_q <= 1'b0;
    end else begin
      pair_judged_q <= u_check.past_pair_q;
    end
  end

  assign adjacent_twins = u_check.stage_valid_q && u_check.past_verdict_q
      && u_check.past_tag_q == u_check.stage_tag_q && !u_check.past_twin_q && twin;

  always_comb begin
    if (rst_ni) begin
      hit_cover : cover (twin);
      eviction_cover : cover (evicted);
      expiry_cover : cover (expired != '0);
      twins_one_cycle_cover : cover (adjacent_twins && pair_judged_q);
      twins_bypass_cover : cover (adjacent_twins && !pair_judged_q);
      commit_at_step_cover : cover (u_check.commit && u_check.step_q && u_check.valid_q != '0);
      hit_at_step_cover : cover (twin && u_check.step_q && (u_check.match & u_check.age_q) != '0);
    end
  end
`endif

endmodule

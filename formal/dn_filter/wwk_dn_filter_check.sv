// Twin filter checker: a shadow kept from the filter's ports, and the filter's rules against it.
module wwk_dn_filter_check
  import wwk_dn_pkg::*;
#(
    parameter dn_cfg_t Cfg         = wwk_dn_pkg::DefaultCfg,
    parameter type     tag_t       = wwk_dn_pkg::tag_t,
    parameter type     check_req_t = wwk_dn_pkg::check_req_t,
    parameter type     check_rsp_t = wwk_dn_pkg::check_rsp_t
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    // FILTER PORTS
    input check_req_t [                  NumNets-1:0] check_req_i,
    input logic       [                  NumNets-1:0] check_gnt_i,
    input check_rsp_t [                  NumNets-1:0] check_rsp_i,
    input logic                                       age_tick_i,
    input logic       [               AgePeriodW-1:0] age_period_i,
    input logic                                       twin_i,
    input logic                                       evicted_i,
    input logic       [                  ExpireW-1:0] expired_i,
    input logic                                       parity_err_i,
    input logic       [                          1:0] tmr_err_i,
    // DESIGN STATE
    input logic       [        Cfg.FilterEntries-1:0] entry_valid_i,
    input tag_t       [        Cfg.FilterEntries-1:0] entry_tag_i,
    input logic       [        Cfg.FilterEntries-1:0] entry_age_i,
    input logic       [$clog2(Cfg.FilterEntries)-1:0] pointer_i
);

  localparam int unsigned Entries = Cfg.FilterEntries;
  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [AgePeriodW-1:0] period_t;

  // STAND-DOWN
  // A deliberate upset leaves the shadow behind the filter. The upset tests set this flag through
  // the simulator at their first flip, and it holds until the next reset. It is never set in a
  // proof.
  logic stand_down;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stand_down <= 1'b0;
    end else begin
      stand_down <= stand_down;
    end
  end

  // ARBITRATION SHADOW
  logic [NumNets-1:0] request;
  logic               granted;
  logic               granted_net;
  logic               served_q;  // some check granted since reset
  logic               last_net_q;

  for (genvar net = 0; net < NumNets; net++) begin : gen_request
    assign request[net] = check_req_i[net].valid;
  end

  assign granted = |check_gnt_i;
  assign granted_net = check_gnt_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q   <= 1'b0;
      last_net_q <= 1'b0;
    end else if (granted) begin
      served_q   <= 1'b1;
      last_net_q <= granted_net;
    end
  end

  // STAGE SHADOW
  // The check granted in the previous cycle, which is answered in this one.
  logic stage_valid_q;
  logic stage_net_q;
  tag_t stage_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_net_q   <= 1'b0;
      stage_tag_q   <= '0;
    end else begin
      stage_valid_q <= granted;
      stage_net_q   <= granted_net;
      if (granted) begin
        stage_tag_q <= check_req_i[granted_net].tag;
      end
    end
  end

  // AGING SHADOW
  // Ticks are counted up from each step. A step is due in the cycle after the tick that completes
  // the period, and the period in force is the one read at the previous step.
  period_t period_q;
  period_t ticks_q;
  logic    step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= period_t'(Cfg.AgeMax);
      ticks_q  <= '0;
      step_q   <= 1'b0;
    end else if (step_q) begin
      period_q <= age_period_i;
      ticks_q  <= period_t'(age_tick_i);
      step_q   <= age_tick_i && age_period_i == period_t'(1);
    end else if (age_tick_i) begin
      ticks_q <= ticks_q + 1'b1;
      step_q  <= ticks_q + 1'b1 == period_q;
    end
  end

  // ENTRY SHADOW
  entry_vec_t               valid_q;
  tag_t       [Entries-1:0] tag_q;
  entry_vec_t               age_q;
  index_t                   pointer_q;
  logic       [ExpireW-1:0] expired_q;  // entries the previous cycle's step freed

  entry_vec_t               match;
  logic                     held;
  logic                     verdict_twin;
  logic                     commit;
  logic                     evict;
  entry_vec_t               written;
  entry_vec_t               valid_d;
  tag_t       [Entries-1:0] tag_d;
  entry_vec_t               age_d;
  logic       [ExpireW-1:0] expire_count;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match[entry] = valid_q[entry] && tag_q[entry] == stage_tag_q;
    end
  end

  assign held = |match;
  assign verdict_twin = check_rsp_i[stage_net_q].twin;
  assign commit = stage_valid_q && !held;
  assign evict = commit && valid_q[pointer_q];

  // Verdict first, then the aging step, which skips the entry the verdict writes.
  always_comb begin
    valid_d = valid_q;
    tag_d = tag_q;
    age_d = age_q;
    written = '0;
    expire_count = '0;
    if (stage_valid_q && held) begin
      valid_d = valid_q & ~match;
    end else if (commit) begin
      valid_d[pointer_q] = 1'b1;
      tag_d[pointer_q]   = stage_tag_q;
      age_d[pointer_q]   = 1'b0;
      written[pointer_q] = 1'b1;
    end
    if (step_q) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (!written[entry] && valid_d[entry]) begin
          if (age_d[entry]) begin
            valid_d[entry] = 1'b0;
            expire_count   = expire_count + 1'b1;
          end else begin
            age_d[entry] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      tag_q     <= '0;
      age_q     <= '0;
      pointer_q <= '0;
      expired_q <= '0;
    end else begin
      valid_q   <= valid_d;
      tag_q     <= tag_d;
      age_q     <= age_d;
      expired_q <= expire_count;
      if (commit) begin
        pointer_q <= (pointer_q == index_t'(Entries - 1)) ? '0 : pointer_q + 1'b1;
      end
    end
  end

  // DESIGN ENTRIES AT A HIT
  entry_vec_t design_match;
  logic       verdict_pair;  // both receivers ask for one tag, neither granted before
  logic       one_tag_held;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      design_match[entry] = entry_valid_i[entry] && entry_tag_i[entry] == stage_tag_q;
    end
  end

  assign verdict_pair = request == '1 && check_req_i[0].tag == check_req_i[1].tag;

  always_comb begin
    one_tag_held = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned other = entry + 1; other < Entries; other++) begin
        if (valid_q[entry] && valid_q[other] && tag_q[entry] == tag_q[other]) begin
          one_tag_held = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  // PREVIOUS CYCLE
  // The immediate forms below compare with these copies of the cycle before.
  logic                     past_valid_q;
  logic                     past_twin_q;  // a twin verdict
  logic                     past_verdict_q;
  tag_t                     past_tag_q;
  logic                     past_held_q;
  entry_vec_t               past_match_q;
  entry_vec_t               past_entry_valid_q;
  entry_vec_t               past_entry_age_q;
  tag_t       [Entries-1:0] past_entry_tag_q;
  logic                     past_step_q;
  logic                     past_pair_q;
  logic                     past_pair_net_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q       <= 1'b0;
      past_twin_q        <= 1'b0;
      past_verdict_q     <= 1'b0;
      past_tag_q         <= '0;
      past_held_q        <= 1'b0;
      past_match_q       <= '0;
      past_entry_valid_q <= '0;
      past_entry_age_q   <= '0;
      past_entry_tag_q   <= '0;
      past_step_q        <= 1'b0;
      past_pair_q        <= 1'b0;
      past_pair_net_q    <= 1'b0;
    end else begin
      past_valid_q       <= 1'b1;
      past_twin_q        <= stage_valid_q && verdict_twin;
      past_verdict_q     <= stage_valid_q;
      past_tag_q         <= stage_tag_q;
      past_held_q        <= held;
      past_match_q       <= design_match;
      past_entry_valid_q <= entry_valid_i;
      past_entry_age_q   <= entry_age_i;
      past_entry_tag_q   <= entry_tag_i;
      past_step_q        <= step_q;
      past_pair_q        <= verdict_pair && granted;
      past_pair_net_q    <= !granted_net;
    end
  end

  logic hit_others_kept;

  always_comb begin
    hit_others_kept = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (!past_match_q[entry]) begin
        if (entry_valid_i[entry] != (past_entry_valid_q[entry]
                                     && !(past_step_q && past_entry_age_q[entry]))) begin
          hit_others_kept = 1'b0;
        end
        if (entry_valid_i[entry] && (entry_tag_i[entry] != past_entry_tag_q[entry] ||
            entry_age_i[entry] != (past_entry_age_q[entry] || past_step_q))) begin
          hit_others_kept = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // one verdict per check
      one_grant : assert ((check_gnt_i & (check_gnt_i - 1'b1)) == '0);
      grant_only_asked : assert ((check_gnt_i & ~request) == '0);
      grant_when_asked : assert (request == '0 || granted);
      grant_order : assert (request != '1 || !served_q || granted_net != last_net_q);

      // no second commit while the entry lives
      no_second_commit : assert (!(stage_valid_q && !verdict_twin) || !held);
      no_twin_without_entry : assert (!(stage_valid_q && verdict_twin) || held);
      one_entry_per_tag : assert (one_tag_held);

      // a hit frees exactly its entry
      hit_one_entry :
      assert (!(stage_valid_q && verdict_twin)
          || (design_match != '0 && (design_match & (design_match - 1'b1)) == '0));
      hit_frees_match : assert (!past_twin_q || (entry_valid_i & past_match_q) == '0);
      hit_keeps_others : assert (!past_twin_q || hit_others_kept);

      // twins meeting
      twins_in_order : assert (!past_pair_q || check_gnt_i[past_pair_net_q]);
      twins_one_commit :
      assert (!(stage_valid_q && past_verdict_q && past_tag_q == stage_tag_q)
                                 || past_twin_q != verdict_twin);
      twins_first_commits :
      assert (!(stage_valid_q && past_verdict_q && past_tag_q == stage_tag_q
                                      && !past_held_q) || (!past_twin_q && verdict_twin));

      // verdicts, aging and events as specified
      verdict_as_specified : assert (!stage_valid_q || verdict_twin == held);
      twin_event : assert (twin_i == (stage_valid_q && held));
      evicted_event : assert (evicted_i == evict);
      expired_event : assert (expired_i == expired_q);
      no_parity_error : assert (!parity_err_i);
      no_replica_error : assert (tmr_err_i == '0);

      // shadow invariants
      period_in_range : assert (period_q >= period_t'(1) && period_q <= period_t'(Cfg.AgeMax));
      ticks_in_period : assert (ticks_q <= period_q && step_q == (ticks_q == period_q));
    end
  end

  for (genvar net = 0; net < NumNets; net++) begin : gen_verdict_check
    always_comb begin
      if (rst_ni) begin
        one_verdict : assert (check_rsp_i[net].valid == (stage_valid_q && stage_net_q == net));
      end
    end
  end

  // ENTRIES AS THE SHADOW
  // Lemmas for the induction. The deliberate bug runs leave them out with DN_FILTER_NO_LEMMAS, so
  // that a bug has to show at the properties.
`ifndef DN_FILTER_NO_LEMMAS
  always_comb begin
    if (rst_ni) begin
      pointer_as_shadow : assert (pointer_i == pointer_q);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_check
    always_comb begin
      if (rst_ni) begin
        entry_as_shadow :
        assert (entry_valid_i[entry] == valid_q[entry]
            && (!valid_q[entry] || (entry_tag_i[entry] == tag_q[entry]
                                    && entry_age_i[entry] == age_q[entry])));
      end
    end
  end
`endif
`else
  // verilog_format: off
  // one verdict per check
  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(check_gnt_i))
  else $error("more than one check granted");

  for (genvar net = 0; net < NumNets; net++) begin : gen_verdict_sva
    grant_only_asked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) check_gnt_i[net] |-> request[net])
    else $error("network %0d granted without a request", net);

    one_verdict_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_gnt_i[net] |=> check_rsp_i[net].valid)
    else $error("network %0d granted but not answered in the next cycle", net);

    no_verdict_without_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check_gnt_i[net] |=> !check_rsp_i[net].valid)
    else $error("network %0d answered without a grant in the cycle before", net);

    // twins meeting
    twins_in_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
        verdict_pair && check_gnt_i[net]
        |=> check_gnt_i[1-net] ##1 check_rsp_i[1-net].valid && verdict_twin != $past(verdict_twin))
    else $error("twins asked in one cycle not judged in order as one commit and one drop");
  end

  grant_when_asked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) |request |-> granted)
  else $error("a check waits while the filter is idle");

  grant_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      request == '1 && served_q |-> granted_net != last_net_q)
  else $error("both asked and the network served last went first");

  // no second commit while the entry lives
  no_second_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q && !verdict_twin |-> !held)
  else $error("tag %h committed while its entry lives", stage_tag_q);

  no_twin_without_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q && verdict_twin |-> held)
  else $error("tag %h dropped although no entry holds it", stage_tag_q);

  one_entry_per_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) one_tag_held)
  else $error("a tag held by two entries");

  // a hit frees exactly its entry
  hit_one_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q && verdict_twin |-> $onehot(design_match))
  else $error("twin verdict on tag %h matches %0d entries", stage_tag_q, $countones(design_match));

  hit_frees_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q && verdict_twin |=> (entry_valid_i & $past(design_match)) == '0)
  else $error("the entry matched by a twin is still valid");

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_sva
    hit_keeps_others_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
        stage_valid_q && verdict_twin && !design_match[entry]
        |=> entry_valid_i[entry] == $past(entry_valid_i[entry] && !(step_q && entry_age_i[entry]))
            && (!entry_valid_i[entry]
                || (entry_tag_i[entry] == $past(entry_tag_i[entry])
                    && entry_age_i[entry] == $past(entry_age_i[entry] || step_q))))
    else $error("entry %0d changed by a hit on another entry", entry);

    entry_as_shadow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
        entry_valid_i[entry] == valid_q[entry]
        && (!valid_q[entry] || (entry_tag_i[entry] == tag_q[entry]
                                && entry_age_i[entry] == age_q[entry])))
    else $error("entry %0d differs from the shadow", entry);
  end

  // twins meeting in adjacent verdicts
  twins_one_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q ##1 stage_valid_q && stage_tag_q == $past(stage_tag_q)
      |-> verdict_twin != $past(verdict_twin))
  else $error("adjacent checks of tag %h not one commit and one drop", stage_tag_q);

  twins_first_commits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q && !held ##1 stage_valid_q && stage_tag_q == $past(stage_tag_q)
      |-> !$past(verdict_twin) && verdict_twin)
  else $error("the second of adjacent first copies of tag %h was not dropped", stage_tag_q);

  // verdicts, aging and events as specified
  verdict_as_specified_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      stage_valid_q |-> verdict_twin == held)
  else $error("verdict on tag %h is %s, the shadow %s it", stage_tag_q,
              verdict_twin ? "twin" : "commit", held ? "holds" : "does not hold");

  twin_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      twin_i == (stage_valid_q && held))
  else $error("twin event differs from the shadow");

  evicted_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) evicted_i == evict)
  else $error("eviction event differs from the shadow");

  expired_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down)
      step_q |=> expired_i == $past(expire_count))
  else $error("expired count %0d, the shadow's step freed %0d", expired_i, $past(expire_count));

  no_expiry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) !step_q |=> expired_i == '0)
  else $error("expired count %0d without an aging step", expired_i);

  pointer_as_shadow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) pointer_i == pointer_q)
  else $error("insertion pointer %0d, the shadow's %0d", pointer_i, pointer_q);

  no_parity_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) !parity_err_i)
  else $error("parity failure without an upset");

  no_replica_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stand_down) tmr_err_i == '0)
  else $error("replica disagreement without an upset");
  // verilog_format: on
`endif

endmodule

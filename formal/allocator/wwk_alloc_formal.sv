// Allocator at four ports with its environment, its proof properties and their concurrent twins.
module wwk_alloc_formal #(
    parameter  int unsigned N         = 4,
    parameter  int unsigned HoldLimit = 4,  // cycles an output stays owned or closing in the fair runs
    parameter  int unsigned FallLimit = 3,  // link falls counted into one wait
    parameter  bit          Tmr       = 1'b0,
    localparam int unsigned W         = $clog2(N)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // REQUESTS
    input  logic [  N-1:0] load_i,
    input  logic [N*N-1:0] mask_i,
    input  logic [  N-1:0] high_prio_i,
    input  logic [  N-1:0] arm_i,
    input  logic [  N-1:0] withdraw_i,
    // RESPONSES
    output logic [  N-1:0] grant_o,
    output logic [N*W-1:0] grant_port_o,
    output logic [  N-1:0] invalid_o,
    output logic [  N-1:0] retry_o,
    // PORT STATE
    input  logic [  N-1:0] port_enable_i,
    input  logic [  N-1:0] link_up_i,
    // OWNERSHIP
    input  logic [  N-1:0] out_release_i,
    input  logic [  N-1:0] out_close_i,
    output logic [  N-1:0] out_owned_o,
    output logic [  N-1:0] out_closing_o,
    output logic [N*W-1:0] out_owner_o,
    output logic [    1:0] tmr_err_o
`ifdef ALLOC_ABSTRACT
    ,
    // FREE RESPONSES
    input  logic [N*3-1:0] rsp_any,
    input  logic [  N-1:0] owned_any,
    input  logic [  N-1:0] closing_any,
    input  logic [N*W-1:0] owner_any,
    input  logic [    1:0] tmr_err_any
`endif
);

  localparam wwk_pkg::cfg_t Cfg = '{
      NumPorts: N,
      InBufDepth: wwk_pkg::DefaultCfg.InBufDepth,
      OutBufDepth: wwk_pkg::DefaultCfg.OutBufDepth,
      TmrEnable: Tmr,
      TimecodeEnable: 1'b0,
      AgingLimit: wwk_pkg::DefaultCfg.AgingLimit,
      TableWaitLimit: wwk_pkg::DefaultCfg.TableWaitLimit,
      PrescaleReset: wwk_pkg::DefaultCfg.PrescaleReset,
      TimeoutLimitReset: wwk_pkg::DefaultCfg.TimeoutLimitReset,
      ScrubPeriodReset: wwk_pkg::DefaultCfg.ScrubPeriodReset
  };

  // WAIT LIMITS
  // Intake, the hold met on entry, one hold, select and grant stage for every request served
  // ahead, then its own select and grant stage. Promotion can land two selections late, so two
  // more younger high-priority requests go ahead of a low one. A link fall costs up to two
  // selections because a port is chosen on its link state of the cycle before.
  localparam int unsigned Settle = N + 1;  // wait cycles by which a request has joined the list
  localparam int unsigned AheadHigh = N - 1;
  localparam int unsigned YoungerLimit = Cfg.AgingLimit + 2;
  localparam int unsigned Ahead = AheadHigh + YoungerLimit;
  localparam int unsigned FirstGap = Settle + (HoldLimit + 1) + 2;
  localparam int unsigned NextGap = HoldLimit + 2;
  localparam int unsigned GrantBoundHigh = FirstGap + AheadHigh * NextGap;
  localparam int unsigned GrantBound = FirstGap + Ahead * NextGap;
  localparam int unsigned FallCost = 2;
  localparam int unsigned WaitW = $clog2(GrantBound + FallCost * FallLimit + 2);
  localparam int unsigned HoldW = $clog2(HoldLimit + 1);
  localparam int unsigned FallW = $clog2(FallLimit + 2);
  localparam int unsigned CountW = $clog2(Ahead + 2);
  localparam int unsigned LoadToGrant = 4;  // intake, select stage, grant stage, response

  // The proofs that do not bound the wait only compare it with Settle, so there it stops at
  // Settle to keep their state small.
`ifdef FORMAL
`ifndef ALLOC_FAIR
  localparam logic [WaitW-1:0] WaitCap = WaitW'(Settle);
`else
  localparam logic [WaitW-1:0] WaitCap = '1;
`endif
`else
  localparam logic [WaitW-1:0] WaitCap = '1;
`endif

  typedef struct packed {
    logic         load;
    logic [N-1:0] mask;
    logic         high_prio;
    logic         arm;
    logic         withdraw;
  } req_t;

  typedef struct packed {
    logic grant;
    logic invalid;
    logic retry;
  } rsp_t;

  req_t [N-1:0] req;
  rsp_t [N-1:0] rsp;
  logic [N-1:0][W-1:0] owner;
  logic [N-1:0][N-1:0] mask;
  logic [N-1:0][W-1:0] port;  // output each input owns
  logic parity_err;

  for (genvar i = 0; i < N; i++) begin : gen_flat
    assign mask[i] = mask_i[i*N+:N];
    assign req[i] = '{
            load: load_i[i],
            mask: mask[i],
            high_prio: high_prio_i[i],
            arm: arm_i[i],
            withdraw: withdraw_i[i]
        };
    assign grant_o[i] = rsp[i].grant;
    assign grant_port_o[i*W+:W] = port[i];
    assign invalid_o[i] = rsp[i].invalid;
    assign retry_o[i] = rsp[i].retry;
    assign out_owner_o[i*W+:W] = owner[i];
  end

`ifdef ALLOC_ABSTRACT
  // The grant bound is composed from the proved properties alone, so the allocator is replaced
  // by free responses that the assumed properties then constrain.
  assign rsp = rsp_any;
  assign out_owned_o = owned_any;
  assign out_closing_o = closing_any;
  assign owner = owner_any;
  assign tmr_err_o = tmr_err_any;
  assign parity_err = 1'b0;
`else
  wwk_allocator #(
      .Cfg(Cfg),
      .alloc_req_t(req_t),
      .alloc_rsp_t(rsp_t)
  ) u_allocator (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req),
      .rsp_o(rsp),
      .port_enable_i(port_enable_i),
      .link_up_i(link_up_i),
      .out_release_i(out_release_i),
      .out_close_i(out_close_i),
      .out_owned_o(out_owned_o),
      .out_closing_o(out_closing_o),
      .out_owner_o(owner),
      .tmr_err_o(tmr_err_o),
      .parity_err_o(parity_err)
  );
`endif

  // DESIGN STATE
  // The only internal signals read here: the slots with their masks, wait list membership, the
  // current priority of each slot with promotion included, the aging count, the wait list
  // entries, the select registers and the link sample. The intake, list, selection, order and
  // aging lemmas need them, and nothing else does.
  logic [N-1:0] slot_valid;
  logic [N-1:0][N-1:0] slot_mask;
  logic [N-1:0] listed;
  logic [N-1:0] high_now;
  logic [3:0] aging_count;
  logic [N-1:0] entry_valid;  // oldest entry at position 0
  logic [N-1:0][W-1:0] entry_input;
  logic select_valid;
  logic [W-1:0] select_input;
  logic [N-1:0] select_candidates;
  logic [N-1:0] link_sampled;

`ifdef ALLOC_ABSTRACT
  assign slot_valid = '0;
  assign slot_mask = '0;
  assign listed = '0;
  assign high_now = '0;
  assign aging_count = '0;
  assign entry_valid = '0;
  assign entry_input = '0;
  assign select_valid = 1'b0;
  assign select_input = '0;
  assign select_candidates = '0;
  assign link_sampled = '0;
`else
  assign slot_valid = u_allocator.slot_valid_q;
  assign slot_mask = u_allocator.slot_mask_q;
  assign listed = u_allocator.slot_listed;
  assign high_now = u_allocator.slot_high_q & slot_valid;
  assign aging_count = 4'(u_allocator.aging_count_q);
  assign entry_valid = u_allocator.entry_valid;
  assign entry_input = u_allocator.entry_input;
  assign select_valid = u_allocator.select_valid;
  assign select_input = u_allocator.select_input;
  assign select_candidates = u_allocator.select_candidates;
  assign link_sampled = u_allocator.link_up_q;
`endif

  logic [N-1:0] in_list;  // inputs with an entry in the wait list

  always_comb begin
    in_list = '0;
    for (int p = 0; p < N; p++) begin
      if (entry_valid[p]) in_list[entry_input[p]] = 1'b1;
    end
  end

  // INTERFACE SHADOW
  // The shadow follows only what crosses the ports: loads, withdrawals, responses, closes and
  // releases. Every property compares the allocator against it.
  logic [N-1:0] slot_q;  // request loaded, no response or withdrawal yet
  logic [N-1:0] slot_at_grant_q;  // slot_q one cycle back
  logic [N-1:0][N-1:0] mask_q;
  logic [N-1:0] busy_q;  // output granted and not yet released
  logic [N-1:0] closing_q;
  logic [N-1:0][W-1:0] holder_q;
  logic [N-1:0][HoldW-1:0] hold_q;
  logic [N-1:0] up_q;
  logic [N-1:0] enable_q;
  logic [N-1:0] arm_q;
  logic [N-1:0] prio_q;  // priority of each slot as loaded
  logic [N-1:0] withdraw_q;
  logic [N-1:0][2:0] age_q;  // cycles since the load up to LoadToGrant, 0 once answered

  logic [N-1:0] answered;
  logic [N-1:0] granted_port;
  logic [N-1:0][W-1:0] grantee;
  logic [N-1:0] busy_now;
  logic [N-1:0][W-1:0] holder_now;
  logic [N-1:0] owns;
  logic [N-1:0] owns_after;  // owns an output that is not released or closed in this cycle
  logic [N-1:0][N-1:0] owned_by;
  logic [N-1:0] port_fall;

  // A grant shows in the same cycle as ownership of one output by the granted input, so that
  // output is the port granted.
  always_comb begin
    answered = grant_o | invalid_o | retry_o;
    port = '0;
    owned_by = '0;
    granted_port = '0;
    grantee = '0;
    for (int p = 0; p < N; p++) begin
      for (int i = 0; i < N; i++) begin
        if (out_owned_o[p] && owner[p] == W'(i)) begin
          owned_by[i][p] = 1'b1;
          port[i] = W'(p);
          if (grant_o[i]) begin
            granted_port[p] = 1'b1;
            grantee[p] = W'(i);
          end
        end
      end
    end
    busy_now = busy_q | granted_port;
    for (int p = 0; p < N; p++) begin
      holder_now[p] = granted_port[p] ? grantee[p] : holder_q[p];
    end
    owns = '0;
    owns_after = '0;
    for (int p = 0; p < N; p++) begin
      for (int i = 0; i < N; i++) begin
        if (busy_q[p] && !closing_q[p] && holder_q[p] == W'(i)) begin
          owns[i] = 1'b1;
          if (!out_release_i[p] && !out_close_i[p]) owns_after[i] = 1'b1;
        end
      end
    end
    port_fall = up_q & ~link_up_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      slot_at_grant_q <= '0;
      mask_q <= '0;
      busy_q <= '0;
      closing_q <= '0;
      holder_q <= '0;
      hold_q <= '0;
      up_q <= '0;
      enable_q <= '0;
      arm_q <= '0;
      prio_q <= '0;
      withdraw_q <= '0;
      age_q <= '0;
    end else begin
      slot_at_grant_q <= slot_q;
      slot_q <= (slot_q & ~withdraw_i & ~answered) | load_i;
      for (int i = 0; i < N; i++) begin
        if (load_i[i]) begin
          mask_q[i] <= mask[i];
          prio_q[i] <= high_prio_i[i];
          age_q[i] <= 3'd1;
        end else if (answered[i]) begin
          age_q[i] <= '0;
        end else if (age_q[i] != '0 && age_q[i] < 3'(LoadToGrant)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
      for (int p = 0; p < N; p++) begin
        if (out_release_i[p]) begin
          busy_q[p] <= 1'b0;
          closing_q[p] <= 1'b0;
          hold_q[p] <= '0;
        end else begin
          busy_q[p] <= busy_now[p];
          if (out_close_i[p]) closing_q[p] <= 1'b1;
          if (busy_now[p] && hold_q[p] < HoldW'(HoldLimit)) hold_q[p] <= hold_q[p] + 1'b1;
        end
        holder_q[p] <= holder_now[p];
      end
      up_q <= link_up_i;
      enable_q <= port_enable_i;
      arm_q <= arm_i;
      withdraw_q <= withdraw_i;
    end
  end

  // HISTORY
  // Ports held and granted, and link falls, over the last two cycles. A port granted now was
  // selected two cycles back, and a selection rests on the link state of the cycle before it.
  logic [N-1:0] busy_d1_q, busy_d2_q, granted_d1_q, fall_d1_q, fall_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_d1_q <= '0;
      busy_d2_q <= '0;
      granted_d1_q <= '0;
      fall_d1_q <= '0;
      fall_d2_q <= '0;
    end else begin
      busy_d1_q <= busy_now;
      busy_d2_q <= busy_d1_q;
      granted_d1_q <= granted_port;
      fall_d1_q <= port_fall;
      fall_d2_q <= fall_d1_q;
    end
  end

  // WAIT OF EACH REQUEST
  // A wait starts in the first cycle a loaded slot is armed and ends with its response or
  // withdrawal. live_q keeps the ports of its mask that stayed up and enabled all along. The
  // proof tracks one input, a free constant, to keep the state small; the simulator tracks all.
`ifdef FORMAL
  localparam int unsigned Tracked = 1;
  logic [W-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_q;
`else
  localparam int unsigned Tracked = N;
`endif

  logic [Tracked-1:0][W-1:0] tracked;
  logic [Tracked-1:0] waiting;
  logic [Tracked-1:0] ended;  // answered or withdrawn in this cycle
  logic [Tracked-1:0] running;  // a cycle of the wait that does not end it
  logic [Tracked-1:0][WaitW-1:0] wait_q;
  logic [Tracked-1:0][N-1:0] live_q;
  logic [Tracked-1:0][N-1:0] live_now;
  logic [Tracked-1:0][FallW-1:0] falls_q;
  logic [Tracked-1:0][FallW-1:0] falls_now;
  logic [Tracked-1:0][WaitW-1:0] limit;  // bound of the wait, link falls included
  logic hold_ok;  // every output released within HoldLimit cycles
  logic [Tracked-1:0] fair;

  always_comb begin
    hold_ok = 1'b1;
    for (int p = 0; p < N; p++) begin
      if (busy_now[p] && hold_q[p] >= HoldW'(HoldLimit - 1) && !out_release_i[p]) hold_ok = 1'b0;
    end
    for (int k = 0; k < Tracked; k++) begin
`ifdef FORMAL
      tracked[k] = watch_q;
`else
      tracked[k] = W'(k);
`endif
      waiting[k] = slot_q[tracked[k]] && arm_i[tracked[k]];
      ended[k] = answered[tracked[k]] || withdraw_i[tracked[k]];
      running[k] = waiting[k] && !ended[k];
      live_now[k] = ((wait_q[k] == '0) ? mask_q[tracked[k]] : live_q[k]) & port_enable_i & link_up_i;
      falls_now[k] = falls_q[k];
      for (int p = 0; p < N; p++) falls_now[k] = falls_now[k] + FallW'(port_fall[p]);
      fair[k] = hold_ok && (live_now[k] != '0) && (falls_now[k] <= FallW'(FallLimit));
      limit[k] = WaitW'(prio_q[tracked[k]] ? GrantBoundHigh : GrantBound)
          + WaitW'(FallCost) * WaitW'(falls_now[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      live_q <= '0;
      falls_q <= '0;
    end else begin
      for (int k = 0; k < Tracked; k++) begin
        if (running[k]) begin
          if (wait_q[k] != WaitCap) wait_q[k] <= wait_q[k] + 1'b1;
          live_q[k] <= live_now[k];
          falls_q[k] <= (falls_now[k] > FallW'(FallLimit)) ? FallW'(FallLimit + 1) : falls_now[k];
        end else begin
          wait_q[k] <= '0;
          live_q[k] <= '0;
          falls_q[k] <= '0;
        end
      end
    end
  end

  // ORDER SEEN BY EACH REQUEST
  // Once a request has waited Settle cycles, a grant to another input, selected while a live
  // port of the request was free, is a pass. The inputs holding a request by then are the older
  // ones. A withdrawn request stays older for one more cycle because its grant can still follow.
  logic [Tracked-1:0][N-1:0] open_q;  // live and free ports, one cycle back
  logic [Tracked-1:0] settled_q;
  logic [Tracked-1:0] eligible_q;  // a live port was free at the selection two cycles back
  logic [Tracked-1:0] eligible_d;  // a live port was free at the selection one cycle back
  logic [Tracked-1:0][N-1:0] older_q;
  logic [Tracked-1:0][N-1:0] others;  // grants to other inputs
  logic [Tracked-1:0] passed;
  logic [Tracked-1:0] passed_by_younger;
  logic [Tracked-1:0] younger_allowed;  // high-priority request passing a low one
  logic [Tracked-1:0] high_d1_q, high_d2_q;  // priority inside the allocator, promotion included

  always_comb begin
    for (int k = 0; k < Tracked; k++) begin
      others[k] = grant_o & ~(N'(1) << tracked[k]);
      passed[k] = eligible_q[k] && waiting[k] && others[k] != '0;
      passed_by_younger[k] = passed[k] && (others[k] & older_q[k]) == '0;
      younger_allowed[k] = (others[k] & prio_q) != '0 && !prio_q[tracked[k]];
      eligible_d[k] = settled_q[k] && (open_q[k] & ~granted_port) != '0 && running[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      settled_q <= '0;
      eligible_q <= '0;
      older_q <= '0;
      high_d1_q <= '0;
      high_d2_q <= '0;
    end else begin
      for (int k = 0; k < Tracked; k++) begin
        open_q[k] <= live_now[k] & ~busy_now;
        settled_q[k] <= running[k] && wait_q[k] >= WaitW'(Settle);
        eligible_q[k] <= eligible_d[k];
        if (!running[k]) older_q[k] <= '0;
        else if (wait_q[k] < WaitW'(Settle - 1))
          older_q[k] <= (older_q[k] | slot_q | load_i) & ~(N'(1) << tracked[k]);
        else older_q[k] <= older_q[k] & ~answered & ~withdraw_q;
        high_d1_q[k] <= high_now[tracked[k]];
        high_d2_q[k] <= high_d1_q[k];
      end
    end
  end

  // AGING SEEN BY EACH REQUEST
  // Grants to requests loaded with high priority, counted from Settle on, and the passes by
  // younger requests.
  logic [Tracked-1:0][3:0] high_seen_q, high_seen_d1_q, high_seen_d2_q;
  logic [Tracked-1:0][3:0] younger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_seen_q <= '0;
      high_seen_d1_q <= '0;
      high_seen_d2_q <= '0;
      younger_q <= '0;
    end else begin
      for (int k = 0; k < Tracked; k++) begin
        if (!running[k]) begin
          high_seen_q[k] <= '0;
          high_seen_d1_q[k] <= '0;
          high_seen_d2_q[k] <= '0;
          younger_q[k] <= '0;
        end else begin
          if (settled_q[k] && (grant_o & prio_q) != '0 && high_seen_q[k] != '1)
            high_seen_q[k] <= high_seen_q[k] + 1'b1;
          high_seen_d1_q[k] <= high_seen_q[k];
          high_seen_d2_q[k] <= high_seen_d1_q[k];
          if (passed_by_younger[k] && younger_q[k] != '1) younger_q[k] <= younger_q[k] + 1'b1;
        end
      end
    end
  end

  // GAPS OF EACH WAIT
  // A wait is cut into gaps at every pass, and at every grant to an older request once the
  // older set is fixed. The grant bound is the first gap, one more gap per cut and the cycles
  // excused by link falls. A cycle is excused when a link fell in one of the two cycles before
  // it, inside the wait.
  logic [Tracked-1:0] cut;
  logic [Tracked-1:0] excused;
  logic [Tracked-1:0][WaitW-1:0] since_q;  // cycles since the last cut, or since the start
  logic [Tracked-1:0][CountW-1:0] cuts_q;
  logic [Tracked-1:0][WaitW-1:0] excused_gap_q, excused_gap_now;
  logic [Tracked-1:0][WaitW-1:0] excused_all_q, excused_all_now;
  logic [Tracked-1:0] gap_ok;
  logic [Tracked-1:0] deadline_ok;

  always_comb begin
    for (int k = 0; k < Tracked; k++) begin
      cut[k] = running[k] && (passed[k]
          || (wait_q[k] >= WaitW'(Settle - 1) && (others[k] & older_q[k]) != '0));
      excused[k] = (wait_q[k] >= WaitW'(1) && fall_d1_q != '0)
          || (wait_q[k] >= WaitW'(2) && fall_d2_q != '0);
      excused_gap_now[k] = excused_gap_q[k] + WaitW'(excused[k]);
      excused_all_now[k] = excused_all_q[k] + WaitW'(excused[k]);
      gap_ok[k] = wait_q[k] < WaitW'(FirstGap) + excused_all_now[k]
          || since_q[k] < WaitW'(NextGap) + excused_gap_now[k];
      // wait - since + NextGap + excused_gap <= FirstGap + cuts * NextGap + excused_all
      deadline_ok[k] = 32'(wait_q[k]) + 32'(NextGap) + 32'(excused_gap_now[k])
          <= 32'(since_q[k]) + 32'(FirstGap) + 32'(cuts_q[k]) * 32'(NextGap)
          + 32'(excused_all_now[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      cuts_q <= '0;
      excused_gap_q <= '0;
      excused_all_q <= '0;
    end else begin
      for (int k = 0; k < Tracked; k++) begin
        if (!running[k]) begin
          since_q[k] <= '0;
          cuts_q[k] <= '0;
          excused_gap_q[k] <= '0;
          excused_all_q[k] <= '0;
        end else begin
          since_q[k] <= cut[k] ? '0 : (since_q[k] != '1 ? since_q[k] + 1'b1 : since_q[k]);
          if (cut[k] && cuts_q[k] != '1) cuts_q[k] <= cuts_q[k] + 1'b1;
          excused_gap_q[k] <= cut[k] ? '0 : excused_gap_now[k];
          if (excused_all_now[k] != '1) excused_all_q[k] <= excused_all_now[k];
        end
      end
    end
  end

`ifdef FORMAL
  // RESET
  // One reset at the start, then none.
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // ENVIRONMENT
  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < N; i++) begin
        if (load_i[i]) assume ((!slot_q[i] || answered[i]) && !withdraw_i[i] && mask[i] != '0);
        if (withdraw_i[i]) assume (slot_q[i]);
        if (arm_i[i]) assume (!owns_after[i]);
        if (slot_q[i] && arm_q[i] && !answered[i] && !withdraw_i[i]) assume (arm_i[i]);
      end
      for (int p = 0; p < N; p++) begin
        if (out_release_i[p]) assume (busy_now[p] && !out_close_i[p]);
        if (out_close_i[p]) assume (busy_now[p] && !closing_q[p]);
      end
    end
  end

  // Each group of properties is asserted in its own task and assumed by the later ones, which
  // keeps the state those proofs search small. A task sets the group's macro to assert or
  // assume, and leaves out the groups it does not need.
`ifndef ALLOC_OWNERSHIP
`define ALLOC_OWNERSHIP assert
`endif

  // OWNERSHIP
  always_comb begin
    if (rst_ni) begin
      one_grant : `ALLOC_OWNERSHIP ((grant_o & (grant_o - 1'b1)) == '0);
      grant_shown : `ALLOC_OWNERSHIP (grant_o == '0 || granted_port != '0);
      grant_selected_free : `ALLOC_OWNERSHIP ((granted_port & (busy_d2_q | granted_d1_q)) == '0);
      no_replica_error : `ALLOC_OWNERSHIP (tmr_err_o == '0);
      no_parity_error : `ALLOC_OWNERSHIP (!parity_err);
    end
  end

  for (genvar p = 0; p < N; p++) begin : gen_output_check
    always_comb begin
      if (rst_ni) begin
        grant_free_output : `ALLOC_OWNERSHIP (!(granted_port[p] && busy_q[p]));
        owned_flag : `ALLOC_OWNERSHIP (out_owned_o[p] == (busy_now[p] && !closing_q[p]));
        closing_flag : `ALLOC_OWNERSHIP (out_closing_o[p] == closing_q[p]);
        owner_index : `ALLOC_OWNERSHIP (!out_owned_o[p] || owner[p] == holder_now[p]);
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_input_check
    always_comb begin
      if (rst_ni) begin
        grant_free_input : `ALLOC_OWNERSHIP (!(grant_o[i] && owns[i]));
        one_output : `ALLOC_OWNERSHIP ((owned_by[i] & (owned_by[i] - 1'b1)) == '0);
        grant_loaded : `ALLOC_OWNERSHIP (!grant_o[i]
            || (slot_at_grant_q[i] && age_q[i] >= 3'(LoadToGrant)));
        grant_in_mask : `ALLOC_OWNERSHIP (!grant_o[i] || mask_q[i][port[i]]);
        grant_port_up : `ALLOC_OWNERSHIP (!grant_o[i] || up_q[port[i]]);
        invalid_when_emptied : `ALLOC_OWNERSHIP (!invalid_o[i] || (slot_at_grant_q[i] && (mask_q[i] & enable_q) == '0));
        no_retry : `ALLOC_OWNERSHIP (!retry_o[i]);
      end
    end
  end

`ifdef ALLOC_ORDER
  // ORDER
  // A younger request passes only a request that was still low inside the allocator at the
  // selection, which is what limits the passes through aging.
  always_comb begin
    if (rst_ni) begin
      younger_passes_low : `ALLOC_ORDER (!passed_by_younger[0] || younger_allowed[0]);
`ifndef ALLOC_ABSTRACT
      younger_passes_unpromoted : `ALLOC_ORDER (!passed_by_younger[0] || !high_d2_q[0]);
`endif
    end
  end
`endif

`ifdef ALLOC_PROGRESS
  // PROGRESS
  always_comb begin
    if (rst_ni) begin
      no_idle_selection : `ALLOC_PROGRESS (!eligible_q[0] || grant_o != '0 || (fall_d1_q | fall_d2_q) != '0);
    end
  end
`endif

`ifdef ALLOC_INTAKE
  // INTAKE
  always_comb begin
    if (rst_ni) begin
      listed_in_time : `ALLOC_INTAKE (!(running[0] && wait_q[0] >= WaitW'(N)) || listed[watch_q]);
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_slot_check
    always_comb begin
      if (rst_ni) begin
        mask_kept : `ALLOC_INTAKE (!slot_valid[i] || slot_mask[i] == mask_q[i]);
      end
    end
  end
`endif

`ifdef ALLOC_LIST
  // WAIT LIST
  // The list against the slots and the shadow. A request loaded low turns high only by a
  // promotion, which takes every listed request, so every entry ahead of a promoted one is high.
  // Every entry ahead of the tracked request joined the list while the tracked request was still
  // collecting its older set.
  always_comb begin
    if (rst_ni) begin
      selected_listed : `ALLOC_LIST (!select_valid || listed[select_input]);
      link_as_shadow : `ALLOC_LIST (link_sampled == up_q);
      live_up : `ALLOC_LIST ((live_q[0] & ~up_q) == '0);
      live_in_mask : `ALLOC_LIST ((live_q[0] & ~mask_q[watch_q]) == '0);
      closing_held : `ALLOC_LIST ((closing_q & ~busy_q) == '0);
      withdrawn_gone : `ALLOC_LIST ((withdraw_q & slot_q) == '0);
    end
  end

  for (genvar a = 0; a < N; a++) begin : gen_list_check
    always_comb begin
      if (rst_ni) begin
        listed_in_list : `ALLOC_LIST (!listed[a] || in_list[a]);
        entry_left : `ALLOC_LIST (!entry_valid[a] || listed[entry_input[a]] || !slot_valid[entry_input[a]]);
        slot_as_shadow : `ALLOC_LIST (slot_valid[a] == (slot_q[a] && !answered[a]));
        high_kept : `ALLOC_LIST (!(slot_valid[a] && prio_q[a]) || high_now[a]);
        low_until_listed : `ALLOC_LIST (!slot_valid[a] || listed[a] || high_now[a] == prio_q[a]);
      end
    end

    for (genvar b = a + 1; b < N; b++) begin : gen_pair_check
      always_comb begin
        if (rst_ni) begin
          list_packed : `ALLOC_LIST (!entry_valid[b] || entry_valid[a]);
          list_unique : `ALLOC_LIST (!(entry_valid[a] && entry_valid[b] && entry_input[a] == entry_input[b]));
          promoted_behind : `ALLOC_LIST (!(entry_valid[a] && entry_valid[b] && listed[entry_input[a]]
              && listed[entry_input[b]] && high_now[entry_input[b]] && !prio_q[entry_input[b]])
              || high_now[entry_input[a]]);
          ahead_is_older : `ALLOC_LIST (!(running[0] && entry_valid[a] && entry_valid[b]
              && entry_input[b] == watch_q && listed[watch_q] && listed[entry_input[a]])
              || older_q[0][entry_input[a]]);
        end
      end
    end
  end
`endif

`ifdef ALLOC_SELECT
  // SELECTION
  // The select registers hold the selection of the cycle before, which the order and progress
  // properties see one cycle later as a grant.
  always_comb begin
    if (rst_ni) begin
      select_order : `ALLOC_SELECT (!(eligible_d[0] && select_valid && select_input != watch_q
          && !older_q[0][select_input]) || (prio_q[select_input] && !prio_q[watch_q] && !high_d1_q[0]));
      select_made : `ALLOC_SELECT (!eligible_d[0] || fall_d1_q != '0
          || (select_valid && (select_candidates & up_q) != '0));
    end
  end
`endif

`ifdef ALLOC_AGING
  // AGING
  // Every younger pass of a request that is still low was a high-priority grant that the aging
  // count took while the request was listed, so the count runs at least as far as the passes.
  // Once promoted, only selections already made can still pass it.
  always_comb begin
    if (rst_ni) begin
`ifndef ALLOC_ABSTRACT
      aging_tally : `ALLOC_AGING (!running[0] || high_now[watch_q]
          || younger_q[0] + 4'(passed_by_younger[0]) <= aging_count);
`endif
      younger_count : `ALLOC_AGING (younger_q[0] <= 4'(YoungerLimit));
    end
  end
`endif

  // GRANT BOUND
  // Owners release within HoldLimit cycles, the request keeps a port of its mask up and
  // enabled, and at most FallLimit links fall during its wait.
`ifdef ALLOC_FAIR
  always_comb begin
    if (rst_ni) begin
      assume (hold_ok);
      if (waiting[0]) assume (fair[0]);
    end
  end
`endif

`ifdef ALLOC_COUNT
  // COUNTS OF EACH WAIT
  // Proved apart and assumed by the later abstract tasks. Left to the gap proof, these relations
  // between the counters took most of its time.
  always_comb begin
    if (rst_ni) begin
      since_in_wait : `ALLOC_COUNT (since_q[0] <= wait_q[0]);
      excused_in_gap : `ALLOC_COUNT (excused_gap_q[0] <= since_q[0]
          && excused_gap_q[0] <= excused_all_q[0]);
      settled_in_time : `ALLOC_COUNT (settled_q[0] == (wait_q[0] > WaitW'(Settle)));
      falls_in_limit : `ALLOC_COUNT (falls_q[0] <= FallW'(FallLimit));
      excused_by_falls : `ALLOC_COUNT (!running[0]
          || 32'(excused_all_now[0]) <= 32'(FallCost) * 32'(falls_now[0]));
    end
  end
`endif

`ifdef ALLOC_GAP
  always_comb begin
    if (rst_ni) begin
      gap_in_time : `ALLOC_GAP (!running[0] || gap_ok[0]);
    end
  end
`endif

`ifdef ALLOC_BUDGET
  // CUTS
  always_comb begin
    if (rst_ni) begin
      cut_budget : `ALLOC_BUDGET (!running[0]
          || 32'(cuts_q[0]) + 32'($countones(older_q[0])) <= 32'(AheadHigh) + 32'(younger_q[0]));
      high_not_passed : `ALLOC_BUDGET (!running[0] || !prio_q[watch_q] || younger_q[0] == '0);
    end
  end
`endif

`ifdef ALLOC_DEADLINE
  // SUM OF THE GAPS
  always_comb begin
    if (rst_ni) begin
      deadline : `ALLOC_DEADLINE (!running[0] || deadline_ok[0]);
    end
  end
`endif

`ifdef ALLOC_BOUND
  always_comb begin
    if (rst_ni) begin
      grant_bound : `ALLOC_BOUND (!(running[0] && wait_q[0] >= limit[0]));
    end
  end
`endif

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (|grant_o);
      cover (|out_closing_o);
      cover (|invalid_o);
      cover (waiting[0] && answered[tracked[0]] && wait_q[0] >= WaitW'(12));
      cover (out_owned_o == '1);
      cover (passed[0] && !passed_by_younger[0]);
      cover (passed_by_younger[0]);
      cover (running[0] && !prio_q[watch_q] && high_now[watch_q]);
    end
  end

`else
  // CONCURRENT TWINS
  // The simulator checks the same properties as temporal assertions. The environment rules
  // become checks on the testbench, and the grant bound is checked only while the run is fair.
  int unsigned sva_errors = 0;
  int unsigned bound_checks = 0;
  logic fair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fair_q <= 1'b1;
    else if (!hold_ok || (waiting & ~fair) != '0) fair_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N; i++) begin
      if (rst_ni && fair_q && grant_o[i] && wait_q[i] != '0) bound_checks <= bound_checks + 1;
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_input_sva
    load_empty_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_i[i] |-> (!slot_q[i] || answered[i]) && !withdraw_i[i] && mask[i] != '0)
    else begin
      sva_errors++;
      $error("load into an occupied slot or with an empty mask");
    end

    withdraw_loaded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw_i[i] |-> slot_q[i])
    else begin
      sva_errors++;
      $error("withdraw without a request");
    end

    arm_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_q[i] && arm_i[i] && !answered[i] && !withdraw_i[i]
        |=> arm_i[i] || answered[i] || withdraw_i[i] || !slot_q[i])
    else begin
      sva_errors++;
      $error("arm dropped before the grant");
    end

    arm_when_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i[i] |-> !owns_after[i])
    else begin
      sva_errors++;
      $error("arm while the input owns an output");
    end

    one_output_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(owned_by[i]) <= 1)
    else begin
      sva_errors++;
      $error("input owns two outputs");
    end

    grant_to_request_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[i] |-> $past(slot_q[i]) && age_q[i] >= 3'(LoadToGrant) && owned_by[i] != '0
        && up_q[port[i]] && mask_q[i][port[i]])
    else begin
      sva_errors++;
      $error("grant without a request for that port");
    end

    invalid_when_emptied_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        invalid_o[i] |-> $past(slot_q[i] && (mask_q[i] & port_enable_i) == '0))
    else begin
      sva_errors++;
      $error("invalid while the mask held an enabled port");
    end

    no_retry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !retry_o[i])
    else begin
      sva_errors++;
      $error("retry without a parity fault");
    end

    grant_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !fair_q)
        waiting[i] && wait_q[i] == '0 |-> ##[0:GrantBound+FallCost*FallLimit] ended[i])
    else begin
      sva_errors++;
      $error("request not granted within the bound");
    end

    gap_in_time_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !fair_q) running[i] |-> gap_ok[i])
    else begin
      sva_errors++;
      $error("no pass or grant within a gap");
    end

    cut_budget_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        running[i] |-> 32'(cuts_q[i]) + 32'($countones(older_q[i])) <= 32'(AheadHigh) + 32'(younger_q[i]))
    else begin
      sva_errors++;
      $error("more cuts of a wait than older requests and younger passes");
    end

    high_not_passed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) running[i] && prio_q[i] |-> younger_q[i] == '0)
    else begin
      sva_errors++;
      $error("high-priority request passed by a younger one");
    end

    excused_by_falls_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !fair_q)
        running[i] |-> 32'(excused_all_now[i]) <= 32'(FallCost) * 32'(falls_now[i]))
    else begin
      sva_errors++;
      $error("more cycles excused than link falls allow");
    end

    since_in_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) since_q[i] <= wait_q[i])
    else begin
      sva_errors++;
      $error("gap longer than the wait");
    end

    excused_in_gap_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !fair_q)
        excused_gap_q[i] <= since_q[i] && excused_gap_q[i] <= excused_all_q[i])
    else begin
      sva_errors++;
      $error("more cycles excused in the gap than it has or than the wait has");
    end

    settled_in_time_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q[i] == (wait_q[i] > WaitW'(Settle)))
    else begin
      sva_errors++;
      $error("settled flag out of step with the wait");
    end

    falls_in_limit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !fair_q) falls_q[i] <= FallW'(FallLimit))
    else begin
      sva_errors++;
      $error("more link falls counted than the fair run allows");
    end

    deadline_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !fair_q) running[i] |-> deadline_ok[i])
    else begin
      sva_errors++;
      $error("wait ran past the sum of its gaps");
    end

    younger_passes_low_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_by_younger[i] |-> younger_allowed[i])
    else begin
      sva_errors++;
      $error("younger request passed a waiting request of equal or higher priority");
    end

    younger_passes_unpromoted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_by_younger[i] |-> !high_d2_q[i])
    else begin
      sva_errors++;
      $error("younger request passed a promoted request");
    end

    listed_in_time_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        running[i] && wait_q[i] >= WaitW'(N) |-> listed[i])
    else begin
      sva_errors++;
      $error("request not in the wait list after its intake time");
    end

    mask_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid[i] |-> slot_mask[i] == mask_q[i])
    else begin
      sva_errors++;
      $error("slot mask differs from the mask loaded");
    end

    listed_in_list_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) listed[i] |-> in_list[i])
    else begin
      sva_errors++;
      $error("listed request without a wait list entry");
    end

    entry_left_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] |-> listed[entry_input[i]] || !slot_valid[entry_input[i]])
    else begin
      sva_errors++;
      $error("wait list entry of a loaded slot that is not listed");
    end

    slot_as_shadow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid[i] == (slot_q[i] && !answered[i]))
    else begin
      sva_errors++;
      $error("slot valid bit differs from the requests seen at the ports");
    end

    high_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid[i] && prio_q[i] |-> high_now[i])
    else begin
      sva_errors++;
      $error("request loaded high is low inside the allocator");
    end

    low_until_listed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_valid[i] && !listed[i] |-> high_now[i] == prio_q[i])
    else begin
      sva_errors++;
      $error("priority changed before the request was listed");
    end

    live_up_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q[i] & ~up_q) == '0)
    else begin
      sva_errors++;
      $error("live port whose link was down in the cycle before");
    end

    live_in_mask_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q[i] & ~mask_q[i]) == '0)
    else begin
      sva_errors++;
      $error("live port outside the mask of the request");
    end

    select_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eligible_d[i] && select_valid && select_input != W'(i) && !older_q[i][select_input]
        |-> prio_q[select_input] && !prio_q[i] && !high_d1_q[i])
    else begin
      sva_errors++;
      $error("younger request selected over a waiting request of equal or higher priority");
    end

    select_made_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eligible_d[i] && fall_d1_q == '0 |-> select_valid && (select_candidates & up_q) != '0)
    else begin
      sva_errors++;
      $error("no selection with a candidate up while a port was free");
    end

    for (genvar a = 0; a < N; a++) begin : gen_ahead_sva
      for (genvar b = a + 1; b < N; b++) begin : gen_behind_sva
        ahead_is_older_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            running[i] && entry_valid[a] && entry_valid[b] && entry_input[b] == W'(i) && listed[i]
            && listed[entry_input[a]] |-> older_q[i][entry_input[a]])
        else begin
          sva_errors++;
          $error("younger request listed ahead of a waiting request");
        end
      end
    end

    no_idle_selection_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eligible_q[i] |-> grant_o != '0 || (fall_d1_q | fall_d2_q) != '0)
    else begin
      sva_errors++;
      $error("no grant after a selection with a free port");
    end

    promoted_in_time_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        passed_by_younger[i] |-> high_seen_d2_q[i] < 4'(Cfg.AgingLimit))
    else begin
      sva_errors++;
      $error("low request passed after the aging limit");
    end

    aging_tally_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        running[i] && !high_now[i] |-> younger_q[i] + 4'(passed_by_younger[i]) <= aging_count)
    else begin
      sva_errors++;
      $error("younger passes of a low request ran ahead of the aging count");
    end

    younger_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) younger_q[i] <= 4'(YoungerLimit))
    else begin
      sva_errors++;
      $error("low request passed by more younger requests than aging allows");
    end
  end

  for (genvar p = 0; p < N; p++) begin : gen_output_sva
    grant_free_output_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        granted_port[p] |-> $past(!out_owned_o[p] && !out_closing_o[p] && link_up_i[p]))
    else begin
      sva_errors++;
      $error("output granted while owned, closing or down");
    end

    grant_selected_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        granted_port[p] |-> !busy_d2_q[p] && !granted_d1_q[p])
    else begin
      sva_errors++;
      $error("output granted that was held or granted at selection");
    end

    owner_only_by_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $rose(out_owned_o[p]) || (out_owned_o[p] && $changed(owner[p])) |-> granted_port[p])
    else begin
      sva_errors++;
      $error("ownership taken without a grant");
    end

    close_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_close_i[p] && out_owned_o[p] && !out_release_i[p] |=> out_closing_o[p] && !out_owned_o[p])
    else begin
      sva_errors++;
      $error("close did not turn the output closing");
    end

    release_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_release_i[p] |=> !out_closing_o[p] && (!out_owned_o[p] || granted_port[p]))
    else begin
      sva_errors++;
      $error("release did not free the output");
    end

    held_until_released_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (out_owned_o[p] || out_closing_o[p]) && !out_release_i[p] |=> out_owned_o[p] || out_closing_o[p])
    else begin
      sva_errors++;
      $error("output freed without a release");
    end

    release_busy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_release_i[p] || out_close_i[p] |-> busy_now[p] && !(out_release_i[p] && out_close_i[p]))
    else begin
      sva_errors++;
      $error("release or close of an output that is not held");
    end
  end

  for (genvar a = 0; a < N; a++) begin : gen_list_sva
    for (genvar b = a + 1; b < N; b++) begin : gen_pair_sva
      list_packed_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid[b] |-> entry_valid[a])
      else begin
        sva_errors++;
        $error("wait list entry behind a gap");
      end

      list_unique_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          entry_valid[a] && entry_valid[b] |-> entry_input[a] != entry_input[b])
      else begin
        sva_errors++;
        $error("input at two wait list positions");
      end

      promoted_behind_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          entry_valid[a] && entry_valid[b] && listed[entry_input[a]] && listed[entry_input[b]]
          && high_now[entry_input[b]] && !prio_q[entry_input[b]] |-> high_now[entry_input[a]])
      else begin
        sva_errors++;
        $error("low request listed ahead of a promoted one");
      end
    end
  end

  selected_listed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_valid |-> listed[select_input])
  else begin
    sva_errors++;
    $error("selected input is not listed");
  end

  link_as_shadow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_sampled == up_q)
  else begin
    sva_errors++;
    $error("link sample differs from the link state of the cycle before");
  end

  closing_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (closing_q & ~busy_q) == '0)
  else begin
    sva_errors++;
    $error("closing output that is not held");
  end

  withdrawn_gone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (withdraw_q & slot_q) == '0)
  else begin
    sva_errors++;
    $error("request still held in the cycle after its withdrawal");
  end

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else begin
    sva_errors++;
    $error("several grants in one cycle");
  end

  no_tmr_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tmr_err_o == '0)
  else begin
    sva_errors++;
    $error("replica disagreement without an upset");
  end

  no_parity_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_err)
  else begin
    sva_errors++;
    $error("parity failure without an upset");
  end
`endif

endmodule

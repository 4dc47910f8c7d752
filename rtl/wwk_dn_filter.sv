// Twin filter: tags of committed copies, one check a cycle, insertion, eviction and aging.
module wwk_dn_filter
  import wwk_dn_pkg::*;
#(
    parameter dn_cfg_t Cfg         = wwk_dn_pkg::DefaultCfg,
    parameter type     tag_t       = wwk_dn_pkg::tag_t,
    parameter type     check_req_t = wwk_dn_pkg::check_req_t,
    parameter type     check_rsp_t = wwk_dn_pkg::check_rsp_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // RECEIVERS
    input  check_req_t [   NumNets-1:0] check_req_i,
    output logic       [   NumNets-1:0] check_gnt_o,
    output check_rsp_t [   NumNets-1:0] check_rsp_o,
    // AGING
    input  logic                        age_tick_i,
    input  logic       [AgePeriodW-1:0] age_period_i,
    // EVENTS
    output logic                        twin_o,
    output logic                        evicted_o,
    output logic       [   ExpireW-1:0] expired_o,
    output logic                        parity_err_o,
    output logic       [           1:0] tmr_err_o
);

  localparam int unsigned Entries = Cfg.FilterEntries;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned Levels = IndexW;
  localparam int unsigned Leaves = 2 ** Levels;
  localparam int unsigned NetW = $clog2(NumNets);
  localparam bit Protect = Cfg.TmrEnable;  // parity of entries and of the staged tag

  localparam int unsigned SourceW = $bits(check_req_i[0].tag.source);
  localparam int unsigned SequenceW = $bits(check_req_i[0].tag.sequence_number);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [NetW-1:0] net_t;

  function automatic entry_vec_t entry_onehot(index_t index);
    entry_vec_t onehot;
    onehot = '0;
    onehot[index] = 1'b1;
    return onehot;
  endfunction

  function automatic index_t index_next(index_t index);
    return (index == index_t'(Entries - 1)) ? '0 : index + 1'b1;
  endfunction

  // ENTRIES
  // Plain flops with one parity bit each, kept equal to the XOR of valid, age and tag.
  tag_t       [Entries-1:0]                tag_q;
  tag_t       [Entries-1:0]                tag_d;
  logic       [Entries-1:0][  SourceW-1:0] source_q;
  logic       [Entries-1:0][SequenceW-1:0] sequence_q;
  entry_vec_t                              valid_q;
  entry_vec_t                              valid_d;
  entry_vec_t                              age_q;
  entry_vec_t                              age_d;
  entry_vec_t                              parity_q;
  entry_vec_t                              parity_d;

  // The sources are reset to zero, which no legal tag carries, so an entry that was never written
  // cannot match even when an upset sets its valid bit. The sequence numbers need no reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
      valid_q  <= '0;
      age_q    <= '0;
      parity_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        source_q[entry] <= tag_d[entry].source;
      end
      valid_q  <= valid_d;
      age_q    <= age_d;
      parity_q <= parity_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      sequence_q[entry] <= tag_d[entry].sequence_number;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_tag
    assign tag_q[entry] = '{source: source_q[entry], sequence_number: sequence_q[entry]};
  end

  // STAGE REGISTERS
  // The verdict stage holds the check granted in the previous cycle. Its verdict is already
  // decided, and this cycle frees or rewrites its matching entries or writes its tag at the
  // insertion pointer.
  typedef struct packed {
    logic valid;
    net_t net;
    logic twin;
  } verdict_t;

  verdict_t         verdict_q;
  verdict_t         verdict_d;
  logic       [1:0] verdict_err;
  entry_vec_t       hit_q;  // matching entries, the bypassed insertion included
  entry_vec_t       hit_d;
  logic             hit_ok;
  tag_t             stage_tag_q;  // data, checked by its own parity bit
  logic             stage_tag_parity_q;
  logic             bad_hit_q;  // the verdict met an entry that failed its parity

  wwk_tmr_reg #(
      .Width    ($bits(verdict_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_verdict (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (verdict_d),
      .q_o       (verdict_q),
      .disagree_o(verdict_err)
  );

  wwk_parity_reg #(
      .Width    (Entries),
      .TmrEnable(Cfg.TmrEnable)
  ) u_hit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (hit_d),
      .q_o   (hit_q),
      .ok_o  (hit_ok)
  );

  // INSERTION POINTER
  index_t       pointer_q;
  index_t       pointer_d;
  logic   [1:0] pointer_err;

  wwk_tmr_reg #(
      .Width    (IndexW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pointer_d),
      .q_o       (pointer_q),
      .disagree_o(pointer_err)
  );

  // AGING COUNT
  // Counts down the ticks left in the period. The step is taken in the cycle after the tick that
  // ends the period, from the count alone, so that no input reaches the compare masks. The count
  // is voted because an early step would free aged entries before their twins arrive, and a
  // restart would keep entries past the three periods that the sequence numbers allow.
  typedef logic [AgePeriodW-1:0] period_t;

  period_t       remaining_q;
  period_t       remaining_d;
  logic    [1:0] remaining_err;
  logic          step;

  wwk_tmr_reg #(
      .Width     (AgePeriodW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(period_t'(Cfg.AgeMax))
  ) u_remaining (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (remaining_d),
      .q_o       (remaining_q),
      .disagree_o(remaining_err)
  );

  assign step = remaining_q == '0;

  always_comb begin
    remaining_d = remaining_q;
    if (step) begin
      remaining_d = age_period_i - period_t'(age_tick_i);
    end else if (age_tick_i) begin
      remaining_d = remaining_q - 1'b1;
    end
  end

  assign tmr_err_o = verdict_err | pointer_err | remaining_err;

  // VERDICT STAGE
  // A twin frees every matching entry. A first copy whose matches all failed their parity
  // rewrites the lowest of them with its tag and frees the others, and one without a match is
  // written at the pointer, which then moves on.
  logic       commit;
  logic       any_hit;
  logic       ring_write;
  logic       stage_tag_ok;
  entry_vec_t pointer_entry;
  entry_vec_t first_hit;
  entry_vec_t hit_free;
  entry_vec_t write;
  entry_vec_t changed;
  logic       evict;
  entry_vec_t expire;

  assign commit = verdict_q.valid && !verdict_q.twin;
  assign any_hit = |hit_q;
  assign ring_write = commit && !any_hit;
  assign stage_tag_ok = !Protect || (^stage_tag_q) == stage_tag_parity_q;
  assign pointer_entry = entry_onehot(pointer_q);

  // More than one match takes more than one upset. Only one is rewritten, so that no tag is
  // held twice.
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      first_hit[entry] = hit_q[entry] && !seen;
      seen |= hit_q[entry];
    end
  end

  // A hit vector that fails its parity is still acted on and only reported. Its worst outcome,
  // one wrong entry freed or rewritten, is that of an upset in the entry itself.
  assign hit_free = !verdict_q.valid ? '0 : verdict_q.twin ? hit_q : hit_q & ~first_hit;
  assign write = ring_write ? pointer_entry : (commit ? first_hit : '0);
  // Every matching entry is either freed or rewritten, which keeps the lowest-match search off
  // the compare masks and the expired count.
  assign changed = (verdict_q.valid ? hit_q : '0) | (ring_write ? pointer_entry : '0);

  assign evict = ring_write && valid_q[pointer_q];
  assign pointer_d = ring_write ? index_next(pointer_q) : pointer_q;

  // Entries freed or written by the verdict are not expired.
  assign expire = step ? (valid_q & age_q & ~changed) : '0;

  // ENTRY UPDATE
  // The verdict acts first and the aging step after it, so a new entry starts with its age bit
  // clear and an entry freed by a hit is not expired.
  always_comb begin
    tag_d    = tag_q;
    valid_d  = valid_q;
    age_d    = age_q;
    parity_d = parity_q;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (write[entry]) begin
        tag_d[entry]    = stage_tag_q;
        valid_d[entry]  = 1'b1;
        age_d[entry]    = 1'b0;
        parity_d[entry] = !stage_tag_parity_q;
      end else if (hit_free[entry] || expire[entry]) begin
        valid_d[entry]  = 1'b0;
        parity_d[entry] = parity_q[entry] ^ valid_q[entry];
      end else if (step && valid_q[entry] && !age_q[entry]) begin
        age_d[entry]    = 1'b1;
        parity_d[entry] = !parity_q[entry];
      end
    end
  end

  // ARBITRATION
  // Network A goes first after reset. A pointer that fails its parity grants nobody for one
  // cycle and is written back with fresh parity, and the requests are held meanwhile.
  logic [NumNets-1:0] request;
  net_t               last_net_q;
  net_t               last_net_d;
  logic               last_net_ok;
  logic               grant;
  net_t               grant_net;

  wwk_parity_reg #(
      .Width     (NetW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(net_t'(NumNets - 1))
  ) u_last_net (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (last_net_d),
      .q_o   (last_net_q),
      .ok_o  (last_net_ok)
  );

  for (genvar net = 0; net < NumNets; net++) begin : gen_request
    assign request[net] = check_req_i[net].valid;
  end

  assign grant = last_net_ok && (|request);
  assign grant_net = (request[0] && request[1]) ? !last_net_q : request[1];
  assign last_net_d = grant ? grant_net : last_net_q;

  always_comb begin
    check_gnt_o = '0;
    check_gnt_o[grant_net] = grant;
  end

  // COMPARE STAGE
  // The tag is compared with every entry as it will stand after this cycle's verdict and aging
  // step, and with the tag the verdict stage writes. The entry parity needs only the checked
  // tag's parity, because a matching entry holds the same source and sequence number. Both
  // requests' parities are formed ahead of the arbitration, and the chosen one selects late
  // between the matches split by each entry's own parity and age bits.
  logic       [NumNets-1:0] request_parity;
  tag_t                     check_tag;
  logic                     check_parity;
  entry_vec_t               eligible;
  entry_vec_t               match;
  entry_vec_t               parity_age;
  logic                     match_even;
  logic                     match_odd;
  logic                     bypass;
  logic                     good_hit;
  logic                     bad_hit;

  for (genvar net = 0; net < NumNets; net++) begin : gen_request_parity
    assign request_parity[net] = ^check_req_i[net].tag;
  end

  assign check_tag = check_req_i[grant_net].tag;
  assign check_parity = request_parity[grant_net];
  assign eligible = valid_q & ~changed & ~(step ? age_q : '0);

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match[entry] = eligible[entry] && tag_q[entry] == check_tag;
    end
  end

  // An entry is sound when its parity bit equals valid, age and tag parity together.
  assign parity_age = parity_q ^ age_q;
  assign match_odd = |(match & parity_age);
  assign match_even = |(match & ~parity_age);

  assign bypass = commit && stage_tag_q == check_tag;

  if (Protect) begin : gen_parity_check
    assign good_hit = (check_parity ? match_even : match_odd) || (bypass && stage_tag_ok);
    assign bad_hit  = (check_parity ? match_odd : match_even) || (bypass && !stage_tag_ok);
  end else begin : gen_no_parity_check
    assign good_hit = match_odd || match_even || bypass;
    assign bad_hit  = 1'b0;
  end

  assign verdict_d = '{valid: grant, net: grant_net, twin: grant && good_hit};
  assign hit_d = grant ? (match | (bypass ? write : '0)) : '0;

  always_ff @(posedge clk_i) begin
    if (grant) begin
      stage_tag_q        <= check_tag;
      stage_tag_parity_q <= check_parity;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_hit_q <= 1'b0;
    end else begin
      bad_hit_q <= grant && bad_hit;
    end
  end

  // RESPONSES
  for (genvar net = 0; net < NumNets; net++) begin : gen_response
    assign check_rsp_o[net].valid = verdict_q.valid && verdict_q.net == net_t'(net);
    assign check_rsp_o[net].twin  = verdict_q.twin;
  end

  // EVENTS
  // The count of expired entries is registered, because its adder tree would otherwise run into
  // the counter's adder in the same cycle. It pulses in the cycle after the step.
  for (genvar level = 0; level <= Levels; level++) begin : gen_count
    localparam int unsigned Nodes = Leaves >> level;

    logic [Nodes-1:0][ExpireW-1:0] total;

    for (genvar node = 0; node < Nodes; node++) begin : gen_node
      if (level == 0 && node < Entries) begin : gen_leaf
        assign total[node] = ExpireW'(expire[node]);
      end else if (level == 0) begin : gen_pad
        assign total[node] = '0;
      end else begin : gen_pair
        assign total[node] = gen_count[level-1].total[2*node] + gen_count[level-1].total[2*node+1];
      end
    end
  end

  logic [ExpireW-1:0] expired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= '0;
    end else begin
      expired_q <= gen_count[Levels].total[0];
    end
  end

  assign twin_o = verdict_q.valid && verdict_q.twin;
  assign evicted_o = evict;
  assign expired_o = expired_q;
  assign parity_err_o = !last_net_ok
                     || !hit_ok
                     || (verdict_q.valid && bad_hit_q)
                     || (commit && !stage_tag_ok);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumNets == 2)
    else $fatal(1, "the arbiter is built for two networks");
    assert (Entries >= 2 && Entries < 2 ** ExpireW)
    else $fatal(1, "FilterEntries out of range");
    assert (Cfg.AgeMax >= 1 && Cfg.AgeMax < 2 ** AgePeriodW)
    else $fatal(1, "AgeMax out of range");
  end

  // Requests and grants
  for (genvar net = 0; net < NumNets; net++) begin : gen_check
    // verilog_format: off
    property request_held;
      @(posedge clk_i) disable iff (!rst_ni)
      check_req_i[net].valid && !check_gnt_o[net]
      |=> check_req_i[net].valid && $stable(check_req_i[net].tag);
    endproperty
    // verilog_format: on

    assert property (request_held)
    else $error("network %0d withdrew or changed its check request", net);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_gnt_o[net] |-> check_req_i[net].valid)
    else $error("network %0d granted without a request", net);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_gnt_o[net] |=> check_rsp_o[net].valid)
    else $error("network %0d granted but not answered in the next cycle", net);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check_gnt_o[net] |=> !check_rsp_o[net].valid)
    else $error("network %0d answered without a grant", net);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(check_gnt_o))
  else $error("more than one check granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request[0] && request[1] && last_net_ok |-> grant_net != last_net_q)
  else $error("arbitration served the same network twice while both asked");

  // Aging input
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_period_i != '0)
  else $error("age period of zero");

  if (Cfg.AgeMax < 2 ** AgePeriodW - 1) begin : gen_period_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) age_period_i <= period_t'(Cfg.AgeMax))
    else $error("age period above AgeMax");

    assert property (@(posedge clk_i) disable iff (!rst_ni) remaining_q <= period_t'(Cfg.AgeMax))
    else $error("aging count above AgeMax");
  end

  // Pointer and writes
  if (Entries < Leaves) begin : gen_pointer_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_q < index_t'(Entries))
    else $error("insertion pointer out of range");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) commit && any_hit && hit_ok |-> bad_hit_q)
  else $error("first copy rewrites entries that passed their parity");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (hit_free & write) == '0)
  else $error("entry both freed and written");

  // One upset can make an entry match another, but then its parity fails, so the matches with
  // sound parity stay one-hot.
  entry_vec_t             consistent;
  logic       [Entries:0] sound_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      consistent[entry] = !Protect || (parity_q[entry] ^ age_q[entry] ^ check_parity);
    end
  end

  assign sound_match = {match & consistent, bypass && stage_tag_ok};

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> $onehot0(sound_match))
  else $error("a tag held twice in the filter");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(twin_o && evicted_o))
  else $error("eviction on a twin verdict");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(check_rsp_o[0].valid && check_rsp_o[1].valid))
  else $error("two verdicts in one cycle");
`endif

endmodule

// EDAC controller checker: a shadow memory and request queue kept from the ports, and the rules against them.
module wwk_edac_check
  import wwk_edac_pkg::*;
#(
    parameter  edac_cfg_t   Cfg       = wwk_edac_pkg::DefaultCfg,
    parameter  type         req_t     = wwk_edac_pkg::edac_req_t,
    parameter  type         rsp_t     = wwk_edac_pkg::edac_rsp_t,
    localparam int unsigned BankAddrW = $clog2(Cfg.BankWords)
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // HOST PORTS
    input req_t                                         req_i,
    input logic                                         req_valid_i,
    input logic                                         req_ready_i,
    input rsp_t                                         rsp_i,
    input logic                                         rsp_valid_i,
    input logic                                         rsp_ready_i,
    // DESIGN STATE
    input edac_ctrl_t                                   ctrl_i,
    input edac_status_t                                 status_i,
    input host_stage_t                                  host_stage_i,
    input logic                                         push_valid_i,
    input rsp_t                                         push_rsp_i,
    input correction_t                                  host_correction_i,
    input correction_t                                  scrub_correction_i,
    input scrub_req_t                                   scrub_req_i,
    input logic                                         scrub_gnt_i,
    input init_write_t                                  init_write_i,
    input logic         [Cfg.Banks-1:0]                 bank_ce_i,
    input logic         [Cfg.Banks-1:0]                 bank_we_i,
    input logic         [Cfg.Banks-1:0][BankAddrW-1:0]  bank_addr_i,
    input code_t        [Cfg.Banks-1:0]                 bank_wdata_i,
    input code_t        [Cfg.Banks-1:0]                 bank_rdata_i
);

  localparam int unsigned Banks = Cfg.Banks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Words = Banks * Cfg.BankWords;
  localparam int unsigned WordW = $clog2(Words);
  localparam int unsigned Depth = 8;  // outstanding requests tracked, above the six the block holds
  localparam int unsigned TagW = $clog2(Depth);
  localparam int unsigned WaitLimit = Cfg.ScrubStarve + 3;  // write-back, edges after its load
  localparam int unsigned ScrubLimit = Cfg.ScrubStarve + 4;  // scrub read, edges after it is raised
  localparam int unsigned TimeLimit = 7;  // response valid by edge n+7 for a request taken alone
  localparam int unsigned AgeW = 9;

  typedef logic [WordW-1:0] word_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [AgeW-1:0] age_t;

  function automatic logic [BankBits:0] bank_of(addr_t addr);
    return (BankBits + 1)'(addr & addr_t'(Banks - 1));
  endfunction

  function automatic logic [BankAddrW-1:0] index_of(addr_t addr);
    return BankAddrW'(addr >> BankBits);
  endfunction

  function automatic word_t word_of(int unsigned bank, logic [BankAddrW-1:0] index);
    return word_t'((32'(index) << BankBits) | bank);
  endfunction

  function automatic data_t merge(data_t old, data_t new_data, strb_t strb);
    data_t merged;
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      merged[lane*8+:8] = strb[lane] ? new_data[lane*8+:8] : old[lane*8+:8];
    end
    return merged;
  endfunction

  // REQUEST QUEUE
  // Every request taken gets the tag of the request count, and its response is the one popped
  // when the response count reaches it. A read carries the shadow's word from its take.
  typedef struct packed {
    op_e   op;
    data_t expected;
    logic  excused;  // the word left the fault model before the decode of this access
  } entry_t;

  logic   take;
  logic   pop;
  op_e    take_op;
  word_t  take_word;
  tag_t   request_count_q;
  tag_t   response_count_q;
  tag_t   push_count_q;
  tag_t   outstanding;
  entry_t queue_q [Depth];
  entry_t head;

  assign take = req_valid_i && req_ready_i;
  assign pop = rsp_valid_i && rsp_ready_i;
  assign take_word = word_t'(req_i.addr);
  assign outstanding = request_count_q - response_count_q;
  assign head = queue_q[response_count_q];

  always_comb begin
    if (32'(req_i.addr) >= Words) begin
      take_op = OpRange;
    end else if (!req_i.write) begin
      take_op = OpRead;
    end else begin
      take_op = req_i.strb == '1 ? OpWrite : OpPartial;
    end
  end

  // SHADOW MEMORY
  // The words as the host wrote them, in request order. A software start of the init sweep
  // clears them after the request taken in its setup cycle.
  data_t shadow_q [Words];
  logic  sweep_start;

  assign sweep_start = ctrl_i.init_start && !status_i.init_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned word = 0; word < Words; word++) begin
        shadow_q[word] <= '0;
      end
    end else if (sweep_start) begin
      for (int unsigned word = 0; word < Words; word++) begin
        shadow_q[word] <= '0;
      end
    end else if (take && take_op == OpWrite) begin
      shadow_q[take_word] <= req_i.wdata;
    end else if (take && take_op == OpPartial) begin
      shadow_q[take_word] <= merge(shadow_q[take_word], req_i.wdata, req_i.strb);
    end
  end

  // STORED WORDS
  // Every word as last written through its bank port. A read that returns more than one bit
  // away from it, a marked write and a failed partial write take the word out of the fault
  // model until a full unmarked write or the sweep rewrites it. Only the simulation's upset
  // tests do that, and the proofs show that it never happens there.
  code_t                  stored_q     [Words];
  logic  [     Words-1:0] excused_q;
  logic  [     Banks-1:0] read_q;
  word_t [     Banks-1:0] read_word_q;
  code_t [     Banks-1:0] read_difference;
  logic  [     Words-1:0] read_bad;
  logic  [     Words-1:0] excuse;
  logic  [     Words-1:0] readmit;
  word_t                  stage_word;
  logic                   stage_write;
  logic                   stage_marked;

  assign stage_word = word_t'(host_stage_i.access.addr);
  assign stage_write = host_stage_i.valid && host_stage_i.access.op == OpWrite;
  assign stage_marked = host_stage_i.valid && host_stage_i.access.marked
      && host_stage_i.access.op inside {OpWrite, OpPartial};

  always_comb begin
    read_bad = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (read_q[bank]) begin
        read_difference[bank] = bank_rdata_i[bank] ^ stored_q[read_word_q[bank]];
        read_bad[read_word_q[bank]] = (read_difference[bank] & (read_difference[bank] - 1'b1)) != '0;
      end else begin
        read_difference[bank] = '0;
      end
    end
  end

  always_comb begin
    excuse  = read_bad;
    readmit = '0;
    if (stage_marked || (host_stage_i.valid && host_stage_i.access.op == OpPartial
                         && push_rsp_i.error)) begin
      excuse[stage_word] = 1'b1;
    end
    if (stage_write && !host_stage_i.access.marked) begin
      readmit[stage_word] = 1'b1;
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (init_write_i.valid) begin
        readmit[word_of(bank, BankAddrW'(init_write_i.index))] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q    <= '0;
      excused_q <= '0;
      read_word_q <= '0;
      for (int unsigned word = 0; word < Words; word++) begin
        stored_q[word] <= wwk_secded_pkg::HsiaoZero;
      end
    end else begin
      read_q    <= bank_ce_i & ~bank_we_i;
      excused_q <= (excused_q | excuse) & ~readmit;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        read_word_q[bank] <= word_of(bank, bank_addr_i[bank]);
        if (bank_ce_i[bank] && bank_we_i[bank]) begin
          stored_q[word_of(bank, bank_addr_i[bank])] <= bank_wdata_i[bank];
        end
      end
    end
  end

  // Queue update
  // The decode of a host access sets its excuse, so the response sees every upset found up
  // to and in its own decode cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_count_q  <= '0;
      response_count_q <= '0;
      push_count_q     <= '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        queue_q[entry] <= '0;
      end
    end else begin
      request_count_q  <= request_count_q + tag_t'(take);
      response_count_q <= response_count_q + tag_t'(pop);
      push_count_q     <= push_count_q + tag_t'(host_stage_i.valid);
      if (take) begin
        queue_q[request_count_q].op       <= take_op;
        queue_q[request_count_q].expected <= take_op == OpRead ? shadow_q[take_word] : '0;
        queue_q[request_count_q].excused  <= 1'b0;
      end
      if (host_stage_i.valid && host_stage_i.access.op != OpRange) begin
        queue_q[push_count_q].excused <= excused_q[stage_word] || excuse[stage_word];
      end
    end
  end

  // Response check
  logic response_as_requested;

  always_comb begin
    case (head.op)
      OpRange: response_as_requested = rsp_i.error && rsp_i.rdata == '0;
      OpWrite: response_as_requested = !rsp_i.error && !rsp_i.corrected && rsp_i.rdata == '0;
      OpPartial: response_as_requested = rsp_i.rdata == '0 && (!rsp_i.error || head.excused);
      default: response_as_requested = rsp_i.error || rsp_i.rdata == head.expected || head.excused;
    endcase
  end

  // Response time
  // A request taken while nothing else is outstanding is the oldest from its take.
  logic timed_q;
  tag_t timed_tag_q;
  age_t timed_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_q     <= 1'b0;
      timed_tag_q <= '0;
      timed_age_q <= '0;
    end else if (take && request_count_q == response_count_q + tag_t'(pop)) begin
      timed_q     <= 1'b1;
      timed_tag_q <= request_count_q;
      timed_age_q <= age_t'(1);
    end else if (timed_q && pop && response_count_q == timed_tag_q) begin
      timed_q <= 1'b0;
    end else if (timed_q && timed_age_q < age_t'(TimeLimit)) begin
      timed_age_q <= timed_age_q + 1'b1;
    end
  end

  // WRITE-BACK ORDER
  // Port activity is classified one cycle late, when the access stage shows what the host issued.
  // A write that is neither the sweep, nor the slot reserved for a partial write, nor a host
  // full write is a write-back. A word is young while a host write to it issued after the last
  // correction of it was offered, the decode cycle of the correction included.
  logic  [Banks-1:0]                write_q;
  logic  [Banks-1:0][BankAddrW-1:0] write_index_q;
  logic                             sweep_q;
  logic  [Banks-1:0]                reserved_q;  // merged word of the partial write in decode now
  logic  [Banks-1:0]                merge_slot_q;  // the slot of the cycle before was reserved
  logic  [Banks-1:0]                writeback;
  word_t [Banks-1:0]                writeback_word;
  correction_t                      host_correction_q;
  correction_t                      scrub_correction_q;
  logic  [Words-1:0]                young_q;
  logic  [Words-1:0]                corrected;
  logic  [Words-1:0]                host_wrote;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      writeback_word[bank] = word_of(bank, write_index_q[bank]);
      writeback[bank] = write_q[bank] && !sweep_q && !merge_slot_q[bank]
          && !(stage_write && stage_word == writeback_word[bank]);
    end
  end

  always_comb begin
    corrected  = '0;
    host_wrote = '0;
    if (host_correction_q.valid) begin
      corrected[word_t'(host_correction_q.addr)] = 1'b1;
    end
    if (scrub_correction_q.valid) begin
      corrected[word_t'(scrub_correction_q.addr)] = 1'b1;
    end
    if (host_stage_i.valid && host_stage_i.access.op inside {OpWrite, OpPartial}) begin
      host_wrote[stage_word] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q            <= '0;
      write_index_q      <= '0;
      sweep_q            <= 1'b0;
      reserved_q         <= '0;
      merge_slot_q       <= '0;
      host_correction_q  <= '0;
      scrub_correction_q <= '0;
      young_q            <= '0;
    end else begin
      write_q            <= bank_ce_i & bank_we_i;
      write_index_q      <= bank_addr_i;
      sweep_q            <= init_write_i.valid;
      merge_slot_q       <= reserved_q;
      host_correction_q  <= host_correction_i;
      scrub_correction_q <= scrub_correction_i;
      young_q            <= (young_q & ~corrected) | host_wrote;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        reserved_q[bank] <= host_stage_i.valid && host_stage_i.access.op == OpPartial
            && bank_of(host_stage_i.access.addr) == bank;
      end
    end
  end

  // WRITE-BACK WAIT
  // Also seen one cycle late. The wait restarts at every edge that leaves a write-back waiting
  // after it was empty, written or offered a correction. Restarting at an offer that the
  // register drops makes the check looser, never stricter than the bound.
  logic [Banks-1:0] pending_q;
  logic [Banks-1:0] offered_q;
  logic [Banks-1:0] loaded;
  logic [Banks-1:0] stopped_q;  // the init sweep ran since the load
  age_t [Banks-1:0] wait_q;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      offered_q[bank] = (host_correction_q.valid && bank_of(host_correction_q.addr) == bank)
          || (scrub_correction_q.valid && bank_of(scrub_correction_q.addr) == bank);
      loaded[bank] = status_i.wb_pending[bank]
          && (!pending_q[bank] || writeback[bank] || offered_q[bank]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      stopped_q <= '0;
      wait_q    <= '0;
    end else begin
      pending_q <= status_i.wb_pending[Banks-1:0];
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (loaded[bank]) begin
          wait_q[bank]    <= age_t'(1);
          stopped_q[bank] <= status_i.init_busy;
        end else begin
          if (wait_q[bank] <= age_t'(WaitLimit)) begin
            wait_q[bank] <= wait_q[bank] + 1'b1;
          end
          stopped_q[bank] <= stopped_q[bank] || status_i.init_busy;
        end
      end
    end
  end

  // SCRUB READ WAIT
  logic scrub_waiting_q;
  age_t scrub_wait_q;
  logic scrub_stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_waiting_q <= 1'b0;
      scrub_wait_q    <= '0;
      scrub_stopped_q <= 1'b0;
    end else begin
      scrub_waiting_q <= scrub_req_i.valid && !scrub_gnt_i;
      if (!(scrub_req_i.valid && !scrub_gnt_i)) begin
        scrub_wait_q    <= age_t'(1);
        scrub_stopped_q <= status_i.init_busy;
      end else begin
        if (scrub_wait_q <= age_t'(ScrubLimit)) begin
          scrub_wait_q <= scrub_wait_q + 1'b1;
        end
        scrub_stopped_q <= scrub_stopped_q || status_i.init_busy;
      end
    end
  end

  logic scrub_at_port;

  always_comb begin
    scrub_at_port = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bank_of(scrub_req_i.addr) == bank && bank_ce_i[bank] && !bank_we_i[bank]
          && bank_addr_i[bank] == index_of(scrub_req_i.addr)) begin
        scrub_at_port = 1'b1;
      end
    end
  end

  // PROPERTIES
  // Each is stated once as a condition of the current cycle, checked by the proofs as an
  // immediate assertion and in simulation as a concurrent one.
  logic read_as_written;  // a read returns the last write to its word or an error
  logic response_ordered;  // the response popped is the oldest request's
  logic response_requested;  // no response without an outstanding request
  logic response_room;  // never more outstanding than the block can hold
  logic response_in_time;
  logic writeback_not_stale;  // no write-back to a word a younger host write reached
  logic writeback_in_time;
  logic scrub_in_time;
  logic scrub_grant_at_port;
  logic merge_before_read;  // no read of a word whose partial write issued in the cycle before
  logic no_excuse;  // the proof's fault model keeps every word correctable

  assign read_as_written = !(pop && head.op == OpRead) || response_as_requested;
  assign response_ordered = !pop || head.op == OpRead || response_as_requested;
  assign response_requested = !rsp_valid_i || outstanding != '0;
  assign response_room = outstanding <= tag_t'(6);
  assign response_in_time = !(timed_q && timed_age_q >= age_t'(TimeLimit)) || rsp_valid_i;
  assign no_excuse = excused_q == '0 && excuse == '0;

  always_comb begin
    writeback_not_stale = 1'b1;
    writeback_in_time   = 1'b1;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (writeback[bank] && young_q[writeback_word[bank]]) begin
        writeback_not_stale = 1'b0;
      end
      if (pending_q[bank] && !stopped_q[bank] && !status_i.init_busy
          && wait_q[bank] >= age_t'(WaitLimit) && !writeback[bank]
          && status_i.wb_pending[bank] && !offered_q[bank]) begin
        writeback_in_time = 1'b0;
      end
    end
  end

  always_comb begin
    merge_before_read = 1'b1;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (host_stage_i.valid && host_stage_i.access.op == OpPartial && bank_ce_i[bank]
          && !bank_we_i[bank] && word_of(bank, bank_addr_i[bank]) == stage_word) begin
        merge_before_read = 1'b0;
      end
    end
  end

  assign scrub_in_time = !(scrub_req_i.valid && !scrub_stopped_q && !status_i.init_busy
      && scrub_wait_q >= age_t'(ScrubLimit)) || scrub_gnt_i;
  assign scrub_grant_at_port = !scrub_gnt_i || (scrub_req_i.valid && scrub_at_port);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      read_as_written_p : assert (read_as_written);
      response_ordered_p : assert (response_ordered);
      response_requested_p : assert (response_requested);
      response_room_p : assert (response_room);
      response_in_time_p : assert (response_in_time);
      writeback_not_stale_p : assert (writeback_not_stale);
      writeback_in_time_p : assert (writeback_in_time);
      scrub_in_time_p : assert (scrub_in_time);
      scrub_grant_at_port_p : assert (scrub_grant_at_port);
      merge_before_read_p : assert (merge_before_read);
      no_excuse_p : assert (no_excuse);
    end
  end
`else
  // verilog_format: off
  read_as_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && head.op == OpRead |-> read_as_written)
  else $error("read %0d returned %h, the last write to its word was %h", response_count_q, rsp_i.rdata,
              head.expected);

  response_ordered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> response_ordered)
  else $error("response %0d does not answer a request of type %s", response_count_q, head.op.name());

  response_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> outstanding != '0)
  else $error("response offered with no request outstanding");

  response_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_room)
  else $error("%0d requests outstanding", outstanding);

  response_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timed_q && timed_age_q >= age_t'(TimeLimit)
      |-> rsp_valid_i)
  else $error("request %0d taken alone has no response %0d edges later", timed_tag_q, TimeLimit);

  writeback_not_stale_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback != '0 |-> writeback_not_stale)
  else $error("write-back written over a younger host write");

  writeback_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q != '0 |-> writeback_in_time)
  else $error("write-back waited past ScrubStarve + 3 edges");

  scrub_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_req_i.valid |-> scrub_in_time)
  else $error("scrub read waited past ScrubStarve + 4 edges");

  scrub_grant_at_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_gnt_i |-> scrub_grant_at_port)
  else $error("scrub read granted but not at its bank port");

  merge_before_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_before_read)
  else $error("word %0d read before the merged word of its partial write", stage_word);
  // verilog_format: on
`endif

endmodule

// Issue stage of the EDAC controller: input register, hazards, bank port schedule and write-backs.
module wwk_edac_issue
  import wwk_edac_pkg::*;
#(
    parameter  edac_cfg_t   Cfg       = wwk_edac_pkg::DefaultCfg,
    parameter  type         req_t     = wwk_edac_pkg::edac_req_t,
    localparam int unsigned BankAddrW = $clog2(Cfg.BankWords)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // HOST REQUEST
    input  req_t                                         req_i,
    input  logic                                         req_valid_i,
    output logic                                         req_ready_o,
    input  edac_ctrl_t                                   ctrl_i,
    // RESPONSE SLOTS
    input  logic                                         slot_free_i,
    output logic                                         slot_take_o,
    // SCRUBBER AND INIT SWEEP
    input  scrub_req_t                                   scrub_req_i,
    output logic                                         scrub_gnt_o,
    input  logic                                         init_stop_i,
    input  init_write_t                                  init_write_i,
    input  logic                                         wb_clear_i,
    output logic                                         idle_o,
    // DECODE
    input  merge_write_t                                 merge_write_i,
    input  code_t                                        merge_code_i,
    input  correction_t                                  host_correction_i,
    input  code_t                                        host_correction_code_i,
    input  correction_t                                  scrub_correction_i,
    input  code_t                                        scrub_correction_code_i,
    output host_stage_t                                  host_stage_o,
    output code_t                                        held_code_o,
    output scrub_stage_t                                 scrub_stage_o,
    // BANK PORTS
    output logic         [ Cfg.Banks-1:0]                bank_ce_o,
    output logic         [ Cfg.Banks-1:0]                bank_we_o,
    output logic         [ Cfg.Banks-1:0][BankAddrW-1:0] bank_addr_o,
    output code_t        [ Cfg.Banks-1:0]                bank_wdata_o,
    // EVENTS
    output logic         [  MaxBanks-1:0]                wb_pending_o,
    output logic         [BankCountW-1:0]                wb_written_o,
    output logic         [     SkipW-1:0]                wb_skipped_o,
    output logic         [BankCountW-1:0]                wb_cancelled_o,
    output logic                                         inject_taken_o,
    output logic                                         parity_err_o,
    output logic         [           1:0]                tmr_err_o
);

  localparam int unsigned Banks = Cfg.Banks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned BankSelW = (BankBits > 0) ? BankBits : 1;
  localparam int unsigned MemoryWords = Banks * Cfg.BankWords;
  localparam int unsigned WordAddrW = BankBits + BankAddrW;  // word address within the memory
  localparam int unsigned Entries = 2;
  localparam int unsigned WaitW = $clog2(Cfg.ScrubStarve + 1);

  typedef logic [BankSelW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] index_t;
  typedef logic [WaitW-1:0] wait_t;
  typedef logic [WordAddrW-1:0] word_addr_t;

  // Held part of a host access. The address is cut to the memory, because the past-memory
  // check is made at entry and kept in the op.
  typedef struct packed {
    op_e        op;
    word_addr_t addr;
    strb_t      strb;
    logic       marked;
  } entry_t;

  localparam wait_t WaitLimit = wait_t'(Cfg.ScrubStarve);

  if (Banks != 1 && Banks != 2 && Banks != 4) begin : gen_banks_check
    $error("wwk_edac_issue: Banks of %0d is not 1, 2 or 4", Banks);
  end

  if (BankAddrW < 1 || BankBits + BankAddrW > AddrW) begin : gen_size_check
    $error("wwk_edac_issue: %0d banks of %0d words do not fit", Banks, Cfg.BankWords);
  end

  // The bank is the low address bits, none with one bank.
  function automatic bank_t bank_of(addr_t addr);
    return bank_t'(addr & addr_t'(Banks - 1));
  endfunction

  function automatic index_t index_of(addr_t addr);
    return index_t'(addr >> BankBits);
  endfunction

  // Memory address of a held access
  function automatic addr_t word_addr(word_addr_t addr);
    return addr_t'(addr);
  endfunction

  // INPUT REGISTER
  // Entry 0 is the head. Entry 1 is only filled behind it, so its valid bit is the full flag.
  typedef struct packed {
    logic [Entries-1:0] valid;
    entry_t [Entries-1:0] access;
  } input_t;

  input_t               input_q;
  input_t               input_d;
  code_t  [Entries-1:0] input_code_q;  // not reset
  code_t  [Entries-1:0] input_code_d;
  entry_t               arrival;
  code_t                arrival_code;
  entry_t               head;
  addr_t                head_addr;
  code_t                head_code;
  logic                 take;
  logic                 issue;

  assign req_ready_o = !input_q.valid[1] && !init_stop_i;
  assign take = req_valid_i && req_ready_o;
  assign head = input_q.access[0];
  assign head_addr = word_addr(head.addr);
  assign head_code = input_code_q[0];

  // Entry decode
  // A write past the memory is not marked, so the injection always lands on a stored word.
  always_comb begin
    arrival = '{op: OpRead, addr: word_addr_t'(req_i.addr), strb: req_i.strb, marked: 1'b0};
    if (32'(req_i.addr) >= MemoryWords) begin
      arrival.op = OpRange;
    end else if (req_i.write) begin
      arrival.op     = arrival.strb == '1 ? OpWrite : OpPartial;
      arrival.marked = ctrl_i.inject_armed;
    end
  end

  assign arrival_code   = wwk_secded_pkg::hsiao_encode(req_i.wdata);
  assign inject_taken_o = take && arrival.marked;

  // Shift and fill
  always_comb begin
    input_d      = input_q;
    input_code_d = input_code_q;
    if (issue) begin
      input_d.valid     = {1'b0, input_q.valid[1]};
      input_d.access[0] = input_q.access[1];
      input_code_d[0]   = input_code_q[1];
    end
    if (take) begin
      if (input_d.valid[0]) begin
        input_d.valid[1]  = 1'b1;
        input_d.access[1] = arrival;
        input_code_d[1]   = arrival_code;
      end else begin
        input_d.valid[0]  = 1'b1;
        input_d.access[0] = arrival;
        input_code_d[0]   = arrival_code;
      end
    end
  end

  logic [1:0] input_err;

  wwk_tmr_reg #(
      .Width    ($bits(input_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_input (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (input_d),
      .q_o       (input_q),
      .disagree_o(input_err)
  );

  always_ff @(posedge clk_i) begin
    input_code_q <= input_code_d;
  end

  // HAZARDS
  // The partial write issued last cycle is in decode, and its merged word is written next cycle
  // in the slot reserved for it. A read of its word now would return the old word, so a host
  // access or scrub read of that word waits here, and the reservation holds it one cycle more.
  typedef struct packed {
    logic valid;
    entry_t access;
  } stage_t;

  stage_t host_stage_q;
  addr_t  stage_addr;
  logic   stage_partial;
  logic   host_hazard;
  logic   scrub_hazard;

  assign stage_addr    = word_addr(host_stage_q.access.addr);
  assign stage_partial = host_stage_q.valid && host_stage_q.access.op == OpPartial;
  assign host_hazard   = stage_partial && head.addr == host_stage_q.access.addr;
  assign scrub_hazard  = stage_partial && scrub_req_i.addr == stage_addr;

  // RESERVATIONS
  logic [Banks-1:0] reservation_q;  // the merged word of the partial write in decode last cycle
  logic [Banks-1:0] reservation_d;
  logic [      1:0] reservation_err;

  always_comb begin
    reservation_d = '0;
    if (stage_partial) begin
      reservation_d[bank_of(stage_addr)] = 1'b1;
    end
  end

  wwk_tmr_reg #(
      .Width    (Banks),
      .TmrEnable(Cfg.TmrEnable)
  ) u_reservation (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (reservation_d),
      .q_o       (reservation_q),
      .disagree_o(reservation_err)
  );

  // PORT SCHEDULE
  // The host request waits while a starving scrub read of its bank waits, also in a cycle in
  // which the scrub read itself is held by a hazard. Otherwise a partial write could slip in
  // there and reserve one more slot ahead of the scrub read.
  code_t              inject_mask;
  logic               head_access;  // the head goes to a bank port
  logic               head_write;
  index_t             head_index;
  logic   [Banks-1:0] host_want;
  logic   [Banks-1:0] wb_want;
  logic   [Banks-1:0] wb_starving;
  logic   [Banks-1:0] scrub_want;
  logic   [Banks-1:0] scrub_starving;
  logic   [Banks-1:0] grant_host;
  logic   [Banks-1:0] grant_wb;
  logic   [Banks-1:0] grant_scrub;
  logic   [Banks-1:0] grant_merge;
  logic   [Banks-1:0] grant_init;
  logic   [Banks-1:0] wb_valid;
  index_t [Banks-1:0] wb_index;
  code_t  [Banks-1:0] wb_code;

  assign inject_mask = head.marked ? {ctrl_i.inject_check, ctrl_i.inject_data} : '0;
  assign head_access = input_q.valid[0] && slot_free_i && head.op != OpRange && !host_hazard;
  assign head_write  = head.op == OpWrite || head.op == OpPartial;
  assign head_index  = index_of(head_addr);

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_port
    logic   port_free;
    logic   host;
    logic   wb;
    logic   scrub;
    logic   ce;
    logic   we;
    index_t addr;
    code_t  wdata;

    assign port_free = !reservation_q[bank] && !init_write_i.valid;
    assign host_want[bank] = head_access && bank_of(head_addr) == bank_t'(bank);
    assign scrub_want[bank] = scrub_req_i.valid && bank_of(scrub_req_i.addr) == bank_t'(bank);
    assign scrub_starving[bank] = scrub_want[bank] && scrub_req_i.starving;

    // Priority
    always_comb begin
      host  = 1'b0;
      wb    = 1'b0;
      scrub = 1'b0;
      if (port_free) begin
        if (wb_starving[bank]) begin
          wb = 1'b1;
        end else if (scrub_starving[bank]) begin
          scrub = !scrub_hazard;
          wb    = scrub_hazard && wb_want[bank];
        end else if (host_want[bank]) begin
          host = 1'b1;
        end else if (wb_want[bank]) begin
          wb = 1'b1;
        end else begin
          scrub = scrub_want[bank] && !scrub_hazard;
        end
      end
    end

    assign grant_merge[bank] = reservation_q[bank] && merge_write_i.valid;
    assign grant_init[bank]  = !reservation_q[bank] && init_write_i.valid;
    assign grant_host[bank]  = host;
    assign grant_wb[bank]    = wb;
    assign grant_scrub[bank] = scrub;

    // Port drive
    always_comb begin
      ce    = host || wb || scrub;
      we    = wb || (host && head.op == OpWrite);
      addr  = head_index;
      wdata = head_code ^ inject_mask;
      if (reservation_q[bank]) begin
        ce    = merge_write_i.valid;
        we    = 1'b1;
        addr  = index_t'(merge_write_i.index);
        wdata = merge_code_i;
      end else if (init_write_i.valid) begin
        ce    = 1'b1;
        we    = 1'b1;
        addr  = index_t'(init_write_i.index);
        wdata = wwk_secded_pkg::HsiaoZero;
      end else if (wb) begin
        addr  = wb_index[bank];
        wdata = wb_code[bank];
      end else if (scrub) begin
        addr = index_of(scrub_req_i.addr);
      end
    end

    assign bank_ce_o[bank]    = ce;
    assign bank_we_o[bank]    = we;
    assign bank_addr_o[bank]  = addr;
    assign bank_wdata_o[bank] = wdata;
  end

  // An access past the memory uses no port and issues once a response slot is free.
  assign issue = input_q.valid[0] && slot_free_i && (head.op == OpRange || |grant_host);
  assign slot_take_o = issue;
  assign scrub_gnt_o = |grant_scrub;

  // STAGE REGISTERS
  typedef struct packed {
    logic       valid;
    word_addr_t addr;
  } scrub_held_t;

  stage_t            host_stage_d;
  scrub_held_t       scrub_stage_q;
  scrub_held_t       scrub_stage_d;
  code_t             held_code_q;  // not reset
  logic        [1:0] host_stage_err;
  logic        [1:0] scrub_stage_err;

  assign host_stage_d  = '{valid: issue, access : head};
  assign scrub_stage_d = '{valid: scrub_gnt_o, addr: word_addr_t'(scrub_req_i.addr)};

  wwk_tmr_reg #(
      .Width    ($bits(stage_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_host_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (host_stage_d),
      .q_o       (host_stage_q),
      .disagree_o(host_stage_err)
  );

  wwk_tmr_reg #(
      .Width    ($bits(scrub_held_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_scrub_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (scrub_stage_d),
      .q_o       (scrub_stage_q),
      .disagree_o(scrub_stage_err)
  );

  // The held word loads in every cycle, decode reads it only while the stage is valid.
  always_ff @(posedge clk_i) begin
    held_code_q <= head_code;
  end

  assign host_stage_o = '{
          valid: host_stage_q.valid,
          access : '{
              op: host_stage_q.access.op,
              addr: stage_addr,
              strb: host_stage_q.access.strb,
              marked: host_stage_q.access.marked
          }
      };
  assign scrub_stage_o = '{valid: scrub_stage_q.valid, addr: word_addr(scrub_stage_q.addr)};
  assign held_code_o = held_code_q;

  // WRITE-BACK REGISTERS
  // A correction is judged against the register as it leaves this cycle. The register is free
  // when it is empty or its word is written or overwritten now. A correction for the word that
  // waits is dropped without a count, and one that meets a host write to its word in the same
  // cycle is counted as cancelled, because that write issued after the read.
  typedef struct packed {
    logic   valid;
    index_t index;
  } writeback_t;

  logic [Banks-1:0] wb_skip;
  logic [Banks-1:0] wb_cancel;
  logic [Banks-1:0] wb_load;
  logic [Banks-1:0] wait_ok;
  logic [Banks-1:0] wb_err_ab;
  logic [Banks-1:0] wb_err_bc;

  bank_t host_correction_bank;
  bank_t scrub_correction_bank;
  index_t host_correction_index;
  index_t scrub_correction_index;

  // A host correction can only come from a read in decode, which holds its bank's port, so the
  // stage register picks the offered word early and the late error flags only gate the load.
  logic host_stage_read;

  assign host_stage_read = host_stage_q.valid && host_stage_q.access.op == OpRead;
  assign host_correction_bank = bank_of(host_correction_i.addr);
  assign scrub_correction_bank = bank_of(scrub_correction_i.addr);
  assign host_correction_index = index_of(host_correction_i.addr);
  assign scrub_correction_index = index_of(scrub_correction_i.addr);

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    writeback_t       writeback_q;
    writeback_t       writeback_d;
    code_t            code_q;  // not reset
    wait_t            wait_q;
    wait_t            wait_d;
    logic             waited;  // ScrubStarve cycles or more
    logic             host_here;
    logic             scrub_here;
    logic             host_select;  // the host read in decode uses this bank
    logic             offered;
    index_t           offered_index;
    code_t            offered_code;
    logic             written_over;  // a host write to the waiting word issues
    logic             offer_written_over;
    logic             stays;
    logic       [1:0] writeback_err;

    assign host_here = host_correction_i.valid && host_correction_bank == bank_t'(bank);
    assign scrub_here = scrub_correction_i.valid && scrub_correction_bank == bank_t'(bank);
    assign host_select = host_stage_read && host_correction_bank == bank_t'(bank);
    assign offered_index = host_select ? host_correction_index : scrub_correction_index;
    assign offered_code = host_select ? host_correction_code_i : scrub_correction_code_i;

    assign written_over = writeback_q.valid && grant_host[bank] && head_write
        && head_index == writeback_q.index;
    assign stays = writeback_q.valid && !grant_wb[bank] && !written_over;
    assign offered = (host_here || scrub_here) && !wb_clear_i
        && !(writeback_q.valid && offered_index == writeback_q.index);
    assign offer_written_over = grant_host[bank] && head_write && head_index == offered_index;

    assign wb_skip[bank] = offered && stays;
    assign wb_load[bank] = offered && !stays && !offer_written_over;
    assign wb_cancel[bank] = wb_clear_i ? writeback_q.valid
        : written_over || (offered && !stays && offer_written_over);

    always_comb begin
      writeback_d.valid = !wb_clear_i && (stays || wb_load[bank]);
      writeback_d.index = wb_load[bank] ? offered_index : writeback_q.index;
    end

    wwk_tmr_reg #(
        .Width    ($bits(writeback_t)),
        .TmrEnable(Cfg.TmrEnable)
    ) u_writeback (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (writeback_d),
        .q_o       (writeback_q),
        .disagree_o(writeback_err)
    );

    always_ff @(posedge clk_i) begin
      if (wb_load[bank]) begin
        code_q <= offered_code;
      end
    end

    // Starvation count
    // A count that fails its check restarts from zero, which only delays a starving write-back.
    // The check is kept off the port path, because an upset that raises the count for one cycle
    // only lets the write-back go before the host once.
    assign waited = wait_q >= WaitLimit;

    assign wait_d = stays && wait_ok[bank] ? wait_q + wait_t'(!waited) : '0;

    wwk_parity_reg #(
        .Width     (WaitW),
        .TmrEnable (Cfg.TmrEnable),
        .ResetValue('0)
    ) u_wait (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (wait_d),
        .q_o   (wait_q),
        .ok_o  (wait_ok[bank])
    );

    // Write-backs are held while the init sweep stops the port, so they neither block the host
    // nor reach a word that the sweep is about to overwrite.
    assign wb_want[bank] = writeback_q.valid && !init_stop_i;
    assign wb_starving[bank] = wb_want[bank] && waited;

    assign wb_valid[bank] = writeback_q.valid;
    assign wb_index[bank] = writeback_q.index;
    assign wb_code[bank] = code_q;
    assign wb_err_ab[bank] = writeback_err[0];
    assign wb_err_bc[bank] = writeback_err[1];
  end

  // EVENTS
  always_comb begin
    wb_written_o   = '0;
    wb_skipped_o   = '0;
    wb_cancelled_o = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      wb_written_o += BankCountW'(grant_wb[bank]);
      wb_skipped_o += SkipW'(wb_skip[bank]);
      wb_cancelled_o += BankCountW'(wb_cancel[bank]);
    end
  end

  always_comb begin
    wb_pending_o            = '0;
    wb_pending_o[Banks-1:0] = wb_valid;
  end

  assign idle_o = !input_q.valid[0] && !host_stage_q.valid && !scrub_stage_q.valid
      && reservation_q == '0;

  assign parity_err_o = !(&wait_ok);
  assign tmr_err_o = input_err | reservation_err | host_stage_err | scrub_stage_err
      | {|wb_err_bc, |wb_err_ab};

  // Only the injection fields of the control registers are read here.
  (* maybe_unused *) logic unused_ctrl;
  assign unused_ctrl = ^{
          ctrl_i.scrub_enable, ctrl_i.writeback_enable, ctrl_i.scrub_period, ctrl_i.init_start
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  // Request port
  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !input_q.valid[1])
  else $error("request taken into a full input register");

  a_entries_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_q.valid[1] |-> input_q.valid[0])
  else $error("second entry filled with no head");

  a_not_ready_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_stop_i |-> !req_ready_o)
  else $error("request port ready while the init sweep stops it");

  // Host issue
  a_one_host_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_host))
  else $error("host access granted on two banks");

  a_issue_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |grant_host |-> issue && grant_host[bank_of(
      head_addr
  )])
  else $error("host grant on a bank other than the head's");

  a_issue_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_take_o |-> slot_free_i)
  else $error("host access issued without a response slot");

  a_issue_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && head.op != OpRange |-> !(stage_partial && head.addr == host_stage_q.access.addr))
  else $error("host access issued to the word of the partial write in decode");

  a_scrub_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_gnt_o |-> !(stage_partial && scrub_req_i.addr == stage_addr))
  else $error("scrub read issued to the word of the partial write in decode");

  a_scrub_grant_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_gnt_o |-> scrub_req_i.valid)
  else $error("scrub grant without a request");

  // Bank ports
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_port_check
    a_one_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {grant_merge[bank], grant_init[bank], grant_wb[bank], grant_scrub[bank], grant_host[bank]}
    ))
    else $error("two users of bank %0d in one cycle", bank);

    a_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reservation_q[bank] |-> !grant_wb[bank] && !grant_scrub[bank] && !grant_host[bank])
    else $error("reserved slot of bank %0d given away", bank);

    a_write_back_stopped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) init_stop_i |-> !grant_wb[bank])
    else $error("write-back of bank %0d written while the init sweep stops the port", bank);
  end

  a_merge_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_write_i.valid |-> $onehot(
      reservation_q
  ) && merge_write_i.index == addr_t'(index_of(
      $past(stage_addr)
  )))
  else $error("merged word written outside its reserved slot");

  a_sweep_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_write_i.valid |-> reservation_q == '0 && !merge_write_i.valid)
  else $error("init sweep met a reserved write");

  // Corrections
  a_corrections_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_correction_i.valid && scrub_correction_i.valid
      |-> bank_of(
      host_correction_i.addr
  ) != bank_of(
      scrub_correction_i.addr
  ))
  else $error("two corrections for one bank in one cycle");

  a_host_correction_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_correction_i.valid |-> host_stage_read && host_correction_i.addr == stage_addr)
  else $error("host correction without a read in decode");

  a_scrub_correction_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_correction_i.valid && host_stage_read |-> bank_of(
      scrub_correction_i.addr
  ) != bank_of(
      stage_addr
  ))
  else $error("scrub correction on the bank of the host read in decode");

  a_no_correction_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_clear_i |-> !host_correction_i.valid && !scrub_correction_i.valid)
  else $error("correction offered while the write-back registers are emptied");

  // Idle
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !slot_take_o && !merge_write_i.valid && !host_correction_i.valid
      && !scrub_correction_i.valid)
  else $error("idle with an access in flight");

  // Write-back order and starvation, tracked apart from the register logic
  // A write-back goes stale when a host write to its word issues after the read that found the
  // error, and it must then never be written. The age counts cycles since the load. A write-back
  // is written at an age of ScrubStarve + 2 at the latest, unless the init sweep stopped the port
  // or a failed check restarted its wait count.
  localparam int unsigned AgeLimit = Cfg.ScrubStarve + 2;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_wb_check
    logic        host_write_here;
    logic        port_write;  // a host or merged write seen at the bank port
    logic        stale_q;
    logic        overwritten_q;
    logic        stopped_q;  // init stop or count restart since the load
    int unsigned age_q;
    int unsigned starved_q;

    assign host_write_here = grant_host[bank] && head_write;
    assign port_write = bank_ce_o[bank] && bank_we_o[bank] && !grant_wb[bank] && !init_write_i.valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stale_q       <= 1'b0;
        overwritten_q <= 1'b0;
        stopped_q     <= 1'b0;
        age_q         <= 0;
        starved_q     <= 0;
      end else begin
        if (wb_load[bank]) begin
          stale_q       <= host_write_here && head_index == gen_bank[bank].offered_index;
          overwritten_q <= port_write && bank_addr_o[bank] == gen_bank[bank].offered_index;
          stopped_q     <= init_stop_i || !wait_ok[bank];
          age_q         <= 0;
        end else begin
          stale_q <= stale_q || (wb_valid[bank] && host_write_here && head_index == wb_index[bank]);
          overwritten_q <= overwritten_q
              || (wb_valid[bank] && port_write && bank_addr_o[bank] == wb_index[bank]);
          stopped_q <= stopped_q || init_stop_i || !wait_ok[bank];
          age_q <= age_q + 1;
        end
        starved_q <= wb_starving[bank] && !grant_wb[bank] ? starved_q + 1 : 0;
      end
    end

    a_wb_not_stale :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_wb[bank] |-> !stale_q)
    else $error("bank %0d write-back written after a younger host write to its word", bank);

    // The same rule seen at the port, apart from the issue logic: no write but the sweep may reach
    // the word between the decode of the read and the write-back.
    a_wb_not_overwritten :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_wb[bank] |-> !overwritten_q)
    else $error("bank %0d write-back written over a newer word", bank);

    a_wb_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wb_valid[bank] && !stopped_q && !init_stop_i && wait_ok[bank] |-> age_q <= AgeLimit)
    else $error("bank %0d write-back waited past ScrubStarve + 3 cycles", bank);

    a_wb_starving_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wb_starving[bank] && !grant_wb[bank] |-> starved_q < 2)
    else $error("starving write-back of bank %0d passed over three times", bank);
  end

  // A starving scrub read is held at most by two reserved slots and one starving write-back.
  int unsigned scrub_starved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_starved_q <= 0;
    end else if (scrub_req_i.valid && scrub_req_i.starving && !scrub_gnt_o) begin
      scrub_starved_q <= scrub_starved_q + 1;
    end else begin
      scrub_starved_q <= 0;
    end
  end

  a_scrub_starving_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_req_i.valid && scrub_req_i.starving && !scrub_gnt_o |-> scrub_starved_q < 3)
  else $error("starving scrub read passed over four times");
`endif

endmodule

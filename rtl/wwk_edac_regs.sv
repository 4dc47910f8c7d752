// Registers of the EDAC controller: APB4 slave, control, counters, error log and the interrupt.
module wwk_edac_regs
  import wwk_edac_pkg::*;
#(
    parameter edac_cfg_t Cfg       = wwk_edac_pkg::DefaultCfg,
    parameter type       apb_req_t = wwk_edac_pkg::apb_req_t,
    parameter type       apb_rsp_t = wwk_edac_pkg::apb_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // APB
    input  apb_req_t     apb_req_i,
    output apb_rsp_t     apb_rsp_o,
    // DATAPATH
    output edac_ctrl_t   ctrl_o,
    input  edac_status_t status_i,
    input  edac_event_t  event_i,
    output logic         irq_o
);

  // ACCESS WIDTHS
  localparam int unsigned OffsetW = 12;
  localparam int unsigned WordW = OffsetW - 2;
  localparam int unsigned RegW = 32;
  localparam int unsigned LaneW = RegW / 8;

  typedef logic [WordW-1:0] word_t;
  typedef logic [RegW-1:0] reg_t;
  typedef logic [CountW-1:0] count_t;

  // REGISTER WORDS
  localparam word_t RegId = word_t'(12'h000 >> 2);
  localparam word_t RegCtrl = word_t'(12'h004 >> 2);
  localparam word_t RegStatus = word_t'(12'h008 >> 2);
  localparam word_t RegBuild = word_t'(12'h00C >> 2);
  localparam word_t RegScrubPeriod = word_t'(12'h010 >> 2);
  localparam word_t RegScrubPosition = word_t'(12'h014 >> 2);
  localparam word_t RegErrorLog = word_t'(12'h018 >> 2);
  localparam word_t RegInjectData = word_t'(12'h01C >> 2);
  localparam word_t RegInjectCheck = word_t'(12'h020 >> 2);
  localparam word_t RegInjectArm = word_t'(12'h024 >> 2);
  localparam word_t RegIrqStatus = word_t'(12'h028 >> 2);
  localparam word_t RegIrqEnable = word_t'(12'h02C >> 2);
  localparam word_t RegCounterFirst = word_t'(12'h040 >> 2);  // SWEEPS

  localparam reg_t IdValue = 32'h5745_4301;

  // FIELDS
  localparam int unsigned CtrlScrubEnable = 0;
  localparam int unsigned CtrlWritebackEnable = 1;
  localparam int unsigned CtrlInitStart = 8;
  localparam int unsigned CtrlW = 2;  // stored bits, INIT_START reads 0
  localparam logic [CtrlW-1:0] CtrlReset = '1;
  localparam logic [PeriodW-1:0] ScrubPeriodReset = PeriodW'(Cfg.ScrubPeriodReset);
  localparam int unsigned LogValid = 31;
  localparam int unsigned LogClearLane = LogValid / 8;

  // COUNTERS, IN ADDRESS ORDER FROM SWEEPS
  typedef enum int unsigned {
    CountSweeps = 0,
    CountCorrectedHost = 1,
    CountCorrectedScrub = 2,
    CountUncorrectable = 3,
    CountWbWritten = 4,
    CountWbSkipped = 5,
    CountWbCancelled = 6,
    CountParity = 7,
    CountDisagree0 = 8,
    CountDisagree1 = 9,
    CountDisagree2 = 10
  } counter_e;

  localparam int unsigned NumCounters = 11;
  localparam word_t RegCounterLast = RegCounterFirst + word_t'(NumCounters - 1);
  localparam int unsigned StepW = BankCountW;
  localparam int unsigned NumTmr = 4;

  typedef logic [StepW-1:0] step_t;

  // Largest count of events in one cycle
  function automatic int unsigned max_step(int unsigned counter);
    case (counter)
      CountUncorrectable: return 2;  // host access and scrub read
      CountWbSkipped: return 2;
      CountWbWritten: return Cfg.Banks;
      CountWbCancelled: return Cfg.Banks;
      default: return 1;
    endcase
  endfunction

  logic  [ NumTmr-1:0][1:0] tmr_pairs;
  logic  [        1:0]      own_pairs;

  // APB ACCESS
  logic                     access;
  logic                     access_write;
  logic  [OffsetW-1:0]      access_addr;
  reg_t                     access_wdata;
  logic  [  LaneW-1:0]      access_strb;
  logic                     write;
  word_t                    word;
  reg_t                     write_mask;
  reg_t                     write_ones;

  assign write = access && access_write;
  assign word  = access_addr[OffsetW-1:2];

  always_comb begin
    for (int bit_index = 0; bit_index < RegW; bit_index++) begin
      write_mask[bit_index] = access_strb[bit_index/8];
    end
  end

  assign write_ones = access_wdata & write_mask;

  // The byte offset reaches no register.
  (* maybe_unused *) logic unused_offset;
  assign unused_offset = ^access_addr[1:0];

  // DECODE
  logic is_counter;
  logic mapped;
  logic clear_write;

  assign is_counter  = word >= RegCounterFirst && word <= RegCounterLast;
  assign mapped      = word <= RegIrqEnable || is_counter;
  assign clear_write = write && |access_strb;

  // CONTROL REGISTERS
  logic   [  CtrlW-1:0] ctrl_q;
  logic   [  CtrlW-1:0] ctrl_d;
  logic                 ctrl_ok;
  logic   [PeriodW-1:0] scrub_period_q;
  logic   [PeriodW-1:0] scrub_period_d;
  logic                 scrub_period_ok;
  logic                 inject_arm_q;
  logic                 inject_arm_d;
  logic   [   IrqW-1:0] irq_enable_q;
  logic   [   IrqW-1:0] irq_enable_d;
  data_t                inject_data_q;
  data_t                inject_data_d;
  check_t               inject_check_q;
  check_t               inject_check_d;
  logic                 init_start;

  // A failed check reloads the reset value, which keeps the scrubber and write-backs running.
  always_comb begin
    ctrl_d = ctrl_ok ? ctrl_q : CtrlReset;
    scrub_period_d = scrub_period_ok ? scrub_period_q : ScrubPeriodReset;
    inject_arm_d = inject_arm_q;
    irq_enable_d = irq_enable_q;
    inject_data_d = inject_data_q;
    inject_check_d = inject_check_q;

    if (write) begin
      case (word)
        RegCtrl: begin
          ctrl_d = (ctrl_d & ~write_mask[CtrlW-1:0]) | write_ones[CtrlW-1:0];
        end
        RegScrubPeriod: begin
          scrub_period_d = (scrub_period_d & ~write_mask[PeriodW-1:0]) | write_ones[PeriodW-1:0];
        end
        RegInjectData: begin
          inject_data_d = (inject_data_q & ~write_mask[DataW-1:0]) | write_ones[DataW-1:0];
        end
        RegInjectCheck: begin
          inject_check_d = (inject_check_q & ~write_mask[CheckW-1:0]) | write_ones[CheckW-1:0];
        end
        RegInjectArm: begin
          if (access_strb[0]) begin
            inject_arm_d = access_wdata[0];
          end
        end
        RegIrqEnable: begin
          irq_enable_d = (irq_enable_q & ~write_mask[IrqW-1:0]) | write_ones[IrqW-1:0];
        end
        default: ;
      endcase
    end

    // The marked write was taken at this edge, so a write of INJECT_ARM in the same cycle
    // is overtaken and the arm is spent.
    if (event_i.inject_taken) begin
      inject_arm_d = 1'b0;
    end
  end

  // A start is decoded from the setup cycle itself, so that the request port closes in the next
  // cycle.
  assign init_start = write && word == RegCtrl && write_ones[CtrlInitStart];

  // SCRUB_EN, WB_EN and SCRUB_PERIOD only decide when words are read and repaired, so an upset
  // there cannot write a wrong word. They are checked by parity rather than voted.
  wwk_parity_reg #(
      .Width     (CtrlW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(CtrlReset)
  ) u_ctrl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ctrl_d),
      .q_o   (ctrl_q),
      .ok_o  (ctrl_ok)
  );

  wwk_parity_reg #(
      .Width     (PeriodW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(ScrubPeriodReset)
  ) u_scrub_period (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (scrub_period_d),
      .q_o   (scrub_period_q),
      .ok_o  (scrub_period_ok)
  );

  wwk_tmr_reg #(
      .Width     (1),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(1'b0)
  ) u_inject_arm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (inject_arm_d),
      .q_o       (inject_arm_q),
      .disagree_o(tmr_pairs[0])
  );

  wwk_tmr_reg #(
      .Width     (IrqW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue('0)
  ) u_irq_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (irq_enable_d),
      .q_o       (irq_enable_q),
      .disagree_o(tmr_pairs[1])
  );

  // INJECTION MASKS
  // The masks only shape the error of the one marked word, which is wrong by intent, so they
  // stay in plain flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_data_q  <= '0;
      inject_check_q <= '0;
    end else begin
      inject_data_q  <= inject_data_d;
      inject_check_q <= inject_check_d;
    end
  end

  // CONTROL OUTPUTS
  assign ctrl_o = '{
          scrub_enable: ctrl_q[CtrlScrubEnable],
          writeback_enable: ctrl_q[CtrlWritebackEnable],
          scrub_period: scrub_period_q,
          init_start: init_start,
          inject_armed: inject_arm_q,
          inject_data: inject_data_q,
          inject_check: inject_check_q
      };

  // FAULT EVENTS
  // The replica pairs of the other units are registered on entry, and this module's own pairs
  // join them there, so counting and the interrupt see them one cycle late. The odd replica is
  // named once for the block, which is exact under a single upset.
  logic [1:0] tmr_pairs_q;
  logic [2:0] disagree;
  logic       parity_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_pairs_q <= '0;
    end else begin
      tmr_pairs_q <= event_i.tmr_err | own_pairs;
    end
  end

  assign disagree[0] = tmr_pairs_q[0] && !tmr_pairs_q[1];
  assign disagree[1] = tmr_pairs_q[0] && tmr_pairs_q[1];
  assign disagree[2] = !tmr_pairs_q[0] && tmr_pairs_q[1];
  assign parity_err  = event_i.parity_err || !ctrl_ok || !scrub_period_ok;

  // MEMORY ERRORS
  error_report_t host_error;
  error_report_t scrub_error;
  logic          host_single;
  logic          host_double;
  logic          scrub_single;
  logic          scrub_double;
  logic          host_logged;
  logic          scrub_logged;

  assign host_error   = event_i.host_error;
  assign scrub_error  = event_i.scrub_error;
  assign host_single  = host_error.valid && !host_error.double_error;
  assign host_double  = host_error.valid && host_error.double_error;
  assign scrub_single = scrub_error.valid && !scrub_error.double_error;
  assign scrub_double = scrub_error.valid && scrub_error.double_error;

  // A partial write logs only a double error, and the scrubber only a double error.
  assign host_logged  = host_double || (host_single && !host_error.partial);
  assign scrub_logged = scrub_double;

  // A scrub read is never a partial write.
  (* maybe_unused *) logic unused_scrub_partial;
  assign unused_scrub_partial = scrub_error.partial;

  // COUNTERS
  // Counters are data and stay in plain flops.
  step_t  [NumCounters-1:0] count_step;
  logic   [NumCounters-1:0] count_clear;
  count_t [NumCounters-1:0] count_q;

  always_comb begin
    count_step = '0;
    count_step[CountSweeps] = step_t'(event_i.sweep_done);
    count_step[CountCorrectedHost] = step_t'(host_single);
    count_step[CountCorrectedScrub] = step_t'(scrub_single);
    count_step[CountUncorrectable] = step_t'(host_double) + step_t'(scrub_double);
    count_step[CountWbWritten] = step_t'(event_i.wb_written);
    count_step[CountWbSkipped] = step_t'(event_i.wb_skipped);
    count_step[CountWbCancelled] = step_t'(event_i.wb_cancelled);
    count_step[CountParity] = step_t'(parity_err);
    count_step[CountDisagree0] = step_t'(disagree[0]);
    count_step[CountDisagree1] = step_t'(disagree[1]);
    count_step[CountDisagree2] = step_t'(disagree[2]);
  end

  // The DISAGREE counters share one adder, because at most one of them moves in a cycle.
  count_t            disagree_count;
  logic   [CountW:0] disagree_sum;
  count_t            disagree_stepped;

  always_comb begin
    case (tmr_pairs_q)
      2'b01:   disagree_count = count_q[CountDisagree0];
      2'b11:   disagree_count = count_q[CountDisagree1];
      default: disagree_count = count_q[CountDisagree2];
    endcase
  end

  assign disagree_sum = {1'b0, disagree_count} + (CountW + 1)'(1);
  assign disagree_stepped = disagree_sum[CountW] ? '1 : disagree_sum[CountW-1:0];

  // Every possible sum is formed from the flops alone and the step only selects one, because the
  // error reports arrive from the decoders late in the cycle. A clear that meets an event leaves
  // the event's count, so the event is not lost.
  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter
    localparam int unsigned MaxStep = max_step(counter);

    count_t [MaxStep:1] stepped;
    count_t             count_d;

    if (counter >= CountDisagree0) begin : gen_shared_sum
      assign stepped[1] = disagree_stepped;
    end else begin : gen_own_sum
      for (genvar step = 1; step <= MaxStep; step++) begin : gen_sum
        logic [CountW:0] sum;

        assign sum = {1'b0, count_q[counter]} + (CountW + 1)'(step);
        assign stepped[step] = sum[CountW] ? '1 : sum[CountW-1:0];
      end
    end

    always_comb begin
      count_d = count_q[counter];
      for (int unsigned step = 1; step <= MaxStep; step++) begin
        if (int'(count_step[counter]) >= step) begin
          count_d = stepped[step];
        end
      end
    end

    assign count_clear[counter] = clear_write && word == RegCounterFirst + word_t'(counter);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if (count_clear[counter]) begin
        count_q[counter] <= count_t'(count_step[counter]);
      end else begin
        count_q[counter] <= count_d;
      end
    end
  end

  // ERROR LOG
  // The log is data for software and stays in plain flops. A clear goes before the cycle's
  // errors, and the host goes before the scrubber.
  typedef struct packed {
    logic  valid;
    logic  partial;
    logic  scrub;
    logic  double_error;
    addr_t addr;
  } error_log_t;

  error_log_t error_log_q;
  error_log_t error_log_d;
  logic       error_log_clear;

  assign error_log_clear = write && word == RegErrorLog && access_strb[LogClearLane] &&
      access_wdata[LogValid];

  always_comb begin
    error_log_d = error_log_clear ? '0 : error_log_q;
    if (!error_log_d.valid) begin
      if (host_logged) begin
        error_log_d = '{
            valid: 1'b1,
            partial: host_error.partial,
            scrub: 1'b0,
            double_error: host_error.double_error,
            addr: host_error.addr
        };
      end else if (scrub_logged) begin
        error_log_d = '{
            valid: 1'b1,
            partial: 1'b0,
            scrub: 1'b1,
            double_error: 1'b1,
            addr: scrub_error.addr
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_log_q <= '0;
    end else begin
      error_log_q <= error_log_d;
    end
  end

  // INTERRUPT
  // The pending causes and the output decide whether software is called, so both are voted.
  typedef struct packed {
    logic [IrqW-1:0] status;
    logic            irq;
  } irq_t;

  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  irq_t            irq_q;
  irq_t            irq_d;

  always_comb begin
    irq_set                   = '0;
    irq_set[IrqDisagree]      = |disagree;
    irq_set[IrqParity]        = parity_err;
    irq_set[IrqCorrected]     = host_single && !host_error.partial;
    irq_set[IrqUncorrectable] = host_double || scrub_double;
    irq_set[IrqInitDone]      = event_i.init_done;
  end

  assign irq_clear = write && word == RegIrqStatus ? write_ones[IrqW-1:0] : '0;
  assign irq_d = '{
          status: (irq_q.status & ~irq_clear) | irq_set,
          irq: |(irq_q.status & irq_enable_q)
      };

  wwk_tmr_reg #(
      .Width     ($bits(irq_t)),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue('0)
  ) u_irq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (irq_d),
      .q_o       (irq_q),
      .disagree_o(tmr_pairs[2])
  );

  assign irq_o = irq_q.irq;

  // READ MULTIPLEXER
  logic [MaxBanks-1:0] bank_present;
  logic [MaxBanks-1:0] wb_pending;
  reg_t                build_word;
  reg_t                read_word;

  always_comb begin
    for (int unsigned bank = 0; bank < MaxBanks; bank++) begin
      bank_present[bank] = bank < Cfg.Banks;
    end
  end

  assign wb_pending = status_i.wb_pending & bank_present;
  assign build_word = {
    7'b0, Cfg.TmrEnable, 8'(Cfg.ScrubStarve), 8'($clog2(Cfg.BankWords)), 8'(Cfg.Banks)
  };

  always_comb begin
    read_word = '0;
    case (word)
      RegId: read_word = IdValue;
      RegCtrl: read_word = RegW'(ctrl_q);
      RegStatus: read_word = RegW'({wb_pending, 2'b0, error_log_q.valid, status_i.init_busy});
      RegBuild: read_word = build_word;
      RegScrubPeriod: read_word = RegW'(scrub_period_q);
      RegScrubPosition: read_word = RegW'(status_i.scrub_position);
      RegErrorLog: begin
        read_word = {
          error_log_q.valid,
          12'b0,
          error_log_q.partial,
          error_log_q.scrub,
          error_log_q.double_error,
          error_log_q.addr
        };
      end
      RegInjectData: read_word = inject_data_q;
      RegInjectCheck: read_word = RegW'(inject_check_q);
      RegInjectArm: read_word = RegW'(inject_arm_q);
      RegIrqStatus: read_word = RegW'(irq_q.status);
      RegIrqEnable: read_word = RegW'(irq_enable_q);
      default: begin
        for (int unsigned counter = 0; counter < NumCounters; counter++) begin
          if (word == RegCounterFirst + word_t'(counter)) begin
            read_word = RegW'(count_q[counter]);
          end
        end
      end
    endcase
  end

  // APB FRONT END
  // Every access is answered in the cycle it is offered, so a transfer is performed in its setup
  // cycle.
  wwk_apb_slave #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .TmrEnable(Cfg.TmrEnable),
      .AddrW    (OffsetW),
      .DataW    (RegW),
      .StrbW    (LaneW)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .valid_o  (access),
      .write_o  (access_write),
      .addr_o   (access_addr),
      .wdata_o  (access_wdata),
      .strb_o   (access_strb),
      .done_i   (access),
      .rdata_i  (mapped ? read_word : '0),
      .error_i  (!mapped),
      .tmr_err_o(tmr_pairs[3])
  );

  always_comb begin
    own_pairs = '0;
    for (int unsigned index = 0; index < NumTmr; index++) begin
      own_pairs |= tmr_pairs[index];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.Banks == 1 || Cfg.Banks == 2 || Cfg.Banks == 4)
    else $fatal(1, "Banks must be 1, 2 or 4");
    assert (Cfg.BankWords >= 2 && 2 ** $clog2(
        Cfg.BankWords
    ) == Cfg.BankWords && Cfg.Banks * Cfg.BankWords <= 2 ** AddrW)
    else $fatal(1, "BankWords must be a power of two and the memory must fit the address");
    assert (Cfg.ScrubStarve < 2 ** 8)
    else $fatal(1, "ScrubStarve must fit BUILD");
    assert (Cfg.ScrubPeriodReset < 2 ** PeriodW)
    else $fatal(1, "ScrubPeriodReset must fit SCRUB_PERIOD");
  end

  // APB timing
  first_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_rsp_o.pready)
  else $error("transfer not answered in its first access cycle");

  reset_ready_a :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !apb_rsp_o.pready && !irq_o)
  else $error("PREADY or interrupt in reset");

  // Events from the datapath
  event_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(event_i.wb_written) <= Cfg.Banks && int'(event_i.wb_cancelled) <= Cfg.Banks &&
      int'(event_i.wb_skipped) <= 2)
  else $error("more write-back events in one cycle than there are banks");

  // Parity reload: the reset value, with the lanes of a write in the same cycle on top
  logic [  CtrlW-1:0] ctrl_reloaded;
  logic [PeriodW-1:0] scrub_period_reloaded;

  always_comb begin
    ctrl_reloaded = CtrlReset;
    scrub_period_reloaded = ScrubPeriodReset;
    for (int unsigned index = 0; index < PeriodW; index++) begin
      if (write && word == RegScrubPeriod && access_strb[index/8]) begin
        scrub_period_reloaded[index] = access_wdata[index];
      end
      if (index < CtrlW && write && word == RegCtrl && access_strb[index/8]) begin
        ctrl_reloaded[index] = access_wdata[index];
      end
    end
  end

  // A second upset in the next cycle fails the check again, so it is left out.
  ctrl_reload_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_ok |=> !ctrl_ok || ctrl_q == $past(
      ctrl_reloaded
  ))
  else $error("CTRL kept an upset value after its failed check");

  scrub_period_reload_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scrub_period_ok |=> !scrub_period_ok || scrub_period_q == $past(
      scrub_period_reloaded
  ))
  else $error("SCRUB_PERIOD kept an upset value after its failed check");

  disagree_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(disagree))
  else $error("two DISAGREE counters step in one cycle");

  // Control
  init_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_start |=> !init_start)
  else $error("INIT_START longer than one cycle");

  inject_spent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_i.inject_taken |=> !inject_arm_q)
  else $error("injection still armed after the marked write");

  // Counters, log and interrupt
  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_step[counter]) <= max_step(
        counter
    ))
    else $error("counter %0d stepped past its sums", counter);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[counter] == '1 && !count_clear[counter] |=> count_q[counter] == '1)
    else $error("counter %0d wrapped", counter);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_clear[counter] |=> count_q[counter] == count_t'($past(
        count_step[counter]
    )))
    else $error("counter %0d clear lost its event", counter);
  end

  log_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      error_log_q.valid && !error_log_clear |=> $stable(
      error_log_q
  ))
  else $error("error log overwritten while valid");

  log_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (host_logged || scrub_logged) && (error_log_clear || !error_log_q.valid) |=>
      error_log_q.valid && error_log_q.scrub == !$past(
      host_logged
  ))
  else $error("logged error missing from an empty log, or the scrubber went first");

  irq_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ($past(
      irq_set
  ) & ~irq_q.status) == '0)
  else $error("interrupt cause not recorded");

  irq_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(
      |(irq_q.status & irq_enable_q)
  ))
  else $error("interrupt output does not follow status and enable");
`endif

endmodule

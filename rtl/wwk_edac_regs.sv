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
  localparam int unsigned StepW = BankCountW;
  localparam int unsigned NumTmr = 3;

  typedef logic [StepW-1:0] step_t;

  // Largest count of events in one cycle
  localparam step_t [NumCounters-1:0] MaxStep = '{
      CountUncorrectable: step_t'(2),  // host access and scrub read
      CountWbSkipped: step_t'(2),
      CountWbWritten: step_t'(Cfg.Banks),
      CountWbCancelled: step_t'(Cfg.Banks),
      default: step_t'(1)
  };

  logic  [ NumTmr-1:0][1:0] tmr_pairs;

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
  // The other units' pairs arrive through an OR tree that spans the block, and this module's own
  // pairs join them.
  logic [2:0] disagree;
  logic       parity_err;

  wwk_reg_disagree #(
      .NumPairs(NumTmr + 1)
  ) u_disagree (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .pairs_i   ({tmr_pairs, event_i.tmr_err}),
      .disagree_o(disagree)
  );

  assign parity_err = event_i.parity_err || !ctrl_ok || !scrub_period_ok;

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
  // The error reports arrive from the decoders late in the cycle, so every counter selects a sum
  // formed from its flops. The DISAGREE counters share one sum.
  localparam logic [NumCounters-1:0] SharedSum = NumCounters'(3'b111) << CountDisagree0;

  step_t  [NumCounters-1:0] count_step;
  count_t                   count_read;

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

  wwk_reg_counters #(
      .NumCounters(NumCounters),
      .CountW     (CountW),
      .StepW      (StepW),
      .WordW      (WordW),
      .FirstWord  (RegCounterFirst),
      .MaxStep    (MaxStep),
      .SharedSum  (SharedSum)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (count_step),
      .word_i (word),
      .clear_i(clear_write),
      .hit_o  (is_counter),
      .count_o(count_read)
  );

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
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;

  always_comb begin
    irq_set                   = '0;
    irq_set[IrqDisagree]      = |disagree;
    irq_set[IrqParity]        = parity_err;
    irq_set[IrqCorrected]     = host_single && !host_error.partial;
    irq_set[IrqUncorrectable] = host_double || scrub_double;
    irq_set[IrqInitDone]      = event_i.init_done;
  end

  wwk_reg_irq #(
      .Width    (IrqW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (irq_set),
      .status_write_i(write && word == RegIrqStatus),
      .enable_write_i(write && word == RegIrqEnable),
      .write_mask_i  (write_mask[IrqW-1:0]),
      .write_ones_i  (write_ones[IrqW-1:0]),
      .status_o      (irq_status),
      .enable_o      (irq_enable),
      .irq_o         (irq_o),
      .disagree_o    (tmr_pairs[1])
  );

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
      RegIrqStatus: read_word = RegW'(irq_status);
      RegIrqEnable: read_word = RegW'(irq_enable);
      default: read_word = RegW'(count_read);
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
      .tmr_err_o(tmr_pairs[2])
  );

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

  // Control
  init_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_start |=> !init_start)
  else $error("INIT_START longer than one cycle");

  inject_spent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_i.inject_taken |=> !inject_arm_q)
  else $error("injection still armed after the marked write");

  // Error log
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

`endif

endmodule

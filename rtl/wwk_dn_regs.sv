// Registers of the dual-network interface: APB4 slave, control, counters and the interrupt.
module wwk_dn_regs
  import wwk_dn_pkg::*;
#(
    parameter dn_cfg_t Cfg       = wwk_dn_pkg::DefaultCfg,
    parameter type     apb_req_t = wwk_pkg::apb_req_t,
    parameter type     apb_rsp_t = wwk_pkg::apb_rsp_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // APB
    input  apb_req_t                 apb_req_i,
    output apb_rsp_t                 apb_rsp_o,
    // DATAPATH
    output dn_ctrl_t                 ctrl_o,
    input  dn_status_t               status_i,
    input  logic       [NumNets-1:0] link_up_i,
    input  dn_event_t                event_i,
    output logic                     irq_o
);

  // ACCESS WIDTHS
  localparam int unsigned OffsetW = 12;
  localparam int unsigned WordW = OffsetW - 2;
  localparam int unsigned DataW = 32;
  localparam int unsigned FieldW = 16;  // widest writable field

  typedef logic [WordW-1:0] word_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [CountW-1:0] count_t;

  // REGISTER WORDS
  localparam word_t RegId = word_t'(12'h000 >> 2);
  localparam word_t RegCtrl = word_t'(12'h004 >> 2);
  localparam word_t RegNodeAddr = word_t'(12'h008 >> 2);
  localparam word_t RegTimeoutPrescale = word_t'(12'h00C >> 2);
  localparam word_t RegTimeoutLimit = word_t'(12'h010 >> 2);
  localparam word_t RegAgePeriod = word_t'(12'h014 >> 2);
  localparam word_t RegStatus = word_t'(12'h018 >> 2);
  localparam word_t RegBuild = word_t'(12'h01C >> 2);
  localparam word_t RegIrqStatus = word_t'(12'h020 >> 2);
  localparam word_t RegIrqEnable = word_t'(12'h024 >> 2);
  localparam word_t RegCounterFirst = word_t'(12'h040 >> 2);  // SENT_A

  localparam data_t IdValue = 32'h5744_4E01;

  // COUNTERS, IN ADDRESS ORDER FROM SENT_A
  typedef enum int unsigned {
    CountSentA = 0,
    CountSentB = 1,
    CountAbandonedA = 2,
    CountAbandonedB = 3,
    CountTxDiscarded = 4,
    CountBadA = 5,
    CountBadB = 6,
    CountCutA = 7,
    CountCutB = 8,
    CountTwins = 9,
    CountDelivered = 10,
    CountEvictions = 11,
    CountExpiries = 12,
    CountParity = 13,
    CountDisagree0 = 14,
    CountDisagree1 = 15,
    CountDisagree2 = 16
  } counter_e;

  localparam int unsigned NumCounters = 17;
  localparam int unsigned NumTmr = 8;

  localparam int unsigned AgeCountW = Cfg.AgeTickCycles > 1 ? $clog2(Cfg.AgeTickCycles) : 1;

  typedef logic [AgeCountW-1:0] age_count_t;
  typedef logic [ExpireW-1:0] step_t;

  function automatic logic [AgePeriodW-1:0] age_clamp(logic [AgePeriodW-1:0] value);
    if (value == '0) begin
      return AgePeriodW'(1);
    end
    if (int'(value) > Cfg.AgeMax) begin
      return AgePeriodW'(Cfg.AgeMax);
    end
    return value;
  endfunction

  logic [NumTmr-1:0][1:0] tmr_pairs;

  // APB ACCESS
  localparam int unsigned StrbW = DataW / 8;

  logic                access;
  logic                access_write;
  logic  [OffsetW-1:0] access_addr;
  data_t               access_wdata;
  logic  [  StrbW-1:0] access_strb;
  logic                write;
  word_t               word;
  logic  [ FieldW-1:0] write_mask;
  logic  [ FieldW-1:0] write_ones;

  assign write = access && access_write;
  assign word  = access_addr[OffsetW-1:2];

  always_comb begin
    for (int bit_index = 0; bit_index < FieldW; bit_index++) begin
      write_mask[bit_index] = access_strb[bit_index/8];
    end
  end

  assign write_ones = access_wdata[FieldW-1:0] & write_mask;

  // The byte offset and the upper half of the write data reach no register.
  (* maybe_unused *) logic unused_access;
  assign unused_access = ^{access_addr[1:0], access_wdata[DataW-1:FieldW]};

  // DECODE
  logic is_counter;
  logic mapped;
  logic clear_write;

  assign mapped = word <= RegIrqEnable || is_counter;
  assign clear_write = write && |access_strb;

  // CONTROL REGISTERS
  logic [   NumNets-1:0] net_enable_q;
  logic [   NumNets-1:0] net_enable_d;
  logic [     AddrW-1:0] node_addr_q;
  logic [     AddrW-1:0] node_addr_d;
  logic [ PrescaleW-1:0] prescale_q;
  logic [ PrescaleW-1:0] prescale_d;
  logic [  TimeoutW-1:0] timeout_limit_q;
  logic [  TimeoutW-1:0] timeout_limit_d;
  logic [AgePeriodW-1:0] age_period_q;
  logic [AgePeriodW-1:0] age_period_d;

  always_comb begin
    net_enable_d = net_enable_q;
    node_addr_d = node_addr_q;
    prescale_d = prescale_q;
    timeout_limit_d = timeout_limit_q;
    age_period_d = age_period_q;

    if (write) begin
      case (word)
        RegCtrl: begin
          net_enable_d = (net_enable_q & ~write_mask[NumNets-1:0]) | write_ones[NumNets-1:0];
        end
        RegNodeAddr: begin
          node_addr_d = (node_addr_q & ~write_mask[AddrW-1:0]) | write_ones[AddrW-1:0];
        end
        RegTimeoutPrescale: begin
          prescale_d = (prescale_q & ~write_mask[PrescaleW-1:0]) | write_ones[PrescaleW-1:0];
        end
        RegTimeoutLimit: begin
          timeout_limit_d = (timeout_limit_q & ~write_mask[TimeoutW-1:0]) |
              write_ones[TimeoutW-1:0];
        end
        RegAgePeriod: begin
          // The clamp applies to the stored byte, so a write without lane 0 keeps the value.
          if (access_strb[0]) begin
            age_period_d = age_clamp(access_wdata[AgePeriodW-1:0]);
          end
        end
        default: ;
      endcase
    end
  end

  wwk_tmr_reg #(
      .Width     (NumNets),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue('1)
  ) u_net_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (net_enable_d),
      .q_o       (net_enable_q),
      .disagree_o(tmr_pairs[0])
  );

  wwk_tmr_reg #(
      .Width     (AddrW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(AddrW'(Cfg.NodeAddrReset))
  ) u_node_addr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (node_addr_d),
      .q_o       (node_addr_q),
      .disagree_o(tmr_pairs[1])
  );

  wwk_tmr_reg #(
      .Width     (PrescaleW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(PrescaleW'(Cfg.PrescaleReset))
  ) u_prescale (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (prescale_d),
      .q_o       (prescale_q),
      .disagree_o(tmr_pairs[2])
  );

  wwk_tmr_reg #(
      .Width     (TimeoutW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(TimeoutW'(Cfg.TimeoutReset))
  ) u_timeout_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (timeout_limit_d),
      .q_o       (timeout_limit_q),
      .disagree_o(tmr_pairs[3])
  );

  wwk_tmr_reg #(
      .Width     (AgePeriodW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(AgePeriodW'(Cfg.AgeMax))
  ) u_age_period (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (age_period_d),
      .q_o       (age_period_q),
      .disagree_o(tmr_pairs[4])
  );

  // TIMEOUT PRESCALER
  // The count is rewritten every cycle, so one parity bit stands in for its replicas. A count
  // that fails its check restarts from zero without a tick, which can only delay a timeout.
  logic [PrescaleW-1:0] prescale_count_q;
  logic [PrescaleW-1:0] prescale_count_d;
  logic [  PrescaleW:0] prescale_count_next;
  logic                 prescale_count_ok;
  logic                 timeout_tick;

  assign prescale_count_next = {1'b0, prescale_count_q} + (PrescaleW + 1)'(1);

  // Comparing with >= makes a period of 0 behave as 1, and ends the current period at once
  // when the period is lowered below the count.
  assign timeout_tick = prescale_count_ok && prescale_count_next >= {1'b0, prescale_q};
  assign prescale_count_d = timeout_tick || !prescale_count_ok ? '0 :
      prescale_count_next[PrescaleW-1:0];

  wwk_parity_reg #(
      .Width     (PrescaleW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue('0)
  ) u_prescale_count (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (prescale_count_d),
      .q_o   (prescale_count_q),
      .ok_o  (prescale_count_ok)
  );

  // AGING TICK
  // The first tick comes in the AgeTickCycles-th cycle after reset. The count is voted, because
  // an early tick would free aged filter entries before their twins arrive, and a late one
  // would keep entries past the three periods that the sequence numbers allow.
  age_count_t age_count_q;
  age_count_t age_count_d;
  logic       age_tick;

  assign age_tick = age_count_q == age_count_t'(Cfg.AgeTickCycles - 1);
  assign age_count_d = age_tick ? '0 : age_count_q + age_count_t'(1);

  wwk_tmr_reg #(
      .Width    (AgeCountW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_age_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (age_count_d),
      .q_o       (age_count_q),
      .disagree_o(tmr_pairs[7])
  );

  // CONTROL OUTPUTS
  assign ctrl_o = '{
          net_enable: net_enable_q,
          node_addr: node_addr_q,
          timeout_limit: timeout_limit_q,
          timeout_tick: timeout_tick,
          age_tick: age_tick,
          age_period: age_period_q
      };

  // FAULT EVENTS
  // The other units' pairs arrive through an OR tree that spans the block, and this module's own
  // pairs join them. Parity failures count in the cycle they are seen.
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

  assign parity_err = event_i.parity_err || !prescale_count_ok;

  // COUNTERS
  // Several events arrive from input pins through the transmitter late in the cycle, so every
  // counter but EXPIRIES selects a sum formed from its flops. EXPIRIES adds the count of the
  // filter's register. The DISAGREE counters share one sum.
  localparam logic [NumCounters-1:0] AddStep = NumCounters'(1) << CountExpiries;
  localparam logic [NumCounters-1:0] SharedSum = NumCounters'(3'b111) << CountDisagree0;

  step_t  [NumCounters-1:0] count_step;
  count_t                   count_read;

  always_comb begin
    count_step = '0;
    count_step[CountSentA] = step_t'(event_i.sent[0]);
    count_step[CountSentB] = step_t'(event_i.sent[1]);
    count_step[CountAbandonedA] = step_t'(event_i.abandoned[0]);
    count_step[CountAbandonedB] = step_t'(event_i.abandoned[1]);
    count_step[CountTxDiscarded] = step_t'(event_i.tx_discarded);
    count_step[CountBadA] = step_t'(event_i.bad[0]);
    count_step[CountBadB] = step_t'(event_i.bad[1]);
    count_step[CountCutA] = step_t'(event_i.cut[0]);
    count_step[CountCutB] = step_t'(event_i.cut[1]);
    count_step[CountTwins] = step_t'(event_i.twin);
    count_step[CountDelivered] = step_t'(event_i.delivered);
    count_step[CountEvictions] = step_t'(event_i.evicted);
    count_step[CountExpiries] = event_i.expired;
    count_step[CountParity] = step_t'(parity_err);
    count_step[CountDisagree0] = step_t'(disagree[0]);
    count_step[CountDisagree1] = step_t'(disagree[1]);
    count_step[CountDisagree2] = step_t'(disagree[2]);
  end

  wwk_reg_counters #(
      .NumCounters(NumCounters),
      .CountW     (CountW),
      .StepW      (ExpireW),
      .WordW      (WordW),
      .FirstWord  (RegCounterFirst),
      .AddStep    (AddStep),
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

  // INTERRUPT
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;

  always_comb begin
    irq_set                 = '0;
    irq_set[IrqDisagree]    = |disagree;
    irq_set[IrqParity]      = parity_err;
    irq_set[IrqAbandoned]   = |event_i.abandoned;
    irq_set[IrqTxDiscarded] = event_i.tx_discarded;
    irq_set[IrqBad]         = |event_i.bad;
    irq_set[IrqCut]         = |event_i.cut;
    irq_set[IrqEvicted]     = event_i.evicted;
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
      .disagree_o    (tmr_pairs[5])
  );

  // READ MULTIPLEXER
  data_t read_word;

  always_comb begin
    read_word = '0;
    case (word)
      RegId:              read_word = IdValue;
      RegCtrl:            read_word = DataW'(net_enable_q);
      RegNodeAddr:        read_word = DataW'(node_addr_q);
      RegTimeoutPrescale: read_word = DataW'(prescale_q);
      RegTimeoutLimit:    read_word = DataW'(timeout_limit_q);
      RegAgePeriod:       read_word = DataW'(age_period_q);
      RegStatus:          read_word = DataW'({status_i.quiet, status_i.out_of_service, link_up_i});
      RegBuild:           read_word = {16'(Cfg.AgeTickCycles), 8'(Cfg.AgeMax), 7'b0, Cfg.TmrEnable};
      RegIrqStatus:       read_word = DataW'(irq_status);
      RegIrqEnable:       read_word = DataW'(irq_enable);
      default:            read_word = DataW'(count_read);
    endcase
  end

  // APB FRONT END
  // Every access is answered in the cycle it is offered, so a transfer is performed in its setup
  // cycle. An access cycle that finds no answer pending, which only an upset of PREADY can cause,
  // performs it again.
  wwk_apb_slave #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .TmrEnable(Cfg.TmrEnable),
      .AddrW    (OffsetW),
      .DataW    (DataW),
      .StrbW    (StrbW)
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
      .tmr_err_o(tmr_pairs[6])
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.AgeMax >= 1 && Cfg.AgeMax < 2 ** AgePeriodW)
    else $fatal(1, "AgeMax must fit AGE_PERIOD");
    assert (Cfg.AgeTickCycles >= 2 && Cfg.AgeTickCycles < 2 ** 16)
    else $fatal(1, "AgeTickCycles must lie in 2 to 65535 to fit BUILD");
  end

  // APB timing
  first_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_rsp_o.pready)
  else $error("transfer not answered in its first access cycle");

  reset_ready_a :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !apb_rsp_o.pready && !irq_o)
  else $error("PREADY or interrupt in reset");

  // Control values
  age_period_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_period_q == age_clamp(age_period_q))
  else $error("AGE_PERIOD outside 1 to AgeMax");

  tick_period_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_tick && prescale_q > PrescaleW'(1) && prescale_d == prescale_q |=> !timeout_tick)
  else $error("prescaler ticked twice in a row");

  age_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_tick |=> !age_tick)
  else $error("aging ticked twice in a row");
`endif

endmodule

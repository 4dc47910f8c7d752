// Scrubber of the payload EDAC controller: scrub timer, position and request, and the init sweep.
module wwk_edac_scrub
  import wwk_edac_pkg::*;
#(
    parameter edac_cfg_t Cfg = wwk_edac_pkg::DefaultCfg
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  edac_ctrl_t        ctrl_i,
    // SCRUB READ
    output scrub_req_t        scrub_req_o,
    input  logic              scrub_gnt_i,
    // INIT SWEEP
    input  logic              idle_i,
    output logic              init_stop_o,
    output init_write_t       init_write_o,
    output logic              wb_clear_o,
    // STATUS AND EVENTS
    output logic              init_busy_o,
    output addr_t             position_o,
    output logic              sweep_done_o,
    output logic              init_done_o,
    output logic              parity_err_o,
    output logic        [1:0] tmr_err_o
);

  localparam int unsigned BankBits = $clog2(Cfg.Banks);
  localparam int unsigned BankAddrW = $clog2(Cfg.BankWords);
  localparam int unsigned PositionW = BankBits + BankAddrW;
  localparam int unsigned WaitW = $clog2(Cfg.ScrubStarve + 1);

  typedef logic [BankAddrW-1:0] index_t;
  typedef logic [PositionW-1:0] position_t;
  typedef logic [PeriodW-1:0] period_t;
  typedef logic [WaitW-1:0] wait_t;

  localparam index_t IndexLast = index_t'(Cfg.BankWords - 1);
  localparam position_t PositionLast = '1;  // Banks and BankWords are powers of two
  localparam wait_t WaitLimit = wait_t'(Cfg.ScrubStarve);

  if (BankAddrW < 1 || PositionW > AddrW) begin : gen_size_check
    $error("wwk_edac_scrub: %0d banks of %0d words do not fit", Cfg.Banks, Cfg.BankWords);
  end

  // INIT STATE
  typedef enum logic [3:0] {
    InitIdle  = 4'b0001,
    InitDrain = 4'b0010,  // accesses in flight finish, the request port is stopped
    InitClear = 4'b0100,  // first sweep cycle after a drain, write-back registers emptied
    InitSweep = 4'b1000
  } init_state_e;

  typedef struct packed {
    init_state_e state;
    index_t      index;  // word of every bank written this cycle
  } init_t;

  localparam init_t InitReset = '{state: InitSweep, index: '0};

  init_t init_q;
  init_t init_d;
  logic  sweeping;
  logic  sweep_last;

  assign sweeping   = init_q.state == InitClear || init_q.state == InitSweep;
  assign sweep_last = sweeping && init_q.index == IndexLast;

  // A start while busy is ignored, also in the cycle of the last write.
  always_comb begin
    init_d = init_q;
    case (init_q.state)
      InitIdle: begin
        if (ctrl_i.init_start) begin
          init_d = '{state: InitDrain, index: '0};
        end
      end
      InitDrain: begin
        if (idle_i) begin
          init_d = '{state: InitClear, index: '0};
        end
      end
      InitClear, InitSweep: begin
        init_d.index = init_q.index + index_t'(1);
        init_d.state = sweep_last ? InitIdle : InitSweep;
      end
      default: init_d = '{state: InitIdle, index: '0};
    endcase
  end

  wwk_tmr_reg #(
      .Width     ($bits(init_t)),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(InitReset)
  ) u_init (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (init_d),
      .q_o       (init_q),
      .disagree_o(tmr_err_o)
  );

  assign init_stop_o  = init_q.state != InitIdle;
  assign init_busy_o  = init_stop_o;
  assign init_write_o = '{valid: sweeping, index: addr_t'(init_q.index)};
  assign wb_clear_o   = init_q.state == InitClear;
  assign init_done_o  = sweep_last;

  // SCRUB TIMER
  // The count is compared with >= so that a lowered period ends the current wait at once. An
  // upset of the count or the request only moves one scrub read.
  period_t             count_q;
  period_t             count_d;
  logic    [PeriodW:0] count_next;
  logic                running;
  logic                due;

  assign running = ctrl_i.scrub_enable && ctrl_i.scrub_period != '0 && !init_stop_o;
  assign count_next = {1'b0, count_q} + (PeriodW + 1)'(1);
  assign due = running && count_next >= {1'b0, ctrl_i.scrub_period};
  assign count_d = running && !due ? count_next[PeriodW-1:0] : '0;

  // REQUEST AND POSITION
  // The request is gated by the run condition so that a stop withdraws it in the cycle it takes
  // effect, and no read issues after SCRUB_EN has been cleared.
  logic      pending_q;
  logic      pending_d;
  position_t position_q;
  position_t position_d;
  logic      request;

  assign request    = pending_q && running;
  assign pending_d  = due || (request && !scrub_gnt_i);
  assign position_d = scrub_gnt_i ? position_q + position_t'(1) : position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      pending_q  <= 1'b0;
      position_q <= '0;
    end else begin
      count_q    <= count_d;
      pending_q  <= pending_d;
      position_q <= position_d;
    end
  end

  assign position_o   = addr_t'(position_q);
  assign sweep_done_o = scrub_gnt_i && position_q == PositionLast;

  // STARVATION
  // A wait count that fails its check restarts from zero, which only delays a starving read.
  wait_t wait_q;
  wait_t wait_d;
  logic  wait_ok;
  logic  waiting;

  assign waiting = request && !scrub_gnt_i;
  assign wait_d  = waiting && wait_ok ? wait_q + wait_t'(wait_q < WaitLimit) : '0;

  wwk_parity_reg #(
      .Width     (WaitW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue('0)
  ) u_scrub_wait (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (wait_d),
      .q_o   (wait_q),
      .ok_o  (wait_ok)
  );

  assign scrub_req_o = '{
          valid: request,
          addr: addr_t'(position_q),
          starving: request && wait_ok && wait_q >= WaitLimit
      };

  assign parity_err_o = !wait_ok;

  // The datapath fields of the control registers belong to other units.
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.writeback_enable, ctrl_i.inject_armed, ctrl_i.inject_data,
      ctrl_i.inject_check};

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  property sweep_step;
    @(posedge clk_i) disable iff (!rst_ni)
    sweeping && !sweep_last
    |=> init_q.state == InitSweep && init_q.index == $past(init_q.index) + index_t'(1);
  endproperty

  property clear_after_drain;
    @(posedge clk_i) disable iff (!rst_ni)
    init_q.state == InitClear |-> $past(init_q.state == InitDrain && idle_i);
  endproperty

  property drain_from_idle;
    @(posedge clk_i) disable iff (!rst_ni)
    $rose(init_q.state == InitDrain) |-> $past(init_q.state == InitIdle && ctrl_i.init_start);
  endproperty

  property request_held;
    @(posedge clk_i) disable iff (!rst_ni)
    scrub_req_o.valid && !scrub_gnt_i
    |=> (scrub_req_o.valid || !running) && $stable(scrub_req_o.addr);
  endproperty

  property position_step;
    @(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> position_q == $past(position_q) + position_t'($past(scrub_gnt_i));
  endproperty

  property period_kept;
    @(posedge clk_i) disable iff (!rst_ni)
    due && ctrl_i.scrub_period > PeriodW'(1) |=> !due || $changed(ctrl_i.scrub_period);
  endproperty
  // verilog_format: on

  // Init sweep
  a_init_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(init_q.state))
  else $error("init state %b is not one-hot", init_q.state);

  a_sweep_first_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(sweeping) |-> init_q.index == '0)
  else $error("init sweep started at word %0d", init_q.index);

  a_sweep_step :
  assert property (sweep_step)
  else $error("init sweep skipped a word or stopped before the last");

  a_sweep_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_last |=> init_q.state == InitIdle)
  else $error("init sweep ran past the last word");

  a_clear_after_drain :
  assert property (clear_after_drain)
  else $error("write-back registers emptied without a drain");

  a_drain_from_idle :
  assert property (drain_from_idle)
  else $error("init started while busy");

  a_drain_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_q.state == InitDrain && !idle_i |=> init_q.state == InitDrain)
  else $error("init sweep started with accesses in flight");

  // Scrub request
  a_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_gnt_i |-> scrub_req_o.valid)
  else $error("scrub grant without a request");

  a_request_held :
  assert property (request_held)
  else $error("scrub request dropped or moved before its grant");

  a_no_request_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_stop_o |-> !scrub_req_o.valid)
  else $error("scrub request during the init sweep");

  a_position_step :
  assert property (position_step)
  else $error("scrub position moved without a read");

  a_sweep_done_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_done_o |=> position_q == '0)
  else $error("sweep ended away from the last word");

  // Starvation flag, raised exactly when the request has waited ScrubStarve cycles
  // verilog_format: off
  property starve_after_wait;
    @(posedge clk_i) disable iff (!rst_ni)
    (waiting && wait_ok) [*Cfg.ScrubStarve] ##1 (scrub_req_o.valid && wait_ok)
    |-> scrub_req_o.starving;
  endproperty

  property starve_not_early;
    @(posedge clk_i) disable iff (!rst_ni)
    !waiting ##1 waiting |-> !scrub_req_o.starving [*Cfg.ScrubStarve];
  endproperty
  // verilog_format: on

  a_starve_after_wait :
  assert property (starve_after_wait)
  else $error("scrub read waited %0d cycles and does not starve", Cfg.ScrubStarve);

  a_starve_not_early :
  assert property (starve_not_early)
  else $error("scrub read starves before it waited %0d cycles", Cfg.ScrubStarve);

  // Timer
  a_period :
  assert property (period_kept)
  else $error("scrub timer fired twice in a row");
`endif

endmodule

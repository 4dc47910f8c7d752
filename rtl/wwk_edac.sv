// Payload EDAC controller top level: SECDED memory banks, scrubber, init sweep and registers.
module wwk_edac
  import wwk_edac_pkg::*;
#(
    parameter edac_cfg_t Cfg       = wwk_edac_pkg::DefaultCfg,
    parameter type       req_t     = wwk_edac_pkg::edac_req_t,
    parameter type       rsp_t     = wwk_edac_pkg::edac_rsp_t,
    parameter type       apb_req_t = wwk_pkg::apb_req_t,
    parameter type       apb_rsp_t = wwk_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // HOST REQUEST
    input  req_t     req_i,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    // HOST RESPONSE
    output rsp_t     rsp_o,
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    // REGISTERS
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  localparam int unsigned BankAddrW = $clog2(Cfg.BankWords);
  localparam int unsigned NumUnits = 4;  // issue, decode, scrubber, response buffer

  typedef logic [BankAddrW-1:0] bank_addr_t;

  typedef struct packed {
    logic valid;
    rsp_t rsp;
  } push_t;

  // NETS
  edac_ctrl_t                        ctrl;
  edac_status_t                      status;
  edac_event_t                       events;
  logic                              slot_free;
  logic                              slot_take;
  scrub_req_t                        scrub_req;
  logic                              scrub_gnt;
  logic                              idle;
  logic                              init_stop;
  init_write_t                       init_write;
  logic                              wb_clear;
  merge_write_t                      merge_write;
  code_t                             merge_code;
  correction_t                       host_correction;
  code_t                             host_correction_code;
  correction_t                       scrub_correction;
  code_t                             scrub_correction_code;
  host_stage_t                       host_stage;
  code_t                             held_code;
  scrub_stage_t                      scrub_stage;
  push_t                             rsp_push;
  logic         [Cfg.Banks-1:0]      bank_ce;
  logic         [Cfg.Banks-1:0]      bank_we;
  bank_addr_t   [Cfg.Banks-1:0]      bank_addr;
  code_t        [Cfg.Banks-1:0]      bank_wdata;
  code_t        [Cfg.Banks-1:0]      bank_rdata;
  logic                              issue_parity_err;
  logic                              decode_parity_err;
  logic                              scrub_parity_err;
  logic         [ NumUnits-1:0][1:0] unit_tmr_err;

  // ISSUE
  wwk_edac_issue #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_issue (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .req_i                  (req_i),
      .req_valid_i            (req_valid_i),
      .req_ready_o            (req_ready_o),
      .ctrl_i                 (ctrl),
      .slot_free_i            (slot_free),
      .slot_take_o            (slot_take),
      .scrub_req_i            (scrub_req),
      .scrub_gnt_o            (scrub_gnt),
      .init_stop_i            (init_stop),
      .init_write_i           (init_write),
      .wb_clear_i             (wb_clear),
      .idle_o                 (idle),
      .merge_write_i          (merge_write),
      .merge_code_i           (merge_code),
      .host_correction_i      (host_correction),
      .host_correction_code_i (host_correction_code),
      .scrub_correction_i     (scrub_correction),
      .scrub_correction_code_i(scrub_correction_code),
      .bank_ce_o              (bank_ce),
      .bank_we_o              (bank_we),
      .bank_addr_o            (bank_addr),
      .bank_wdata_o           (bank_wdata),
      .host_stage_o           (host_stage),
      .held_code_o            (held_code),
      .scrub_stage_o          (scrub_stage),
      .wb_pending_o           (status.wb_pending),
      .wb_written_o           (events.wb_written),
      .wb_skipped_o           (events.wb_skipped),
      .wb_cancelled_o         (events.wb_cancelled),
      .inject_taken_o         (events.inject_taken),
      .parity_err_o           (issue_parity_err),
      .tmr_err_o              (unit_tmr_err[0])
  );

  // BANKS
  for (genvar bank = 0; bank < Cfg.Banks; bank++) begin : gen_bank
    wwk_sram_sp #(
        .Words(Cfg.BankWords),
        .Width(CodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // DECODE
  wwk_edac_decode #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_decode (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ctrl_i                 (ctrl),
      .host_stage_i           (host_stage),
      .held_code_i            (held_code),
      .scrub_stage_i          (scrub_stage),
      .bank_rdata_i           (bank_rdata),
      .rsp_push_o             (rsp_push),
      .merge_write_o          (merge_write),
      .merge_code_o           (merge_code),
      .host_correction_o      (host_correction),
      .host_correction_code_o (host_correction_code),
      .scrub_correction_o     (scrub_correction),
      .scrub_correction_code_o(scrub_correction_code),
      .host_error_o           (events.host_error),
      .scrub_error_o          (events.scrub_error),
      .parity_err_o           (decode_parity_err),
      .tmr_err_o              (unit_tmr_err[1])
  );

  // SCRUBBER AND INIT SWEEP
  wwk_edac_scrub #(
      .Cfg(Cfg)
  ) u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl),
      .scrub_req_o (scrub_req),
      .scrub_gnt_i (scrub_gnt),
      .idle_i      (idle),
      .init_stop_o (init_stop),
      .init_write_o(init_write),
      .wb_clear_o  (wb_clear),
      .init_busy_o (status.init_busy),
      .position_o  (status.scrub_position),
      .sweep_done_o(events.sweep_done),
      .init_done_o (events.init_done),
      .parity_err_o(scrub_parity_err),
      .tmr_err_o   (unit_tmr_err[2])
  );

  // RESPONSE BUFFER
  wwk_edac_rsp #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rsp_push),
      .slot_take_i(slot_take),
      .slot_free_o(slot_free),
      .rsp_o      (rsp_o),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .tmr_err_o  (unit_tmr_err[3])
  );

  // FAULT EVENTS
  // The registers take the replica pairs through a register of their own, so the OR tree
  // spans the block without limiting the clock.
  always_comb begin
    events.tmr_err = '0;
    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      events.tmr_err |= unit_tmr_err[unit];
    end
  end

  assign events.parity_err = issue_parity_err || decode_parity_err || scrub_parity_err;

  // REGISTERS
  wwk_edac_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .ctrl_o   (ctrl),
      .status_i (status),
      .event_i  (events),
      .irq_o    (irq_o)
  );

  // BUILD CHECKS
  // These stop elaboration, so lint and synthesis refuse a configuration outside its ranges too.
  if (Cfg.Banks != 1 && Cfg.Banks != 2 && Cfg.Banks != 4) begin : gen_banks_check
    $error("Banks must be 1, 2 or 4, not %0d", Cfg.Banks);
  end

  if (Cfg.BankWords < 2 || (Cfg.BankWords & (Cfg.BankWords - 1)) != 0) begin : gen_words_check
    $error("BankWords must be a power of two from 2 up, not %0d", Cfg.BankWords);
  end

  if (Cfg.Banks * Cfg.BankWords > 2 ** AddrW) begin : gen_memory_check
    $error("%0d banks of %0d words exceed the word address", Cfg.Banks, Cfg.BankWords);
  end

  if (Cfg.ScrubStarve < 2 || Cfg.ScrubStarve > 255) begin : gen_starve_check
    $error("ScrubStarve must be 2 to 255, not %0d", Cfg.ScrubStarve);
  end

  if (Cfg.ScrubPeriodReset >= 2 ** PeriodW) begin : gen_period_check
    $error("ScrubPeriodReset must be below %0d, not %0d", 2 ** PeriodW, Cfg.ScrubPeriodReset);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o && !rsp_valid_o && !irq_o)
  else $error("host port handshakes in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) status.init_busy |-> !req_ready_o)
  else $error("request port ready during the init sweep");

  // verilog_format: off
  property response_held;
    @(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o);
  endproperty
  // verilog_format: on

  assert property (response_held)
  else $error("response dropped or changed before it was taken");

  for (genvar bank = 0; bank < Cfg.Banks; bank++) begin : gen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_write.valid |-> bank_ce[bank] && bank_we[bank] &&
        bank_addr[bank] == bank_addr_t'(init_write.index) &&
        bank_wdata[bank] == wwk_secded_pkg::HsiaoZero)
    else $error("bank %0d misses the init sweep write", bank);
  end
`endif

endmodule

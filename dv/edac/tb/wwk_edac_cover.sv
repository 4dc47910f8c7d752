// Cover points of the EDAC controller's test plan, on the ports and registers of the harness.
module wwk_edac_cover
  import wwk_edac_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input edac_req_t   req,
    input logic        req_valid,
    input logic        req_ready,
    input edac_rsp_t   rsp,
    input logic        rsp_valid,
    input logic        rsp_ready,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0]  apb_pstrb,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        irq
);

  localparam int unsigned Banks = DefaultCfg.Banks;
  localparam int unsigned Words = DefaultCfg.Banks * DefaultCfg.BankWords;
  localparam int unsigned Depth = 8;  // two input entries and four responses, with room
  localparam int unsigned StreamTakes = 8;

  // REGISTER OFFSETS
  localparam logic [9:0] OffCtrl = 10'h001;
  localparam logic [9:0] OffStatus = 10'h002;
  localparam logic [9:0] OffScrubPeriod = 10'h004;
  localparam logic [9:0] OffErrorLog = 10'h006;
  localparam logic [9:0] OffInjectArm = 10'h009;
  localparam logic [9:0] OffSweeps = 10'h010;
  localparam logic [9:0] OffCorrectedScrub = 10'h012;
  localparam logic [9:0] OffWbSkipped = 10'h015;
  localparam logic [9:0] OffWbCancelled = 10'h016;

  typedef enum logic [1:0] {
    KindRead,
    KindFull,
    KindPartial,
    KindPast
  } kind_e;

  // HOST TRANSFERS
  logic  req_take;
  logic  rsp_take;
  logic  in_range;
  logic  partial_take;
  logic  full_take;
  kind_e take_kind;

  assign req_take     = req_valid && req_ready;
  assign rsp_take     = rsp_valid && rsp_ready;
  assign in_range     = 32'(req.addr) < Words;
  assign partial_take = req_take && in_range && req.write && req.strb != '1;
  assign full_take    = req_take && in_range && req.write && req.strb == '1;
  assign take_kind    = !in_range ? KindPast : !req.write ? KindRead : req.strb == '1 ? KindFull : KindPartial;

  // Kinds of the requests taken and not yet answered, oldest first
  kind_e                    kinds    [Depth];
  logic  [$clog2(Depth):0]  outstanding;
  kind_e                    head_kind;

  assign head_kind = kinds[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int i = 0; i < Depth; i++) kinds[i] <= KindRead;
    end else begin
      if (rsp_take) begin
        for (int i = 0; i < Depth - 1; i++) kinds[i] <= kinds[i+1];
      end
      if (req_take) kinds[outstanding-($clog2(Depth)+1)'(rsp_take)] <= take_kind;
      outstanding <= outstanding + ($clog2(Depth)+1)'(req_take) - ($clog2(Depth)+1)'(rsp_take);
    end
  end

  // APB
  logic       apb_setup;
  logic       apb_read_done;
  logic [9:0] apb_offset;
  logic       ctrl_write;
  logic       init_start_write;
  logic       arm_write;

  assign apb_setup        = apb_psel && !apb_penable;
  assign apb_read_done    = apb_psel && apb_penable && apb_pready && !apb_pwrite;
  assign apb_offset       = apb_paddr[11:2];
  assign ctrl_write       = apb_setup && apb_pwrite && apb_offset == OffCtrl;
  assign init_start_write = ctrl_write && apb_pstrb[1] && apb_pwdata[8];
  assign arm_write        = apb_setup && apb_pwrite && apb_offset == OffInjectArm && apb_pstrb[0];

  logic [31:0] read_value;
  logic        read_counter_full;

  assign read_value        = apb_read_done ? apb_prdata : '0;
  assign read_counter_full = apb_read_done && apb_prdata[15:0] == '1;

  logic [31:0] log_read;  // ERROR_LOG as last read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_read <= '0;
    else if (apb_read_done && apb_offset == OffErrorLog) log_read <= apb_prdata;
  end

  // Scrubber and write-back enables and the injection arm, as the register writes leave them
  logic        scrub_en;
  logic        wb_en;
  logic [15:0] scrub_period;
  logic        armed;
  logic        init_started;   // a software start since reset
  logic        ready_seen;     // the request port was ready since reset, so the reset sweep ended
  logic [2:0]  wb_seen_age;    // cycles since a STATUS read showed a write-back waiting

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_en     <= 1'b1;
      wb_en        <= 1'b1;
      scrub_period <= 16'(DefaultCfg.ScrubPeriodReset);
      armed        <= 1'b0;
      init_started <= 1'b0;
      ready_seen   <= 1'b0;
      wb_seen_age  <= '1;
    end else begin
      if (ctrl_write && apb_pstrb[0]) begin
        scrub_en <= apb_pwdata[0];
        wb_en    <= apb_pwdata[1];
      end
      if (apb_setup && apb_pwrite && apb_offset == OffScrubPeriod) begin
        if (apb_pstrb[0]) scrub_period[7:0] <= apb_pwdata[7:0];
        if (apb_pstrb[1]) scrub_period[15:8] <= apb_pwdata[15:8];
      end
      if (req_take && in_range && req.write) armed <= 1'b0;
      if (arm_write) armed <= apb_pwdata[0];
      if (init_start_write) init_started <= 1'b1;
      if (req_ready) ready_seen <= 1'b1;
      if (apb_read_done && apb_offset == OffStatus && apb_prdata[7:4] != '0) wb_seen_age <= '0;
      else if (wb_seen_age != '1) wb_seen_age <= wb_seen_age + 1'b1;
    end
  end

  // Full-word stream: a take in each of the last StreamTakes cycles, none a partial write
  logic [StreamTakes-1:0] full_history;
  logic                   full_stream;
  logic                   partial_d1;
  logic                   partial_d2;
  logic [AddrW-1:0]       partial_addr_d1;
  logic [AddrW-1:0]       partial_addr_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_history    <= '0;
      partial_d1      <= 1'b0;
      partial_d2      <= 1'b0;
      partial_addr_d1 <= '0;
      partial_addr_d2 <= '0;
    end else begin
      full_history    <= {full_history[StreamTakes-2:0], req_take && in_range && !partial_take};
      partial_d1      <= partial_take;
      partial_d2      <= partial_d1;
      partial_addr_d1 <= req.addr;
      partial_addr_d2 <= partial_addr_d1;
    end
  end

  assign full_stream = &full_history;

  logic scrub_running;
  logic stream_hole;
  logic reserved_meet;

  assign scrub_running = scrub_en && scrub_period != '0;
  assign stream_hole   = full_stream && req_valid && !req_ready && rsp_ready && !init_started;
  // a request to another word of the bank whose merged write takes the port in its issue cycle
  assign reserved_meet = req_take && in_range && partial_d2 && req.addr != partial_addr_d2
                         && 32'(req.addr) % Banks == 32'(partial_addr_d2) % Banks;

  // State at the last edge before a reset, held while rst_n is low
  logic                    held_released = 1'b0;
  logic                    held_ready_seen = 1'b0;
  logic                    held_init_started = 1'b0;
  logic [$clog2(Depth):0]  held_outstanding = '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      held_released     <= 1'b1;
      held_ready_seen   <= ready_seen;
      held_init_started <= init_started;
      held_outstanding  <= outstanding;
    end
  end

  // RESPONSES
  cover_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && rsp.corrected);
  cover_error :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && rsp.error);
  cover_rsp_held :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready [* 4]);

  // REQUESTS
  cover_take_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) req_take [* 8]);
  cover_partial_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) partial_take ##1 partial_take);
  cover_past_memory :
  cover property (@(posedge clk) disable iff (!rst_n) req_take && !in_range);
  cover_port_stopped_by_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready && rsp_valid && !rsp_ready);
  cover_reserved_slot_met :
  cover property (@(posedge clk) disable iff (!rst_n) reserved_meet);

  // ERRORS BY SOURCE
  cover_read_single :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && head_kind == KindRead && rsp.corrected);
  cover_read_double :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && head_kind == KindRead && rsp.error);
  cover_partial_single :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && head_kind == KindPartial && rsp.corrected);
  cover_partial_double :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && head_kind == KindPartial && rsp.error);
  cover_scrub_single :
  cover property (@(posedge clk) disable iff (!rst_n) apb_offset == OffCorrectedScrub && read_value[15:0] != '0);
  cover_scrub_double :
  cover property (@(posedge clk) disable iff (!rst_n)
                  log_read[31] && log_read[17] && log_read[16]);

  // WRITE-BACKS AND STARVATION
  cover_wb_cancelled_by_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  apb_offset == OffWbCancelled && read_value[15:0] != '0 && !init_started);
  cover_wb_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_offset == OffWbSkipped && read_value[15:0] != '0);
  cover_wb_starved_in_stream :
  cover property (@(posedge clk) disable iff (!rst_n) stream_hole && !scrub_running);
  cover_scrub_starved_in_stream :
  cover property (@(posedge clk) disable iff (!rst_n) stream_hole && scrub_running && !wb_en);

  // INIT SWEEP AND INJECTION
  cover_init_start_wb_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) init_start_write && wb_seen_age != '1);
  cover_init_start_mid_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) init_start_write && outstanding > ($clog2(Depth)+1)'(RspDepth));
  cover_inject_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_take && armed);
  cover_inject_partial :
  cover property (@(posedge clk) disable iff (!rst_n) partial_take && armed);

  // RESETS
  // More responses owed than the buffer holds means a request still waits to issue, so an
  // init start is still draining.
  cover_reset_idle :
  cover property (@(posedge clk) !rst_n && held_ready_seen && !held_init_started && held_outstanding == '0);
  cover_reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && held_ready_seen && !held_init_started && held_outstanding != '0);
  cover_reset_in_sweep :
  cover property (@(posedge clk) !rst_n && held_released && !held_ready_seen);
  cover_reset_in_drain :
  cover property (@(posedge clk)
                  !rst_n && held_init_started && held_outstanding > ($clog2(Depth)+1)'(RspDepth));

  // COUNTERS SATURATED
  cover_sweeps_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd0);
  cover_corrected_host_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd1);
  cover_corrected_scrub_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd2);
  cover_uncorrectable_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd3);
  cover_wb_written_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd4);
  cover_wb_skipped_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd5);
  cover_wb_cancelled_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd6);
  cover_parity_errors_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd7);
`ifndef WWK_TMR_OFF
  // Without TMR no register has replicas, so the DISAGREE counters stay 0.
  cover_disagree_0_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd8);
  cover_disagree_1_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd9);
  cover_disagree_2_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) read_counter_full && apb_offset == OffSweeps + 10'd10);
`endif

  // INTERRUPT
  cover_apb_write_with_take :
  cover property (@(posedge clk) disable iff (!rst_n) apb_setup && apb_pwrite && req_take);
  cover_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

endmodule

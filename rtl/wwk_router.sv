// Wewak-RTR top level: 16 link ports and the configuration port around one wormhole core.
module wwk_router
  import wwk_pkg::*;
#(
    parameter cfg_t Cfg          = DefaultCfg,
    parameter type  apb_req_t    = wwk_pkg::apb_req_t,
    parameter type  apb_rsp_t    = wwk_pkg::apb_rsp_t,
    parameter type  lookup_req_t = wwk_pkg::lookup_req_t,
    parameter type  lookup_rsp_t = wwk_pkg::lookup_rsp_t,
    parameter type  table_req_t  = wwk_pkg::table_req_t,
    parameter type  table_rsp_t  = wwk_pkg::table_rsp_t,
    parameter type  alloc_req_t  = wwk_pkg::alloc_req_t,
    parameter type  alloc_rsp_t  = wwk_pkg::alloc_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // RECEIVE FROM CODECS
    input  char_t    [NumLinks:1]                rx_char_i,
    input  logic     [NumLinks:1]                rx_valid_i,
    output logic     [NumLinks:1]                rx_ready_o,
    // TRANSMIT TO CODECS
    output char_t    [NumLinks:1]                tx_char_o,
    output logic     [NumLinks:1]                tx_valid_o,
    input  logic     [NumLinks:1]                tx_ready_i,
    // LINK STATE
    input  logic     [NumLinks:1]                link_up_i,
    input  logic     [NumLinks:1]                link_err_i,
    // TIME-CODES
    input  logic     [NumLinks:1]                tc_valid_i,
    input  logic     [NumLinks:1][TimecodeW-1:0] tc_code_i,
    output logic     [NumLinks:1]                tc_valid_o,
    output logic     [NumLinks:1][TimecodeW-1:0] tc_code_o,
    // HOST
    input  apb_req_t                             apb_req_i,
    output apb_rsp_t                             apb_rsp_o,
    output logic                                 irq_o
);

  localparam int unsigned NumUnits = 7;

  // PORT-INDEXED VIEWS
  char_t         [   NumPorts-1:0]            in_char;
  logic          [   NumPorts-1:0]            in_valid;
  logic          [   NumPorts-1:0]            in_ready;
  logic          [   NumPorts-1:0]            in_link_up;
  logic          [   NumPorts-1:0]            in_link_err;
  logic          [   NumPorts-1:0]            link_usable;
  char_t         [   NumPorts-1:0]            out_char;
  logic          [   NumPorts-1:0]            out_valid;
  logic          [   NumPorts-1:0]            out_ready;

  // CORE NETS
  ctrl_t                                      ctrl;
  lookup_req_t   [   NumPorts-1:0]            lookup_req;
  logic          [   NumPorts-1:0]            lookup_gnt;
  lookup_rsp_t                                lookup_rsp;
  table_req_t                                 table_req;
  table_rsp_t                                 table_rsp;
  logic                                       table_ready;
  alloc_req_t    [   NumPorts-1:0]            alloc_req;
  alloc_rsp_t    [   NumPorts-1:0]            alloc_rsp;
  char_t         [   NumPorts-1:0]            fwd_char;
  logic          [   NumPorts-1:0]            fwd_valid;
  logic          [   NumPorts-1:0]            fwd_abandon;
  char_t         [   NumPorts-1:0]            wr_char;
  logic          [   NumPorts-1:0]            wr_valid;
  logic          [   NumPorts-1:0]            wr_abandon;
  logic          [   NumPorts-1:0]            out_room;
  logic          [   NumPorts-1:0]            in_owned;
  logic          [   NumPorts-1:0]            in_room;
  logic          [   NumPorts-1:0]            out_owned;
  logic          [   NumPorts-1:0]            out_closing;
  logic          [   NumPorts-1:0][PortW-1:0] out_owner;
  logic          [   NumPorts-1:0]            out_release;
  logic          [   NumPorts-1:0]            out_close;
  logic          [   NumPorts-1:0]            timeout_event;
  logic          [   NumPorts-1:0]            invalid_event;
  logic          [   NumPorts-1:0]            input_parity_err;
  logic                                       alloc_parity_err;
  logic                                       table_parity_err;
  logic                                       config_parity_err;
  logic                                       ecc_corrected;
  logic                                       ecc_uncorrectable;
  logic          [TableIndexW-1:0]            ecc_index;
  logic                                       cmd_dropped;
  logic          [  TimecodeW-1:0]            last_timecode;
  fault_event_t                               fault_event;
  fault_status_t                              fault_status;
  fault_ctrl_t                                fault_ctrl;

  // TMR FLAGS
  logic          [   NumPorts-1:0][      1:0] input_tmr_err;
  logic          [   NumPorts-1:0][      1:0] output_tmr_err;
  logic          [   NumUnits-1:0][      1:0] unit_tmr_err;
  logic          [            1:0]            tmr_err;

  // PORT 0 IS INTERNAL
  assign in_link_up              = {link_up_i, 1'b1};
  assign in_link_err             = {link_err_i, 1'b0};
  assign in_char[NumPorts-1:1]   = rx_char_i;
  assign in_valid[NumPorts-1:1]  = rx_valid_i;
  assign rx_ready_o              = in_ready[NumPorts-1:1];
  assign tx_char_o               = out_char[NumPorts-1:1];
  assign tx_valid_o              = out_valid[NumPorts-1:1];
  assign out_ready[NumPorts-1:1] = tx_ready_i;

  // LINK STATE
  // A link-error pulse counts as link loss in its own cycle, because the codec lowers link_up_i
  // only from the next one. LINK_STATUS still reads the raw link_up_i.
  assign link_usable             = in_link_up & ~in_link_err;

  // INPUT PORTS
  for (genvar port = 0; port < NumPorts; port++) begin : gen_input
    wwk_input_port #(
        .Cfg         (Cfg),
        .PortIndex   (port),
        .lookup_req_t(lookup_req_t),
        .lookup_rsp_t(lookup_rsp_t),
        .alloc_req_t (alloc_req_t),
        .alloc_rsp_t (alloc_rsp_t)
    ) u_input (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rx_char_i      (in_char[port]),
        .rx_valid_i     (in_valid[port]),
        .rx_ready_o     (in_ready[port]),
        .link_up_i      (link_usable[port]),
        .port_enable_i  (ctrl.port_enable),
        .tick_i         (ctrl.tick),
        .timeout_limit_i(ctrl.timeout_limit),
        .lookup_req_o   (lookup_req[port]),
        .lookup_gnt_i   (lookup_gnt[port]),
        .lookup_rsp_i   (lookup_rsp),
        .alloc_req_o    (alloc_req[port]),
        .alloc_rsp_i    (alloc_rsp[port]),
        .fwd_char_o     (fwd_char[port]),
        .fwd_valid_o    (fwd_valid[port]),
        .abandon_o      (fwd_abandon[port]),
        .owned_i        (in_owned[port]),
        .room_i         (in_room[port]),
        .timeout_o      (timeout_event[port]),
        .invalid_addr_o (invalid_event[port]),
        .parity_err_o   (input_parity_err[port]),
        .tmr_err_o      (input_tmr_err[port])
    );
  end

  // ROUTING TABLE
  wwk_route_table #(
      .Cfg         (Cfg),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t),
      .table_req_t (table_req_t),
      .table_rsp_t (table_rsp_t)
  ) u_route_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_req_i       (lookup_req),
      .lookup_gnt_o       (lookup_gnt),
      .lookup_rsp_o       (lookup_rsp),
      .cfg_req_i          (table_req),
      .cfg_rsp_o          (table_rsp),
      .ready_o            (table_ready),
      .scrub_period_i     (ctrl.scrub_period),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ecc_index_o        (ecc_index),
      .parity_err_o       (table_parity_err),
      .tmr_err_o          (unit_tmr_err[0])
  );

  // ALLOCATOR
  wwk_allocator #(
      .Cfg        (Cfg),
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t)
  ) u_allocator (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (alloc_req),
      .rsp_o        (alloc_rsp),
      .port_enable_i(ctrl.port_enable),
      .link_up_i    (link_usable),
      .out_release_i(out_release),
      .out_close_i  (out_close),
      .out_owned_o  (out_owned),
      .out_closing_o(out_closing),
      .out_owner_o  (out_owner),
      .tmr_err_o    (unit_tmr_err[1]),
      .parity_err_o (alloc_parity_err)
  );

  // CROSSBAR
  wwk_crossbar #(
      .NumPorts(NumPorts)
  ) u_crossbar (
      .in_char_i    (fwd_char),
      .in_valid_i   (fwd_valid),
      .in_abandon_i (fwd_abandon),
      .out_owned_i  (out_owned),
      .out_owner_i  (out_owner),
      .out_room_i   (out_room),
      .out_char_o   (wr_char),
      .out_valid_o  (wr_valid),
      .out_abandon_o(wr_abandon),
      .in_owned_o   (in_owned),
      .in_room_o    (in_room)
  );

  // OUTPUT PORTS
  for (genvar port = 0; port < NumPorts; port++) begin : gen_output
    wwk_output_port #(
        .Cfg(Cfg)
    ) u_output (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_char_i (wr_char[port]),
        .wr_valid_i(wr_valid[port]),
        .abandon_i (wr_abandon[port]),
        .room_o    (out_room[port]),
        .owned_i   (out_owned[port]),
        .closing_i (out_closing[port]),
        .release_o (out_release[port]),
        .close_o   (out_close[port]),
        .link_up_i (link_usable[port]),
        .tx_char_o (out_char[port]),
        .tx_valid_o(out_valid[port]),
        .tx_ready_i(out_ready[port]),
        .tmr_err_o (output_tmr_err[port])
    );
  end

  // CONFIGURATION PORT
  wwk_config_port #(
      .Cfg        (Cfg),
      .apb_req_t  (apb_req_t),
      .apb_rsp_t  (apb_rsp_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_config_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .cmd_char_i     (out_char[0]),
      .cmd_valid_i    (out_valid[0]),
      .cmd_ready_o    (out_ready[0]),
      .reply_char_o   (in_char[0]),
      .reply_valid_o  (in_valid[0]),
      .reply_ready_i  (in_ready[0]),
      .table_req_o    (table_req),
      .table_rsp_i    (table_rsp),
      .table_ready_i  (table_ready),
      .ctrl_o         (ctrl),
      .link_up_i      (link_up_i),
      .last_timecode_i(last_timecode),
      .fault_status_i (fault_status),
      .fault_ctrl_o   (fault_ctrl),
      .parity_err_o   (config_parity_err),
      .cmd_dropped_o  (cmd_dropped),
      .tmr_err_o      (unit_tmr_err[2])
  );

  // TIME-CODES
  if (Cfg.TimecodeEnable) begin : gen_timecode
    wwk_timecode #(
        .Cfg(Cfg)
    ) u_timecode (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .tc_valid_i   (tc_valid_i),
        .tc_code_i    (tc_code_i),
        .tc_valid_o   (tc_valid_o),
        .tc_code_o    (tc_code_o),
        .link_up_i    (link_usable[NumPorts-1:1]),
        .port_enable_i(ctrl.port_enable[NumPorts-1:1]),
        .last_code_o  (last_timecode),
        .tmr_err_o    (unit_tmr_err[3])
    );
  end else begin : gen_no_timecode
    assign tc_valid_o      = '0;
    assign tc_code_o       = '0;
    assign last_timecode   = '0;
    assign unit_tmr_err[3] = '0;
  end

  // FAULT MANAGER
  always_comb begin
    unit_tmr_err[5] = '0;
    unit_tmr_err[6] = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      unit_tmr_err[5] |= input_tmr_err[port];
      unit_tmr_err[6] |= output_tmr_err[port];
    end
  end

  always_comb begin
    tmr_err = '0;
    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      tmr_err |= unit_tmr_err[unit];
    end
  end

  assign fault_event = '{
          tmr_err: tmr_err,
          ecc_corrected: ecc_corrected,
          ecc_uncorrectable: ecc_uncorrectable,
          ecc_index: ecc_index,
          timeout: timeout_event,
          invalid_addr: invalid_event,
          cmd_dropped: cmd_dropped,
          parity_err:
          alloc_parity_err
          ||
          table_parity_err
          ||
          config_parity_err
          || (
          |input_parity_err
          )
      };

  wwk_fault_manager #(
      .Cfg(Cfg)
  ) u_fault_manager (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .event_i  (fault_event),
      .ctrl_i   (fault_ctrl),
      .status_o (fault_status),
      .irq_o    (irq_o),
      .tmr_err_o(unit_tmr_err[4])
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.NumPorts == NumPorts)
    else $fatal(1, "the top level is built for %0d ports", NumPorts);
  end

  for (genvar port = 1; port < NumPorts; port++) begin : gen_link_check
    // The codec drops link-up with every link-error pulse.
    assert property (@(posedge clk_i) disable iff (!rst_ni) link_err_i[port] |=> !link_up_i[port])
    else $error("link error on port %0d without link loss", port);
  end

  // The crossbar has no clock of its own, so its ownership checks live here.
  for (genvar port = 0; port < NumPorts; port++) begin : gen_owner_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_owned[port] |-> out_owner[port] < PortW'(NumPorts))
    else $error("output %0d owned by input %0d, which does not exist", port, out_owner[port]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid[port] |-> out_owned[port] && fwd_valid[out_owner[port]])
    else $error("output %0d written by an input that does not own it", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_abandon[port] |-> out_owned[port] && !wr_valid[port])
    else $error("output %0d abandoned without an owner, or while written", port);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_input_check
    logic [NumPorts-1:0] owned_by_input;

    always_comb begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        owned_by_input[out] = out_owned[out] && out_owner[out] == PortW'(port);
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(owned_by_input))
    else $error("input %0d owns more than one output", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fwd_valid[port] || fwd_abandon[port] |-> $onehot(
        owned_by_input
    ))
    else $error("input %0d forwards or abandons without owning an output", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fwd_valid[port] |-> |(owned_by_input & out_room))
    else $error("input %0d forwards to an output without room", port);

    // The owner registers load at the edge that raises the grant response.
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_rsp[port].grant |-> $onehot(
        owned_by_input
    ))
    else $error("input %0d granted before its output is owned", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owned_by_input == '0 ##1 owned_by_input != '0 |-> alloc_rsp[port].grant)
    else $error("input %0d came to own an output without a grant", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fwd_valid[port] && fwd_char[port].flag) || fwd_abandon[port] |=> owned_by_input == '0)
    else $error("input %0d kept its output after the end marker or the abandon", port);

    // An input keeps its output until it is released, and never moves to another one.
    logic [NumPorts-1:0] owned_before;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owned_before <= '0;
      end else begin
        owned_before <= owned_by_input;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owned_before != '0 && owned_by_input != '0 |-> owned_by_input == owned_before)
    else
      $error(
          "input %0d moved to another output while sending: %b then %b",
          port,
          owned_before,
          owned_by_input
      );
  end
`endif

endmodule

// Allocator grant stage: port choice within the selected candidates, and output ownership.
module wwk_alloc_grant #(
    parameter  wwk_pkg::cfg_t Cfg      = wwk_pkg::DefaultCfg,
    localparam int unsigned   NumPorts = Cfg.NumPorts,
    localparam int unsigned   PortW    = $clog2(NumPorts)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // SELECT STAGE
    input  logic                           select_valid_i,
    input  logic [   PortW-1:0]            select_input_i,
    input  logic [NumPorts-1:0]            select_candidates_i,
    input  logic [NumPorts-1:0]            slot_valid_i,
    input  logic                           select_ok_i,          // parity holds
    // PORT STATE
    input  logic [NumPorts-1:0]            link_sampled_i,       // link state of the previous cycle
    input  logic [NumPorts-1:0]            link_up_i,
    input  logic [NumPorts-1:0]            out_release_i,
    input  logic [NumPorts-1:0]            out_close_i,
    // GRANT
    output logic                           attempt_o,            // grant before the live link check
    output logic                           grant_o,
    output logic [   PortW-1:0]            grant_port_o,
    output logic [NumPorts-1:0]            grant_onehot_o,       // zero without a grant
    output logic [NumPorts-1:0]            free_o,
    // OWNERSHIP
    output logic [NumPorts-1:0]            out_owned_o,
    output logic [NumPorts-1:0]            out_closing_o,
    output logic [NumPorts-1:0][PortW-1:0] out_owner_o,
    output logic [         1:0]            tmr_err_o
);

  localparam int unsigned IndexRange = 2 ** PortW;
  localparam int unsigned Codes = NumPorts + 2;  // owners, free and closing
  localparam int unsigned StateW = (Codes > 4) ? $clog2(Codes) : 3;
  localparam logic [StateW-1:0] StateFree = StateW'(2 ** StateW - 2);
  localparam logic [StateW-1:0] StateClosing = StateW'(2 ** StateW - 1);

  logic [  NumPorts-1:0][StateW-1:0] state_q;  // owner, free or closing, per output
  logic [  NumPorts-1:0][StateW-1:0] state_d;
  logic [  NumPorts-1:0]             owned;
  logic [  NumPorts-1:0]             closing;
  logic [  NumPorts-1:0]             window_q;  // ports after the last one granted
  logic [  NumPorts-1:0]             window_d;
  logic [  NumPorts-1:0]             available;
  logic [IndexRange-1:0]             slot_valid_range;
  logic                              slot_still_valid;
  logic                              selection_usable;
  logic                              port_found;
  logic [  NumPorts-1:0]             port_onehot;

  // PORT CHOICE
  // Only ports of the registered candidate vector are offered, never one that became free
  // after the selection, because an older request may list it. Every candidate was free at
  // the selection and was not the port granted in that cycle. Only a grant takes a free port,
  // so the candidate is still free and just its link is checked again. This keeps the
  // ownership registers off the grant path.
  //
  // The port is chosen by the sampled link state, and the live link only qualifies the grant,
  // so the codec pins reach the ownership registers through two gates and never the select
  // stage. A choice whose link has just gone down grants nothing, and the request is selected
  // again in the next cycle.
  assign available = select_candidates_i & link_sampled_i;

  always_comb begin
    slot_valid_range = '0;
    slot_valid_range[NumPorts-1:0] = slot_valid_i;
  end

  assign slot_still_valid = slot_valid_range[select_input_i];

  wwk_alloc_rotate #(
      .Width(NumPorts)
  ) u_rotate (
      .vector_i     (available),
      .window_i     (window_q),
      .onehot_o     (port_onehot),
      .index_o      (grant_port_o),
      .found_o      (port_found),
      .next_window_o(window_d)
  );

  // The one-hot choice is zero when no port is found, so the grant qualifier needs only the
  // early terms and the select stage sees the taken port sooner. The parity check joins these
  // early terms, so a failed check stops the grant without lengthening the port choice.
  assign selection_usable = select_valid_i & slot_still_valid & select_ok_i;
  assign attempt_o        = selection_usable & port_found;
  assign grant_o          = attempt_o & |(port_onehot & link_up_i);
  assign grant_onehot_o   = selection_usable ? port_onehot : '0;

  // ROTATION WINDOW
  // Held as a mask rather than a port index, so the search needs no decode. It is not
  // protected, and any value still yields a port of the candidates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= ~NumPorts'(1'b1);
    end else if (grant_o) begin
      window_q <= window_d;
    end
  end

  // OWNERSHIP
  // Each output holds one code: the index of its owner, or the two top codes for free and
  // closing. No owner index has both top bits set, so free and owned are decoded from three
  // bits instead of the whole code, which keeps the free vector early for the select stage.
  // The owner pins show the low bits of the code, which are meaningful only while the output
  // is owned.
  always_comb begin
    logic special;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      special           = state_q[port][StateW-1] & state_q[port][StateW-2];
      owned[port]       = ~special;
      closing[port]     = special & state_q[port][0];
      free_o[port]      = special & ~state_q[port][0];
      out_owner_o[port] = state_q[port][PortW-1:0];
    end
  end

  always_comb begin
    state_d = state_q;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (out_close_i[port] && owned[port]) begin
        state_d[port] = StateClosing;
      end
      if (out_release_i[port]) begin
        state_d[port] = StateFree;
      end
      if (grant_o && grant_onehot_o[port]) begin
        state_d[port]            = '0;
        state_d[port][PortW-1:0] = select_input_i;
      end
    end
  end

  wwk_tmr_reg #(
      .Width     (NumPorts * StateW),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue({NumPorts{StateFree}})
  ) u_ownership (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .disagree_o(tmr_err_o)
  );

  assign out_owned_o   = owned;
  assign out_closing_o = closing;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumPorts <= 3 * 2 ** (StateW - 2))
    else $fatal(1, "an owner index has both top bits of the ownership code set");
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[port] < StateW'(NumPorts) || state_q[port] == StateFree ||
        state_q[port] == StateClosing)
    else $error("output %0d holds an unused ownership code", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_close_i[port] |-> owned[port] && !out_release_i[port])
    else $error("close of output %0d that is not owned", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_release_i[port] |-> owned[port] || closing[port])
    else $error("release of output %0d that is free", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o && grant_onehot_o[port] |-> free_o[port] && link_up_i[port] &&
        select_candidates_i[port])
    else $error("grant of output %0d outside the free candidates", port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_onehot_o))
  else $error("port choice is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !select_ok_i |-> !attempt_o && grant_onehot_o == '0)
  else $error("grant attempted from a selection that failed its parity check");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o |-> grant_onehot_o == NumPorts'(1'b1) << grant_port_o)
  else $error("port index and one-hot choice differ");
`endif

endmodule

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
    output logic [         2:0]            tmr_err_o
);

  localparam int unsigned IndexRange = 2 ** PortW;
  localparam int unsigned OwnW = 2 * NumPorts + NumPorts * PortW;

  logic [  NumPorts-1:0]            owned_q;
  logic [  NumPorts-1:0]            owned_d;
  logic [  NumPorts-1:0]            closing_q;
  logic [  NumPorts-1:0]            closing_d;
  logic [  NumPorts-1:0][PortW-1:0] owner_q;
  logic [  NumPorts-1:0][PortW-1:0] owner_d;
  logic [  NumPorts-1:0]            window_q;  // ports after the last one granted
  logic [  NumPorts-1:0]            window_d;
  logic [  NumPorts-1:0]            available;
  logic [IndexRange-1:0]            slot_valid_range;
  logic                             slot_still_valid;
  logic                             port_found;
  logic [  NumPorts-1:0]            port_onehot;

  // PORT CHOICE
  // Only ports of the registered candidate vector are offered, never one that became free
  // after the selection, because an older request may list it. Every candidate was free at
  // the selection and was not the port granted in that cycle. Only a grant takes a free port,
  // so the candidate is still free and just its link is checked again. This keeps the
  // ownership registers off the grant path.
  //
  // The port is chosen by the sampled link state, and the live link only qualifies the grant,
  // so the codec pins reach the ownership registers through one gate and never the select
  // stage. A choice whose link has just gone down grants nothing, and the request is selected
  // again in the next cycle.
  assign free_o    = ~owned_q & ~closing_q;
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
  // early terms and the select stage sees the taken port sooner.
  assign attempt_o      = select_valid_i & slot_still_valid & port_found;
  assign grant_o        = attempt_o & |(port_onehot & link_up_i);
  assign grant_onehot_o = (select_valid_i & slot_still_valid) ? port_onehot : '0;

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
  always_comb begin
    owned_d   = owned_q;
    closing_d = closing_q;
    owner_d   = owner_q;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (out_close_i[port] && owned_q[port]) begin
        owned_d[port]   = 1'b0;
        closing_d[port] = 1'b1;
      end
      if (out_release_i[port]) begin
        owned_d[port]   = 1'b0;
        closing_d[port] = 1'b0;
      end
      if (grant_o && grant_onehot_o[port]) begin
        owned_d[port] = 1'b1;
        owner_d[port] = select_input_i;
      end
    end
  end

  wwk_tmr_reg #(
      .Width    (OwnW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_ownership (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({owned_d, closing_d, owner_d}),
      .q_o   ({owned_q, closing_q, owner_q}),
      .err_o (tmr_err_o)
  );

  assign out_owned_o   = owned_q;
  assign out_closing_o = closing_q;
  assign out_owner_o   = owner_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : gen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(owned_q[port] && closing_q[port]))
    else $error("output %0d both owned and closing", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_close_i[port] |-> owned_q[port] && !out_release_i[port])
    else $error("close of output %0d that is not owned", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_release_i[port] |-> owned_q[port] || closing_q[port])
    else $error("release of output %0d that is free", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o && grant_onehot_o[port] |-> free_o[port] && link_up_i[port] &&
        select_candidates_i[port])
    else $error("grant of output %0d outside the free candidates", port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_onehot_o))
  else $error("port choice is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o |-> grant_onehot_o == NumPorts'(1'b1) << grant_port_o)
  else $error("port index and one-hot choice differ");
`endif

endmodule

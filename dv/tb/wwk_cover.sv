// Cover points of the verification plan, bound into the router top level.
module wwk_cover
  import wwk_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input char_t       [NumPorts-1:0] in_char,
    input logic        [NumPorts-1:0] in_valid,
    input logic        [NumPorts-1:0] in_ready,
    input logic        [NumPorts-1:0] in_link_up,
    input logic        [NumPorts-1:0] in_link_err,
    input logic        [NumPorts-1:0] out_valid,
    input logic        [NumPorts-1:0] out_ready,
    input logic        [NumPorts-1:0] out_owned,
    input logic        [NumPorts-1:0] out_closing,
    input logic        [NumPorts-1:0] out_release,
    input logic        [NumPorts-1:0] fwd_abandon,
    input alloc_req_t  [NumPorts-1:0] alloc_req,
    input alloc_rsp_t  [NumPorts-1:0] alloc_rsp,
    input lookup_rsp_t                lookup_rsp,
    input logic        [NumPorts-1:0] lookup_gnt,
    input table_req_t                 table_req,
    input apb_req_t                   apb_req_i,
    input apb_rsp_t                   apb_rsp_o,
    input logic        [  NumLinks:1] tc_valid_o,
    input logic        [NumPorts-1:0] invalid_event,
    input logic        [NumPorts-1:0] timeout_event
);

  // RECEIVED PACKET STATE
  logic [NumPorts-1:0] rx_transfer;
  logic [NumPorts-1:0] rx_open;
  logic [NumPorts-1:0] rx_after_header;
  logic [NumPorts-1:0] link_lost;

  assign rx_transfer = in_valid & in_ready;
  assign link_lost   = in_link_err | ~in_link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open         <= '0;
      rx_after_header <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (link_lost[port]) begin
          rx_open[port]         <= 1'b0;
          rx_after_header[port] <= 1'b0;
        end else if (rx_transfer[port]) begin
          rx_open[port]         <= !in_char[port].flag;
          rx_after_header[port] <= !rx_open[port] && !in_char[port].flag;
        end
      end
    end
  end

  // A grant decided in the cycle of a withdrawal is seen by the input one cycle later.
  logic [NumPorts-1:0] withdraw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdraw_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        withdraw_q[port] <= alloc_req[port].withdraw;
      end
    end
  end

  logic [NumPorts-1:0] header_then_end;
  logic [NumPorts-1:0] grant_meets_withdraw;
  logic [NumPorts-1:0] disable_withdrawal;
  logic [NumPorts-1:0] parity_retry;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      header_then_end[port] = rx_transfer[port] && in_char[port].flag && rx_after_header[port];
      grant_meets_withdraw[port] = (alloc_req[port].withdraw || withdraw_q[port])
          && alloc_rsp[port].grant;
      disable_withdrawal[port] = alloc_rsp[port].invalid;
      parity_retry[port] = alloc_rsp[port].retry;
    end
  end

  // APB TRANSFER ENDS
  logic apb_done;
  logic apb_done_q;

  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_done_q <= 1'b0;
    end else begin
      apb_done_q <= apb_done;
    end
  end

  // COVER POINTS
  cover_header_then_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |header_then_end);

  cover_input_link_loss_in_packet :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(rx_open[NumPorts-1:1] & link_lost[NumPorts-1:1]));

  cover_output_link_loss_owned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(out_owned & link_lost));

  cover_output_link_loss_closing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(out_closing & link_lost));

  cover_closing_output_released :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(out_closing & out_release));

  cover_input_abandons_output :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |fwd_abandon);

  cover_grant_meets_withdraw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |grant_meets_withdraw);

  cover_disable_withdraws_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |disable_withdrawal);

  cover_slot_parity_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |parity_retry);

  cover_uncorrectable_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_rsp.valid && lookup_rsp.uncorrectable);

  cover_table_write_meets_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      table_req.valid && table_req.write && |lookup_gnt);

  cover_all_links_transmitting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      &(out_valid[NumPorts-1:1] & out_ready[NumPorts-1:1]));

  cover_timecode_forwarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |tc_valid_o);

  cover_invalid_destination :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |invalid_event);

  cover_timeout_fired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |timeout_event);

  cover_apb_table_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && apb_req_i.paddr >= 12'h400);

  cover_apb_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_done_q && apb_req_i.psel && !apb_req_i.penable);

  cover_apb_table_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready && apb_req_i.paddr >= 12'h400);

  cover_command_reply_ends :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_transfer[0] && in_char[0].flag);

endmodule

bind wwk_router wwk_cover u_cover (.*);

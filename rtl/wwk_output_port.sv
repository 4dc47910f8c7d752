// Output port: two-character buffer, EEP insertion for abandoned packets, flush on link loss.
module wwk_output_port #(
    parameter wwk_pkg::cfg_t Cfg = wwk_pkg::DefaultCfg
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // CROSSBAR
    input  wwk_pkg::char_t       wr_char_i,
    input  logic                 wr_valid_i,
    input  logic                 abandon_i,
    output logic                 room_o,
    // OWNERSHIP
    input  logic                 owned_i,
    input  logic                 closing_i,
    output logic                 release_o,
    output logic                 close_o,
    // TRANSMIT
    input  logic                 link_up_i,   // and no error pulse
    output wwk_pkg::char_t       tx_char_o,
    output logic                 tx_valid_o,
    input  logic                 tx_ready_i,
    output logic           [1:0] tmr_err_o
);

  localparam int unsigned Depth = Cfg.OutBufDepth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [CountW-1:0] count_t;

  // BUFFER STATE
  // The buffer shifts toward entry 0, which drives tx_char_o, so it needs no read pointer.
  count_t                          count_q;
  count_t                          count_d;
  logic           [Depth-1:0]      flag_q;
  logic           [Depth-1:0]      flag_d;
  logic           [Depth-1:0][7:0] data_q;  // character data, not reset
  logic           [Depth-1:0][7:0] data_d;
  logic                            drop_q;  // rest of a cut packet is dropped
  logic                            drop_d;

  // LINK AND OWNERSHIP EVENTS
  logic                            link_lost;
  logic                            dropping;
  logic                            end_marker;
  logic                            store;
  logic                            eep_store;
  logic                            push;
  wwk_pkg::char_t                  push_char;
  logic                            pop;
  count_t                          write_index;

  assign link_lost = !link_up_i;
  assign dropping = owned_i && (drop_q || link_lost);
  assign end_marker = wr_valid_i && wr_char_i.flag;

  assign room_o = count_q < count_t'(Depth);
  assign store = wr_valid_i && owned_i && !dropping;
  assign eep_store = closing_i && room_o && !link_lost;
  assign push = store || eep_store;
  assign push_char = closing_i ? wwk_pkg::CharEep : wr_char_i;

  // TRANSMIT
  // Valid comes from the count alone, so no input pin reaches tx_valid_o. In the cycle the link
  // is lost the head character is still offered, and the flush clears it at the next edge.
  assign tx_valid_o = count_q != '0;
  // Bits 7:1 of an end marker are cleared at the pin, because the data flops are not protected
  // and those bits are ignored on input.
  assign tx_char_o = '{flag: flag_q[0], data: flag_q[0] ? {7'b0, data_q[0][0]} : data_q[0]};
  assign pop = tx_valid_o && tx_ready_i;

  // OWNERSHIP PULSES
  assign close_o = owned_i && abandon_i && !dropping;
  assign release_o = (owned_i && end_marker)
                  || (dropping && abandon_i)
                  || (closing_i && (room_o || link_lost));

  assign drop_d = dropping && !release_o;

  // BUFFER UPDATE
  assign write_index = count_q - count_t'(pop);

  always_comb begin
    count_d = count_q + count_t'(push) - count_t'(pop);
    if (link_lost) begin
      count_d = '0;
    end

    for (int unsigned entry = 0; entry < Depth; entry++) begin
      flag_d[entry] = flag_q[entry];
      data_d[entry] = data_q[entry];
      if (push && write_index == count_t'(entry)) begin
        flag_d[entry] = push_char.flag;
        data_d[entry] = push_char.data;
      end else if (pop && entry + 1 < Depth) begin
        flag_d[entry] = flag_q[entry+1];
        data_d[entry] = data_q[entry+1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  // CONTROL REGISTERS
  // The count and the drop mode share one register, because every protected register pays for
  // its own disagreement flags.
  typedef struct packed {
    count_t count;
    logic   drop;
  } state_t;

  state_t       state_q;
  state_t       state_d;
  logic   [1:0] state_err;
  logic   [1:0] flag_err;

  wwk_tmr_reg #(
      .Width    ($bits(state_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .disagree_o(state_err)
  );

  assign state_d = '{count: count_d, drop: drop_d};
  assign count_q = state_q.count;
  assign drop_q  = state_q.drop;

  wwk_tmr_reg #(
      .Width    (Depth),
      .TmrEnable(Cfg.TmrEnable)
  ) u_flag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (flag_d),
      .q_o       (flag_q),
      .disagree_o(flag_err)
  );

  assign tmr_err_o = state_err | flag_err;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "output buffer needs at least one entry");
  end

  // Handshakes with the crossbar
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> room_o)
  else $error("write while room is low");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> owned_i)
  else $error("write to an output that is not owned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_valid_i && abandon_i))
  else $error("abandon in the same cycle as a write");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(owned_i && closing_i))
  else $error("output both owned and closing");

  // Buffer bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth))
  else $error("buffer count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !pop |-> count_q < count_t'(Depth))
  else $error("buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("buffer underflow");

  // Transmit side
  // verilog_format: off
  property stalled_character_held;
    @(posedge clk_i) disable iff (!rst_ni)
    tx_valid_o && !tx_ready_i && !link_lost |=> tx_valid_o && $stable(tx_char_o);
  endproperty
  // verilog_format: on

  assert property (stalled_character_held)
  else $error("tx character changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o && tx_char_o.flag |-> tx_char_o.data[7:1] == '0)
  else $error("end marker sent with data bits 7:1 set");

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_lost |=> !tx_valid_o)
  else $error("character offered after the link was lost");

  // Checked from the second clock of reset, because a simulation that starts in reset gives
  // the flops no reset edge before the first clock.
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !tx_valid_o)
  else $error("character offered in reset");

  // Ownership pulses
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(release_o && close_o))
  else $error("release and close together");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_o |-> owned_i)
  else $error("close of an output that is not owned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_o |-> owned_i || closing_i)
  else $error("release of a free output");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_o |=> closing_i)
  else $error("close not applied by the allocator");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_o |=> !owned_i && !closing_i)
  else $error("release not applied by the allocator");

  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_q |-> owned_i && count_q == '0)
  else $error("drop mode without an owner or with characters buffered");

  logic tail_is_eep;

  always_comb begin
    tail_is_eep = 1'b0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (count_q == count_t'(entry + 1)) begin
        tail_is_eep = flag_q[entry] && data_q[entry] == wwk_pkg::CharEep.data;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) eep_store |=> tail_is_eep)
  else $error("closing output did not append EEP");
`endif

endmodule

// Input port: receive buffer, header decode, request, forwarding and spill.
module wwk_input_port #(
    parameter wwk_pkg::cfg_t Cfg          = wwk_pkg::DefaultCfg,
    parameter int unsigned   PortIndex    = 1,
    parameter type           lookup_req_t = wwk_pkg::lookup_req_t,
    parameter type           lookup_rsp_t = wwk_pkg::lookup_rsp_t,
    parameter type           alloc_req_t  = wwk_pkg::alloc_req_t,
    parameter type           alloc_rsp_t  = wwk_pkg::alloc_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // RECEIVE
    input  wwk_pkg::char_t                              rx_char_i,
    input  logic                                        rx_valid_i,
    output logic                                        rx_ready_o,
    input  logic                                        link_up_i,        // and no error pulse
    // CONTROL
    input  wwk_pkg::port_mask_t                         port_enable_i,
    input  logic                                        tick_i,
    input  logic                [wwk_pkg::TimeoutW-1:0] timeout_limit_i,
    // ROUTING TABLE
    output lookup_req_t                                 lookup_req_o,
    input  logic                                        lookup_gnt_i,
    input  lookup_rsp_t                                 lookup_rsp_i,
    // ALLOCATOR
    output alloc_req_t                                  alloc_req_o,
    input  alloc_rsp_t                                  alloc_rsp_i,
    // CROSSBAR
    output wwk_pkg::char_t                              fwd_char_o,
    output logic                                        fwd_valid_o,
    output logic                                        abandon_o,
    input  logic                                        owned_i,          // owns an output
    input  logic                                        room_i,           // and it has room
    // STATUS
    output logic                                        timeout_o,
    output logic                                        invalid_addr_o,
    output logic                                        parity_err_o,
    output logic                [                  1:0] tmr_err_o
);

  import wwk_pkg::*;

  localparam int unsigned Depth = Cfg.InBufDepth;

  // Replies leaving input 0 must never loop back into the command parser.
  localparam port_mask_t SelfMask = (PortIndex == 0) ? port_mask_t'(1) : '0;

  typedef logic [Depth:0] fill_t;
  typedef logic [TimeoutW-1:0] ticks_t;
  typedef logic [7:0] header_t;

  // Written over a held header that failed its check. No waiting request holds this byte.
  localparam header_t HeaderFailed = 8'hFF;

  // Receive side
  typedef enum logic [1:0] {
    RxHeader,  // next character is a header
    RxBody,    // stored packet
    RxDrop,    // packet refused at entry, swallow through its end marker
    RxSpill    // link lost mid-packet, EEP waits for room
  } rx_state_e;

  // Held header, encoded so that lookup valid needs two bits and in flight one
  typedef enum logic [2:0] {
    ReqIdle          = 3'b000,
    ReqLoad          = 3'b001,  // path retry, load again from the held header
    ReqWait          = 3'b010,  // slot loaded, waiting for the grant
    ReqDiscard       = 3'b011,  // refused, waiting for the forward side
    ReqFlight        = 3'b100,
    ReqFlightExpired = 3'b101,
    ReqLookup        = 3'b110,
    ReqLookupExpired = 3'b111
  } req_state_e;

  // CONTROL STATE
  rx_state_e                   rx_state_q;
  rx_state_e                   rx_state_d;
  fill_t                       fill_flags_q;
  fill_t                       fill_flags_d;
  req_state_e                  req_state_q;
  req_state_e                  req_state_d;
  header_t                     held_header_q;  // parity protected, not triplicated
  header_t                     held_header_d;
  logic                        strip_q;  // logical header still queued and to be deleted
  logic                        strip_d;
  logic                        fwd_drop_q;  // pops through the end marker without writing
  logic                        fwd_drop_d;
  ticks_t                      idle_ticks_q;  // parity protected, not triplicated
  ticks_t                      idle_ticks_d;

  logic       [Depth-1:0][7:0] entry_data;  // character data, not reset

  // RECEIVE DECODE
  logic                        rx_ready;
  logic                        rx_accept;
  logic                        link_lost;
  logic                        own_enabled;
  logic                        rx_is_path;
  logic                        rx_is_logical;
  logic                        rx_is_invalid;
  logic                        header_accept;
  logic                        path_start;
  logic                        lookup_start;
  logic                        rx_refused;
  header_t                     path_byte;
  port_mask_t                  allowed;
  port_mask_t                  path_mask;
  logic                        path_ok;

  assign rx_accept = rx_valid_i && rx_ready;
  assign link_lost = !link_up_i;
  assign own_enabled = port_enable_i[PortIndex];
  assign allowed = port_enable_i & ~SelfMask;

  assign rx_is_path = !rx_char_i.flag && rx_char_i.data <= HdrPathLast;
  assign rx_is_logical = !rx_char_i.flag && rx_char_i.data >= HdrLogicalFirst
      && rx_char_i.data <= HdrLogicalLast;
  assign rx_is_invalid = !rx_char_i.flag && !rx_is_path && !rx_is_logical;

  // The held header is decoded again when the allocator asks for a retry.
  assign path_byte = (req_state_q == ReqLoad) ? held_header_q : rx_char_i.data;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      path_mask[port] = (path_byte == 8'(port)) && allowed[port];
    end
  end

  assign path_ok = |path_mask;

  // Empty packets and packets of a disabled port leave no trace.
  assign header_accept = rx_accept && rx_state_q == RxHeader && !rx_char_i.flag && own_enabled;
  assign path_start = header_accept && rx_is_path && path_ok;
  assign lookup_start = header_accept && rx_is_logical;
  assign rx_refused = header_accept && (rx_is_invalid || (rx_is_path && !path_ok));

  // BUFFER
  // The buffer shifts toward entry 0, which drives fwd_char_o. Its fill level and entry flags
  // share one register: the highest set bit marks the level and the bits below it are the flags
  // of the stored entries, so four entries need five bits. All zeros is the reset value, which
  // reads as empty and not ready and is left at the first edge after reset.
  logic  buf_started;
  logic  buf_empty;
  logic  buf_full;
  fill_t level_onehot;
  fill_t write_onehot;
  fill_t fill_shifted;
  logic  buf_write;
  char_t write_char;
  char_t head_char;
  logic  pop;

  always_comb begin
    logic higher;
    higher = 1'b0;
    for (int unsigned step = 0; step <= Depth; step++) begin
      level_onehot[Depth-step] = fill_flags_q[Depth-step] && !higher;
      higher |= fill_flags_q[Depth-step];
    end
  end

  assign buf_started = fill_flags_q != '0;
  assign buf_empty = fill_flags_q[Depth:1] == '0;
  assign buf_full = fill_flags_q[Depth];

  assign buf_write = (rx_accept && (rx_state_q == RxBody || (rx_state_q == RxHeader
      && rx_is_logical && own_enabled))) || (rx_state_q == RxSpill && !buf_full);

  always_comb begin
    if (rx_state_q == RxSpill) begin
      write_char = CharEep;
    end else if (rx_char_i.flag) begin
      write_char = '{flag: 1'b1, data: {7'b0, rx_char_i.data[0]}};
    end else begin
      write_char = rx_char_i;
    end
  end

  // Pop enters last, as a shift of the level, to keep the room path short.
  assign write_onehot = pop ? (level_onehot >> 1) : level_onehot;
  assign fill_shifted = pop ? (fill_flags_q >> 1) : fill_flags_q;

  always_comb begin
    fill_flags_d = fill_shifted;
    if (buf_write) begin
      fill_flags_d = (fill_shifted & ~write_onehot) | (write_onehot << 1)
          | (write_char.flag ? write_onehot : '0);
    end
    if (!buf_started) begin
      fill_flags_d = fill_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (buf_write && write_onehot[entry]) begin
        entry_data[entry] <= write_char.data;
      end else if (pop && entry + 1 < Depth) begin
        entry_data[entry] <= entry_data[entry+1];
      end
    end
  end

  assign head_char = '{flag: fill_flags_q[0], data: entry_data[0]};

  // RECEIVE STATE
  always_comb begin
    rx_state_d = rx_state_q;
    case (rx_state_q)
      RxHeader: begin
        if (rx_accept && !rx_char_i.flag) begin
          rx_state_d = (!own_enabled || rx_refused) ? RxDrop : RxBody;
        end
      end
      RxBody, RxDrop: begin
        if (rx_accept && rx_char_i.flag) begin
          rx_state_d = RxHeader;
        end
      end
      RxSpill: begin
        if (!buf_full) begin
          rx_state_d = RxHeader;
        end
      end
      default: rx_state_d = RxHeader;
    endcase

    // Link loss acts after the character taken in the same cycle.
    if (link_lost && rx_state_d == RxBody) begin
      rx_state_d = RxSpill;
    end else if (link_lost && rx_state_d == RxDrop) begin
      rx_state_d = RxHeader;
    end
  end

  // One header held at a time. Ready is decoded from the voted registers, so it needs no flop
  // of its own and still has no path from an input pin.
  assign rx_ready = buf_started && !buf_full && rx_state_q != RxSpill
      && !(rx_state_q == RxHeader && req_state_q != ReqIdle);
  assign rx_ready_o = rx_ready;

  // FORWARD STATE
  // The allocator's owner registers load at the edge that raises the grant, so an owned output
  // without a grant pulse means the input is sending. Only the drop mode is held here.
  logic fwd_free;
  logic fwd_send;

  assign fwd_send = owned_i && !alloc_rsp_i.grant;
  assign fwd_free = !fwd_drop_q && !fwd_send;

  // TIMEOUT
  logic active;
  logic progress;
  logic expire;
  logic expire_held;
  logic ticks_ok;

  // A header whose expiry is already noted no longer counts.
  assign active = fwd_send || (fwd_free && (req_state_q == ReqLookup || req_state_q == ReqFlight
      || req_state_q == ReqLoad || req_state_q == ReqWait));
  assign progress = rx_accept || fwd_valid_o;

  // Expiry is taken from registers only, and a pop in the same cycle gives way to it. A count
  // that fails its parity check expires nothing and starts again from zero, which can only
  // delay the timeout.
  assign expire = ticks_ok && active && timeout_limit_i != '0 && idle_ticks_q >= timeout_limit_i;
  assign expire_held = expire && fwd_free;

  always_comb begin
    if (!ticks_ok || !active || progress || expire) begin
      idle_ticks_d = '0;
    end else if (tick_i && idle_ticks_q != '1) begin
      idle_ticks_d = idle_ticks_q + ticks_t'(1);
    end else begin
      idle_ticks_d = idle_ticks_q;
    end
  end

  wwk_parity_reg #(
      .Width    (TimeoutW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_idle_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (idle_ticks_d),
      .q_o   (idle_ticks_q),
      .ok_o  (ticks_ok)
  );

  assign timeout_o = expire;

  // LOOKUP RESPONSE
  logic       rsp_hit;
  port_mask_t lookup_mask;
  logic       lookup_ok;
  logic       held_logical;

  assign rsp_hit = lookup_rsp_i.valid && lookup_rsp_i.port == port_idx_t'(PortIndex);
  assign lookup_mask = lookup_rsp_i.entry.mask & allowed;
  assign lookup_ok = !lookup_rsp_i.uncorrectable && lookup_mask != '0;
  assign held_logical = held_header_q >= HdrLogicalFirst;

  // FORWARD
  logic grant_accept;
  logic take_discard;
  logic strip_pop;
  logic send_now;

  assign grant_accept = alloc_rsp_i.grant && fwd_free && req_state_q == ReqWait && !expire;
  assign take_discard = fwd_free && (req_state_q == ReqDiscard
      || (expire && (req_state_q == ReqWait || req_state_q == ReqLoad)));

  // While free, the head is the first stored character of the held packet.
  assign strip_pop = fwd_free && req_state_q == ReqWait && strip_q && !buf_empty;

  assign send_now = (grant_accept && !strip_q) || (fwd_send && !expire);
  assign fwd_valid_o = send_now && !buf_empty && room_i;
  assign fwd_char_o = head_char;
  assign pop = fwd_valid_o || strip_pop || (fwd_drop_q && !buf_empty);

  // A grant that is not taken is handed straight back, so no output stays owned.
  assign abandon_o = (alloc_rsp_i.grant && !grant_accept) || (fwd_send && expire);

  // Sending ends with the output's release or close at the same edge as the end marker or the
  // abandon, so only the drop mode needs a next state.
  always_comb begin
    if (fwd_drop_q) begin
      fwd_drop_d = !(pop && head_char.flag);
    end else begin
      fwd_drop_d = take_discard || (fwd_send && expire);
    end
  end

  // HELD HEADER CHECK
  // The held header is read by the first lookup and again only after a retry, so one parity
  // bit stands in for its replicas. A failed check is counted once, because the header is then
  // overwritten with HeaderFailed. A logical header that still waits at the head of the buffer
  // is copied back from there before its lookup is issued. Any other request whose header
  // failed is discarded when it would need the header, which takes a second upset.
  logic header_ok;
  logic header_usable;
  logic header_repair;

  if (Cfg.TmrEnable) begin : gen_header_check
    assign header_usable = header_ok && held_header_q != HeaderFailed;
  end else begin : gen_header_plain
    assign header_usable = header_ok;
  end

  assign header_repair = req_state_q == ReqLookup && !header_usable && fwd_free && strip_q;
  assign parity_err_o  = !ticks_ok || !header_ok;

  // REQUEST STATE
  logic load;
  logic refused;

  always_comb begin
    req_state_d = req_state_q;
    load = 1'b0;
    refused = rx_refused;
    case (req_state_q)
      ReqIdle: begin
        if (path_start) begin
          load = 1'b1;
          req_state_d = ReqWait;
        end else if (lookup_start) begin
          req_state_d = ReqLookup;
        end
      end
      ReqLookup: begin
        if (lookup_gnt_i) begin
          req_state_d = expire_held ? ReqFlightExpired : ReqFlight;
        end else if (expire_held) begin
          req_state_d = ReqLookupExpired;
        end else if (!header_usable && !strip_q) begin
          req_state_d = ReqDiscard;
        end
      end
      ReqLookupExpired: begin
        if (lookup_gnt_i) begin
          req_state_d = ReqFlightExpired;
        end else if (!header_usable) begin
          req_state_d = ReqDiscard;
        end
      end
      ReqFlight: begin
        if (rsp_hit) begin
          if (expire_held || !lookup_ok) begin
            refused = !expire_held && !lookup_rsp_i.uncorrectable;
            req_state_d = ReqDiscard;
          end else begin
            load = 1'b1;
            req_state_d = ReqWait;
          end
        end else if (expire_held) begin
          req_state_d = ReqFlightExpired;
        end
      end
      ReqFlightExpired: begin
        if (rsp_hit) begin
          req_state_d = ReqDiscard;
        end
      end
      ReqLoad: begin
        if (expire_held) begin
          req_state_d = ReqIdle;
        end else if (!header_usable) begin
          req_state_d = ReqDiscard;
        end else if (path_ok) begin
          load = 1'b1;
          req_state_d = ReqWait;
        end else begin
          refused = 1'b1;
          req_state_d = ReqDiscard;
        end
      end
      ReqWait: begin
        if (grant_accept || expire_held) begin
          req_state_d = ReqIdle;
        end else if (alloc_rsp_i.invalid) begin
          refused = 1'b1;
          req_state_d = ReqDiscard;
        end else if (alloc_rsp_i.retry) begin
          req_state_d = held_logical ? ReqLookup : ReqLoad;
        end
      end
      ReqDiscard: begin
        if (fwd_free) begin
          req_state_d = ReqIdle;
        end
      end
      default: req_state_d = ReqIdle;
    endcase
  end

  assign invalid_addr_o = refused;

  // HELD HEADER
  always_comb begin
    held_header_d = header_ok ? held_header_q : HeaderFailed;
    strip_d = strip_q;
    if (header_repair) begin
      held_header_d = head_char.data;
    end
    if (req_state_q == ReqFlight && rsp_hit) begin
      // A retry lookup can cancel the deletion but never start one, because the
      // header may already be gone.
      strip_d = strip_q && lookup_rsp_i.entry.delete_hdr;
    end
    if (strip_pop || req_state_d == ReqIdle) begin
      strip_d = 1'b0;
    end
    if (header_accept && req_state_q == ReqIdle) begin
      held_header_d = rx_char_i.data;
      strip_d = rx_is_logical;
    end
  end

  // ALLOCATOR REQUEST
  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.load = load;
    alloc_req_o.mask = (req_state_q == ReqFlight) ? lookup_mask : path_mask;
    alloc_req_o.high_prio = req_state_q == ReqFlight && lookup_rsp_i.entry.high_prio;
    alloc_req_o.arm = fwd_free;
    alloc_req_o.withdraw = expire_held && req_state_q == ReqWait && !alloc_rsp_i.grant
        && !alloc_rsp_i.invalid && !alloc_rsp_i.retry;
  end

  // LOOKUP REQUEST
  always_comb begin
    lookup_req_o = '0;
    lookup_req_o.valid = (req_state_q == ReqLookup || req_state_q == ReqLookupExpired)
        && header_usable;
    lookup_req_o.header = held_header_q;
  end

  // PROTECTED REGISTERS
  typedef struct packed {
    rx_state_e  rx_state;
    fill_t      fill_flags;  // an upset end marker would misroute every later packet
    req_state_e req_state;
    logic       strip;
    logic       fwd_drop;
  } ctrl_regs_t;

  localparam ctrl_regs_t CtrlReset = '{rx_state: RxHeader, req_state: ReqIdle, default: '0};

  ctrl_regs_t                          ctrl_d;
  logic       [$bits(ctrl_regs_t)-1:0] ctrl_bits;
  ctrl_regs_t                          ctrl_q;

  assign ctrl_d = '{
          rx_state: rx_state_d,
          fill_flags: fill_flags_d,
          req_state: req_state_d,
          strip: strip_d,
          fwd_drop: fwd_drop_d
      };

  wwk_tmr_reg #(
      .Width     ($bits(ctrl_regs_t)),
      .TmrEnable (Cfg.TmrEnable),
      .ResetValue(CtrlReset)
  ) u_ctrl_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ctrl_d),
      .q_o       (ctrl_bits),
      .disagree_o(tmr_err_o)
  );

  assign ctrl_q = ctrl_regs_t'(ctrl_bits);
  assign rx_state_q = ctrl_q.rx_state;
  assign fill_flags_q = ctrl_q.fill_flags;
  assign req_state_q = ctrl_q.req_state;
  assign strip_q = ctrl_q.strip;
  assign fwd_drop_q = ctrl_q.fwd_drop;

  wwk_parity_reg #(
      .Width    ($bits(header_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_held_header (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (held_header_d),
      .q_o   (held_header_q),
      .ok_o  (header_ok)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "input buffer depth %0d is below two", Depth);
    assert (PortIndex < NumPorts)
    else $fatal(1, "port index %0d out of range", PortIndex);
  end

  // Slot and lookup shadows
  logic slot_busy_q;
  logic lookup_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q   <= 1'b0;
      lookup_busy_q <= 1'b0;
    end else begin
      if (alloc_req_o.load) begin
        slot_busy_q <= 1'b1;
      end else if (alloc_rsp_i.grant || alloc_rsp_i.invalid || alloc_rsp_i.retry
          || alloc_req_o.withdraw) begin
        slot_busy_q <= 1'b0;
      end
      if (lookup_req_o.valid && lookup_gnt_i) begin
        lookup_busy_q <= 1'b1;
      end else if (rsp_hit) begin
        lookup_busy_q <= 1'b0;
      end
    end
  end

  // Buffer
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_write |-> !buf_full)
  else $error("input %0d buffer overflow", PortIndex);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !buf_empty)
  else $error("input %0d buffer underflow", PortIndex);

  a_fill_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> buf_started)
  else $error("input %0d buffer lost its fill mark", PortIndex);

  a_write_at_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_write |-> $onehot(
      write_onehot[Depth-1:0]
  ))
  else $error("input %0d buffer write outside the entries", PortIndex);

  // Receive handshake
  // Checked one edge late because a reset held from time zero has no falling edge.
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !rx_ready_o)
  else $error("input %0d ready during reset", PortIndex);

  a_ready_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_ready_o |-> !buf_full)
  else $error("input %0d ready with a full buffer", PortIndex);

  a_write_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_write && rx_state_q != RxSpill |-> rx_ready_o)
  else $error("input %0d stored a character while not ready", PortIndex);

  a_spill_no_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_state_q == RxSpill |-> !rx_ready_o)
  else $error("input %0d ready while an EEP is pending", PortIndex);

  a_one_held_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_ready_o && rx_state_q == RxHeader |-> req_state_q == ReqIdle)
  else $error("input %0d ready for a header while one is held", PortIndex);

  a_spill_on_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_state_q == RxBody && link_lost && !(rx_accept && rx_char_i.flag)
      |=> rx_state_q == RxSpill)
  else $error("input %0d lost its link mid-packet without an EEP", PortIndex);

  // Forwarding
  a_free_means_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_free && req_state_q == ReqIdle |-> buf_empty)
  else $error("input %0d holds characters of no packet", PortIndex);

  a_fwd_owns_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_o |-> owned_i && room_i)
  else $error("input %0d wrote an output it does not own or that has no room", PortIndex);

  a_fwd_or_abandon :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({fwd_valid_o, abandon_o}))
  else $error("input %0d wrote and abandoned in one cycle", PortIndex);

  a_abandon_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon_o |-> owned_i)
  else $error("input %0d abandoned an output it does not hold", PortIndex);

  // The send state is read from the allocator's owner registers, so their timing is checked.
  a_owned_until_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owned_i && !(fwd_valid_o && head_char.flag) && !abandon_o |=> owned_i)
  else $error("input %0d lost its output before the end marker", PortIndex);

  a_drop_owns_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_drop_q |-> !owned_i || alloc_rsp_i.grant)
  else $error("input %0d drops while it owns an output", PortIndex);

  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_i.grant && !fwd_free |-> abandon_o)
  else $error("input %0d kept a second output", PortIndex);

  a_grant_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_i.grant |-> slot_busy_q || $past(
      alloc_req_o.withdraw
  ))
  else $error("input %0d granted without a request", PortIndex);

  a_withdraw_then_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_o.withdraw ##1 alloc_rsp_i.grant |-> abandon_o)
  else $error("input %0d kept a grant it had withdrawn", PortIndex);

  // Allocator request
  a_load_into_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_req_o.load |-> !slot_busy_q)
  else $error("input %0d loaded a busy slot", PortIndex);

  a_load_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_o.load |-> alloc_req_o.mask != '0 && (alloc_req_o.mask & ~allowed) == '0)
  else $error("input %0d loaded an empty or disabled mask", PortIndex);

  a_no_load_withdraw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alloc_req_o.load, alloc_req_o.withdraw}
  ))
  else $error("input %0d loaded and withdrew in one cycle", PortIndex);

  a_arm_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_o.arm && slot_busy_q && !alloc_rsp_i.grant && !alloc_rsp_i.invalid
      && !alloc_rsp_i.retry && !alloc_req_o.withdraw |=> alloc_req_o.arm)
  else $error("input %0d dropped arm before its grant", PortIndex);

  // Lookup
  a_no_withdraw_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_o.withdraw |-> !lookup_busy_q && !lookup_req_o.valid)
  else $error("input %0d withdrew during a lookup", PortIndex);

  a_no_lookup_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_req_o.valid |-> !lookup_busy_q)
  else $error("input %0d started a lookup during another", PortIndex);

  // An upset of the held header withdraws the lookup until the header is copied back.
  a_lookup_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_req_o.valid && !lookup_gnt_i ##1 header_ok |-> lookup_req_o.valid && $stable(
      lookup_req_o.header
  ))
  else $error("input %0d dropped a lookup before its grant", PortIndex);

  a_lookup_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_req_o.valid && lookup_gnt_i |=> !lookup_req_o.valid)
  else $error("input %0d held a granted lookup", PortIndex);

  a_lookup_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_req_o.valid |-> lookup_req_o.header >= HdrLogicalFirst
      && lookup_req_o.header <= HdrLogicalLast)
  else $error("input %0d looked up a non-logical header", PortIndex);

  // Held header
  a_repair_from_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_repair |-> !buf_empty && !head_char.flag && head_char.data >= HdrLogicalFirst
      && head_char.data <= HdrLogicalLast)
  else $error("input %0d copied its held header from no logical header", PortIndex);

  a_failed_header_not_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_state_q == ReqLoad && !header_usable |-> !alloc_req_o.load)
  else $error("input %0d loaded a request from a held header that failed its check", PortIndex);

  // Timeout count
  a_parity_no_expire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ticks_ok |-> !timeout_o)
  else $error("input %0d timed out on a count that failed its check", PortIndex);
`endif

endmodule

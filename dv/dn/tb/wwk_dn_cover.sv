// Cover points of the dual-network interface's test plan, bound into its top level.
module wwk_dn_cover
  import wwk_pkg::char_t;
  import wwk_dn_pkg::*;
#(
    parameter dn_cfg_t Cfg = wwk_dn_pkg::DefaultCfg
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input char_t                                  host_tx_char_i,
    input logic                                   host_tx_valid_i,
    input logic                                   host_tx_ready_o,
    input char_t                    [NumNets-1:0] net_tx_char_o,
    input logic                     [NumNets-1:0] net_tx_valid_o,
    input logic                     [NumNets-1:0] net_tx_ready_i,
    input char_t                    [NumNets-1:0] net_rx_char_i,
    input logic                     [NumNets-1:0] net_rx_valid_i,
    input logic                     [NumNets-1:0] net_rx_ready_o,
    input logic                     [NumNets-1:0] net_link_up_i,
    input logic                     [NumNets-1:0] net_link_err_i,
    input wwk_pkg::apb_req_t                      apb_req_i,
    input wwk_pkg::apb_rsp_t                      apb_rsp_o,
    input logic                                   irq_o,
    input dn_ctrl_t                               ctrl,
    input dn_status_t                             status,
    input dn_event_t                              events,
    input link_req_t                [NumNets-1:0] link_req,
    input check_rsp_t               [NumNets-1:0] check_rsp,
    input logic                     [NumNets-1:0] rx_bad,
    input logic                     [NumNets-1:0] rx_cut,
    input logic                                   filter_parity_err
);

  localparam int unsigned CountLimit = Cfg.BufChars + 1;
  localparam int unsigned CharCountW = $clog2(CountLimit + 1);
  localparam int unsigned NumCounters = 17;
  localparam int unsigned OccupancyW = $clog2(Cfg.FilterEntries + 1) + 1;

  typedef logic [CharCountW-1:0] char_count_t;

  logic [NumNets-1:0] link_lost;

  assign link_lost = ~net_link_up_i | net_link_err_i;

  // RECEIVED COPIES
  // Each copy is classified from the network port as the receive table orders it.
  logic        [NumNets-1:0] rx_take;
  logic        [NumNets-1:0] rx_open_q;
  char_count_t [NumNets-1:0] rx_count_q;
  logic        [NumNets-1:0] rx_wrong_dest_q;
  logic        [NumNets-1:0] rx_bad_source_q;
  tag_t        [NumNets-1:0] rx_tag_q;
  logic        [NumNets-1:0] rx_eop;
  logic        [NumNets-1:0] rx_eep;
  logic        [NumNets-1:0] rx_cut_down;
  logic        [NumNets-1:0] rx_cut_error;
  logic        [NumNets-1:0] rx_short;
  logic        [NumNets-1:0] rx_long;
  logic        [NumNets-1:0] rx_good_eop;
  logic        [NumNets-1:0] rx_good_eop_q;
  tag_t        [NumNets-1:0] rx_eop_tag_q;

  for (genvar net = 0; net < NumNets; net++) begin : gen_rx
    char_t data;

    assign data = net_rx_char_i[net];
    assign rx_take[net] = net_rx_valid_i[net] && net_rx_ready_o[net];

    // An end marker taken in the cycle of an error pulse still completes its copy.
    assign rx_eop[net] = rx_take[net] && net_link_up_i[net] && data.flag && !data.data[0];
    assign rx_eep[net] = rx_take[net] && net_link_up_i[net] && data.flag && data.data[0];
    assign rx_cut_down[net] = rx_open_q[net] && !net_link_up_i[net];
    assign rx_cut_error[net] = rx_open_q[net] && net_link_up_i[net] && net_link_err_i[net]
        && !(rx_take[net] && data.flag);

    assign rx_short[net] = rx_count_q[net] < char_count_t'(TagChars);
    assign rx_long[net] = rx_count_q[net] > char_count_t'(Cfg.BufChars);
    assign rx_good_eop[net] = rx_eop[net] && !rx_short[net] && !rx_long[net]
        && !rx_wrong_dest_q[net] && !rx_bad_source_q[net];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_open_q[net]       <= 1'b0;
        rx_count_q[net]      <= '0;
        rx_wrong_dest_q[net] <= 1'b0;
        rx_bad_source_q[net] <= 1'b0;
        rx_tag_q[net]        <= '0;
        rx_good_eop_q[net]   <= 1'b0;
        rx_eop_tag_q[net]    <= '0;
      end else begin
        rx_good_eop_q[net] <= rx_good_eop[net];
        if (rx_good_eop[net]) begin
          rx_eop_tag_q[net] <= rx_tag_q[net];
        end

        if (!net_link_up_i[net] || (net_link_err_i[net] && !(rx_take[net] && data.flag))) begin
          rx_open_q[net]       <= 1'b0;
          rx_count_q[net]      <= '0;
          rx_wrong_dest_q[net] <= 1'b0;
          rx_bad_source_q[net] <= 1'b0;
        end else if (rx_take[net] && data.flag) begin
          rx_open_q[net]       <= 1'b0;
          rx_count_q[net]      <= '0;
          rx_wrong_dest_q[net] <= 1'b0;
          rx_bad_source_q[net] <= 1'b0;
        end else if (rx_take[net]) begin
          rx_open_q[net] <= 1'b1;
          if (rx_count_q[net] != char_count_t'(CountLimit)) begin
            rx_count_q[net] <= rx_count_q[net] + 1'b1;
          end
          case (rx_count_q[net])
            char_count_t'(0): rx_wrong_dest_q[net] <= data.data != ctrl.node_addr;
            char_count_t'(1): begin
              rx_bad_source_q[net]    <= data.data < 8'd32 || data.data == 8'd255;
              rx_tag_q[net].source    <= data.data;
            end
            char_count_t'(2): rx_tag_q[net].sequence_number[15:8] <= data.data;
            char_count_t'(3): rx_tag_q[net].sequence_number[7:0] <= data.data;
            default: ;
          endcase
        end
      end
    end
  end

  // HOST PACKETS
  logic host_take;
  logic host_open_q;
  logic host_header_ok_q;
  logic host_copied_q;
  logic host_waiting_header_ok;
  logic host_header_ok;

  assign host_take = host_tx_valid_i && host_tx_ready_o;
  assign host_waiting_header_ok = host_tx_valid_i && !host_tx_char_i.flag
      && host_tx_char_i.data >= 8'd32 && host_tx_char_i.data != 8'd255;

  // The discard may be counted before the waiting header is taken.
  assign host_header_ok = host_open_q ? host_header_ok_q : host_waiting_header_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_open_q      <= 1'b0;
      host_header_ok_q <= 1'b0;
      host_copied_q    <= 1'b0;
    end else begin
      if (host_take && !host_open_q) begin
        host_header_ok_q <= host_waiting_header_ok;
        host_copied_q    <= 1'b0;
      end
      if (|events.sent) begin
        host_copied_q <= 1'b1;
      end
      if (host_take) begin
        host_open_q <= !host_tx_char_i.flag;
      end
    end
  end

  // TRANSMITTED COPIES
  logic [NumNets-1:0]           tx_active_q;
  logic [NumNets-1:0]           tx_take;
  logic [NumNets-1:0][     2:0] tx_index_q;
  logic [NumNets-1:0][     7:0] tx_seq_high_q;
  logic [NumNets-1:0][SeqW-1:0] tx_last_seq_q;
  logic [NumNets-1:0]           tx_wrap;

  assign tx_take = net_tx_valid_o & net_tx_ready_i;

  for (genvar net = 0; net < NumNets; net++) begin : gen_tx
    assign tx_wrap[net] = tx_take[net] && !net_tx_char_o[net].flag && tx_index_q[net] == 3'd3
        && tx_last_seq_q[net] == '1 && {tx_seq_high_q[net], net_tx_char_o[net].data} == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tx_active_q[net]   <= 1'b0;
        tx_index_q[net]    <= '0;
        tx_seq_high_q[net] <= '0;
        tx_last_seq_q[net] <= '0;
      end else begin
        if (events.sent[net]) begin
          tx_active_q[net] <= 1'b1;
        end else if (link_lost[net] || link_req[net].abandon
            || (link_req[net].valid && link_req[net].character.flag)) begin
          tx_active_q[net] <= 1'b0;
        end

        if (link_lost[net]) begin
          tx_index_q[net] <= '0;
        end else if (tx_take[net]) begin
          if (net_tx_char_o[net].flag) begin
            tx_index_q[net] <= '0;
          end else if (tx_index_q[net] != 3'd4) begin
            tx_index_q[net] <= tx_index_q[net] + 1'b1;
          end
          if (!net_tx_char_o[net].flag && tx_index_q[net] == 3'd2) begin
            tx_seq_high_q[net] <= net_tx_char_o[net].data;
          end
          if (!net_tx_char_o[net].flag && tx_index_q[net] == 3'd3) begin
            tx_last_seq_q[net] <= {tx_seq_high_q[net], net_tx_char_o[net].data};
          end
        end
      end
    end
  end

  // TWIN FILTER
  // Entries held follow the filter's events, and the aging steps follow the schedule of
  // AGE_PERIOD ticks, the period being reloaded at every step.
  logic                  verdict;
  logic                  verdict_twin;
  logic [OccupancyW-1:0] occupancy_q;
  logic [ OccupancyW:0]  occupancy_next;
  logic [AgePeriodW-1:0] age_ticks_q;
  logic [AgePeriodW-1:0] age_ticks_base;
  logic [AgePeriodW-1:0] age_period_q;
  logic [AgePeriodW-1:0] age_period_now;
  logic                  age_step;  // the filter's aging step, a cycle after the completing tick
  logic                  age_due;

  assign verdict = check_rsp[0].valid || check_rsp[1].valid;
  assign verdict_twin = (check_rsp[0].valid && check_rsp[0].twin)
      || (check_rsp[1].valid && check_rsp[1].twin);
  // The tick count and the period restart at the step, which reads AGE_PERIOD as it stands then.
  assign age_ticks_base = age_step ? '0 : age_ticks_q;
  assign age_period_now = age_step ? ctrl.age_period : age_period_q;
  assign age_due = ctrl.age_tick && age_ticks_base + 1'b1 >= age_period_now;

  always_comb begin
    occupancy_next = {1'b0, occupancy_q};
    if (verdict && !verdict_twin && !filter_parity_err) begin
      occupancy_next += 1'b1;
    end
    if (verdict_twin) begin
      occupancy_next -= (OccupancyW + 1)'(filter_parity_err ? 2 : 1);
    end
    if (events.evicted) begin
      occupancy_next -= 1'b1;
    end
    occupancy_next -= (OccupancyW + 1)'(events.expired);
    if (occupancy_next[OccupancyW]) begin
      occupancy_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q  <= '0;
      age_ticks_q  <= '0;
      age_period_q <= AgePeriodW'(Cfg.AgeMax);
      age_step     <= 1'b0;
    end else begin
      occupancy_q <= occupancy_next[OccupancyW-1:0];
      age_ticks_q  <= age_ticks_base + AgePeriodW'(ctrl.age_tick);
      age_period_q <= age_period_now;
      age_step     <= age_due;
    end
  end

  // HOST RECEIVE
  logic [CountW-1:0] unread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else begin
      unread_q <= unread_q + CountW'(verdict && !verdict_twin) - CountW'(events.delivered);
    end
  end

  // QUIET TIME
  logic quiet_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_waited_q <= 1'b0;
    end else if (host_take) begin
      quiet_waited_q <= 1'b0;
    end else if (status.quiet && host_tx_valid_i) begin
      quiet_waited_q <= 1'b1;
    end
  end

  // INTERRUPT AND COUNTERS
  logic                   irq_q;
  logic                   apb_read_done;
  logic [NumCounters-1:0] saturated_read;

  assign apb_read_done = apb_req_i.psel && apb_req_i.penable && !apb_req_i.pwrite && apb_rsp_o.pready;

  always_comb begin
    for (int unsigned counter = 0; counter < NumCounters; counter++) begin
      saturated_read[counter] = apb_read_done && apb_rsp_o.prdata[15:0] == 16'hFFFF
          && apb_req_i.paddr[11:2] == 10'(('h040 >> 2) + counter);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_o;
    end
  end

  // STATE BEFORE RESET
  // Every flop above is cleared by reset, so what was busy is sampled on the clock outside
  // reset and recorded at the first edge inside it.
  typedef struct packed {
    logic host_sending;
    logic copy_receiving;
    logic committed_unread;
    logic between_twins;
    logic apb_access;
    logic quiet;
  } busy_t;

  busy_t      busy;
  busy_t      busy_q;
  busy_t      reset_case_q;
  logic       running_q;
  logic       reset_steady_q;
  logic       reset_long_q;
  logic [3:0] reset_cycles_q;
  real        edge_time_q;
  real        edge_period_q;

  assign busy = '{
      host_sending: host_open_q || (|tx_active_q),
      copy_receiving: |rx_open_q,
      committed_unread: unread_q != '0,
      between_twins: occupancy_q != '0,
      apb_access: apb_req_i.psel,
      quiet: status.quiet
  };

  // Every cocotb test restarts the clock and resets the interface at its start, whatever the
  // test before it left. Those resets are not the cases of the plan, so a reset counts only
  // when the clock ran into it at its usual period.
  always @(posedge clk_i) begin : sample
    real  edge_gap;
    logic steady;

    edge_gap = $realtime - edge_time_q;
    steady = edge_period_q > 0.0 && edge_gap > edge_period_q - 0.001 && edge_gap < edge_period_q + 0.001;
    edge_period_q <= edge_gap;
    edge_time_q   <= $realtime;

    running_q    <= rst_ni;
    reset_case_q <= running_q && !rst_ni && steady ? busy_q : '0;
    reset_long_q <= rst_ni && !running_q && reset_steady_q && reset_cycles_q >= 4'd8;
    if (rst_ni) begin
      busy_q         <= busy;
      reset_cycles_q <= '0;
    end else if (reset_cycles_q != '1) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
    if (running_q && !rst_ni) begin
      reset_steady_q <= steady;
    end
  end

  // VERDICTS
  verdict_commit_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_rsp[0].valid && !check_rsp[0].twin);
  verdict_commit_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_rsp[1].valid && !check_rsp[1].twin);
  verdict_twin_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_rsp[0].valid && check_rsp[0].twin);
  verdict_twin_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_rsp[1].valid && check_rsp[1].twin);

  twins_eop_same_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_good_eop[0] && rx_good_eop[1] && rx_tag_q[0] == rx_tag_q[1] ##[1:4] verdict_twin);
  twins_eop_adjacent_cycles :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ((rx_good_eop[0] && rx_good_eop_q[1] && rx_tag_q[0] == rx_eop_tag_q[1])
      || (rx_good_eop[1] && rx_good_eop_q[0] && rx_tag_q[1] == rx_eop_tag_q[0]))
      ##[1:4] verdict_twin);

  // RECEIVE DISCARDS
  discard_eep_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_eep[0] ##[0:4] rx_cut[0]);
  discard_eep_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_eep[1] ##[0:4] rx_cut[1]);
  discard_link_down_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_cut_down[0] ##[0:4] rx_cut[0]);
  discard_link_down_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_cut_down[1] ##[0:4] rx_cut[1]);
  discard_link_error_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_cut_error[0] ##[0:4] rx_cut[0]);
  discard_link_error_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_cut_error[1] ##[0:4] rx_cut[1]);
  discard_short_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_eop[0] && rx_short[0] ##[0:4] rx_bad[0]);
  discard_short_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_eop[1] && rx_short[1] ##[0:4] rx_bad[1]);
  discard_destination_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_eop[0] && rx_wrong_dest_q[0] ##[0:4] rx_bad[0]);
  discard_destination_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_eop[1] && rx_wrong_dest_q[1] ##[0:4] rx_bad[1]);
  discard_source_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_eop[0] && rx_bad_source_q[0] ##[0:4] rx_bad[0]);
  discard_source_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_eop[1] && rx_bad_source_q[1] ##[0:4] rx_bad[1]);
  discard_long_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_eop[0] && rx_long[0] ##[0:4] rx_bad[0]);
  discard_long_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_eop[1] && rx_long[1] ##[0:4] rx_bad[1]);

  // TRANSMIT DISCARDS
  tx_abandon_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.abandoned[0]);
  tx_abandon_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.abandoned[1]);
  tx_discard_no_network :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      events.tx_discarded && host_header_ok && !host_copied_q);
  tx_discard_invalid_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.tx_discarded && !host_header_ok);
  tx_copy_link_loss_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_active_q[0] && link_lost[0]);
  tx_copy_link_loss_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_active_q[1] && link_lost[1]);
  sequence_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |tx_wrap);

  // FILTER AGING
  filter_eviction :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.evicted);
  filter_expiry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.expired != '0);
  verdict_at_age_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) verdict && age_step);

  // QUIET TIME
  quiet_host_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status.quiet && host_tx_valid_i);
  quiet_first_packet_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !status.quiet && quiet_waited_q && host_take);

  // RESET
  reset_host_sending :
  cover property (@(posedge clk_i) reset_case_q.host_sending);
  reset_copy_receiving :
  cover property (@(posedge clk_i) reset_case_q.copy_receiving);
  reset_committed_unread :
  cover property (@(posedge clk_i) reset_case_q.committed_unread);
  reset_between_twins :
  cover property (@(posedge clk_i) reset_case_q.between_twins);
  reset_apb_access :
  cover property (@(posedge clk_i) reset_case_q.apb_access);
  reset_quiet_time :
  cover property (@(posedge clk_i) reset_case_q.quiet);
  reset_held_long :
  cover property (@(posedge clk_i) reset_long_q);

  // INTERRUPT AND COUNTERS
  irq_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o && !irq_q);

  counter_saturated_sent_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[0]);
  counter_saturated_sent_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[1]);
  counter_saturated_abandoned_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[2]);
  counter_saturated_abandoned_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[3]);
  counter_saturated_tx_discarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[4]);
  counter_saturated_bad_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[5]);
  counter_saturated_bad_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[6]);
  counter_saturated_cut_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[7]);
  counter_saturated_cut_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[8]);
  counter_saturated_twins :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[9]);
  counter_saturated_delivered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[10]);
  counter_saturated_evictions :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[11]);
  counter_saturated_expiries :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[12]);
  counter_saturated_parity_errors :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[13]);
  counter_saturated_disagree_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[14]);
  counter_saturated_disagree_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[15]);
  counter_saturated_disagree_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_read[16]);

endmodule

bind wwk_dual_net wwk_dn_cover #(.Cfg(Cfg)) u_cover (.*);

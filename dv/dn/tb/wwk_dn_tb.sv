// Flat-signal harness of the dual-network interface for cocotb, with a bulk host source looped back.
module wwk_dn_tb
  import wwk_pkg::CharW;
  import wwk_pkg::char_t;
  import wwk_pkg::CharEop;
  import wwk_pkg::apb_req_t;
  import wwk_pkg::apb_rsp_t;
  import wwk_dn_pkg::NumNets;
  import wwk_dn_pkg::SeqW;
  import wwk_dn_pkg::dn_cfg_t;
(
    input  logic                      clk,
    input  logic                      rst_n,

    // HOST
    input  logic [CharW-1:0]          host_tx_char,
    input  logic                      host_tx_valid,
    output logic                      host_tx_ready,
    output logic [CharW-1:0]          host_rx_char,
    output logic                      host_rx_valid,
    input  logic                      host_rx_ready,

    // NETWORKS
    // network A sits at index 0 of every vector
    output logic [NumNets*CharW-1:0]  net_tx_char,
    output logic [NumNets-1:0]        net_tx_valid,
    input  logic [NumNets-1:0]        net_tx_ready,
    input  logic [NumNets*CharW-1:0]  net_rx_char,
    input  logic [NumNets-1:0]        net_rx_valid,
    output logic [NumNets-1:0]        net_rx_ready,
    input  logic [NumNets-1:0]        net_link_up,
    input  logic [NumNets-1:0]        net_link_err,

    // APB
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [2:0]                apb_pprot,
    input  logic [11:0]               apb_paddr,
    input  logic [31:0]               apb_pwdata,
    input  logic [3:0]                apb_pstrb,
    output logic                      apb_pready,
    output logic [31:0]               apb_prdata,
    output logic                      apb_pslverr,

    output logic                      irq,

    // BULK SOURCE
    input  logic                      bulk_start,     // pulse: send bulk_count packets
    input  logic [31:0]               bulk_count,
    input  logic [SeqW-1:0]           bulk_seq_first, // sequence number the first copy must carry
    output logic                      bulk_busy,
    output logic [31:0]               bulk_sent,
    output logic [31:0]               bulk_copies,
    output logic [31:0]               bulk_delivered,
    output logic [31:0]               bulk_errors
);

  // Short aging so that the quiet time is 3 x 16 x 16 = 768 cycles. WWK_DN_FILTER_ENTRIES
  // gives the small filter that some tests need.
`ifdef WWK_DN_FILTER_ENTRIES
  localparam int unsigned TestFilterEntries = `WWK_DN_FILTER_ENTRIES;
`else
  localparam int unsigned TestFilterEntries = wwk_dn_pkg::DefaultCfg.FilterEntries;
`endif

  localparam dn_cfg_t TestCfg = '{
      TmrEnable: wwk_dn_pkg::DefaultCfg.TmrEnable,
      BufChars: wwk_dn_pkg::DefaultCfg.BufChars,
      CommitDepth: wwk_dn_pkg::DefaultCfg.CommitDepth,
      FilterEntries: TestFilterEntries,
      AgeTickCycles: 16,
      AgeMax: 16,
      PrescaleReset: wwk_dn_pkg::DefaultCfg.PrescaleReset,
      TimeoutReset: wwk_dn_pkg::DefaultCfg.TimeoutReset,
      NodeAddrReset: wwk_dn_pkg::DefaultCfg.NodeAddrReset
  };

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  assign apb_req = '{
      psel: apb_psel,
      penable: apb_penable,
      pwrite: apb_pwrite,
      pprot: apb_pprot,
      paddr: apb_paddr,
      pwdata: apb_pwdata,
      pstrb: apb_pstrb
  };
  assign apb_pready = apb_rsp.pready;
  assign apb_prdata = apb_rsp.prdata;
  assign apb_pslverr = apb_rsp.pslverr;

  // BULK SOURCE
  // Packets of a header and EOP, every network taking each character at once and handing it
  // straight back to its own receiver, and the host taking every character. Each copy's
  // sequence number is checked against a counter of its own network.
  logic [31:0]              bulk_left;
  logic                     bulk_eop;
  logic                     bulk_sending;
  logic [3:0]               bulk_tail;
  logic [SeqW-1:0]          expect_seq[NumNets];
  logic [2:0]               copy_index[NumNets];
  char_t                    dut_host_char;
  logic                     dut_host_valid;
  logic                     dut_host_ready;
  logic [NumNets-1:0]       dut_tx_ready;
  logic [NumNets*CharW-1:0] dut_rx_char;
  logic [NumNets-1:0]       dut_rx_valid;
  logic [NumNets-1:0]       loop_moves;
  logic                     host_moves;
  char_t                    tx_char[NumNets];
  logic [2:0]               copy_ends;
  logic [2:0]               copy_errors;

  // The harness keeps the ports until nothing has moved for 15 cycles after the last packet.
  assign bulk_sending   = bulk_left != 0;
  assign bulk_busy      = bulk_sending || bulk_tail != 0;
  assign dut_host_char  = bulk_sending ? (bulk_eop ? CharEop : char_t'(9'd40)) : char_t'(host_tx_char);
  assign dut_host_valid = bulk_sending ? 1'b1 : host_tx_valid;
  assign dut_host_ready = bulk_busy ? 1'b1 : host_rx_ready;
  assign dut_tx_ready   = bulk_busy ? net_link_up & net_rx_ready : net_tx_ready;
  assign dut_rx_char    = bulk_busy ? net_tx_char : net_rx_char;
  assign dut_rx_valid   = bulk_busy ? net_link_up & net_tx_valid : net_rx_valid;
  assign loop_moves     = net_tx_valid & dut_tx_ready;
  assign host_moves     = host_rx_valid && dut_host_ready;

  for (genvar n = 0; n < NumNets; n++) begin : g_unpack
    assign tx_char[n] = char_t'(net_tx_char[n*CharW+:CharW]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_left   <= '0;
      bulk_tail   <= '0;
      bulk_eop    <= 1'b0;
      bulk_sent   <= '0;
      bulk_copies <= '0;
      bulk_delivered <= '0;
      bulk_errors <= '0;
      for (int n = 0; n < NumNets; n++) begin
        expect_seq[n] <= '0;
        copy_index[n] <= '0;
      end
    end else if (bulk_start && !bulk_busy) begin
      bulk_left   <= bulk_count;
      bulk_eop    <= 1'b0;
      bulk_sent   <= '0;
      bulk_copies <= '0;
      bulk_delivered <= '0;
      bulk_errors <= '0;
      for (int n = 0; n < NumNets; n++) begin
        expect_seq[n] <= bulk_seq_first;
        copy_index[n] <= '0;
      end
    end else begin
      if (bulk_sending && host_tx_ready) begin
        bulk_eop <= !bulk_eop;
        if (bulk_eop) begin
          bulk_left <= bulk_left - 1;
          bulk_sent <= bulk_sent + 1;
        end
      end
      if (bulk_busy && (bulk_sending || loop_moves != 0 || host_moves)) begin
        bulk_tail <= 4'd15;
      end else if (bulk_tail != 0) begin
        bulk_tail <= bulk_tail - 1'b1;
      end
      if (bulk_busy && host_moves && host_rx_char[CharW-1]) bulk_delivered <= bulk_delivered + 1;

      // copy check on every network
      bulk_copies <= bulk_copies + 32'(copy_ends);
      bulk_errors <= bulk_errors + 32'(copy_errors);
      for (int n = 0; n < NumNets; n++) begin
        if (bulk_busy && loop_moves[n]) begin
          copy_index[n] <= tx_char[n].flag ? 3'd0 : copy_index[n] + 3'd1;
          if (tx_char[n].flag) expect_seq[n] <= expect_seq[n] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    copy_ends   = '0;
    copy_errors = '0;
    for (int n = 0; n < NumNets; n++) begin
      if (bulk_busy && loop_moves[n]) begin
        if (tx_char[n].flag) copy_ends++;
        case (copy_index[n])
          3'd0: copy_errors += 3'(tx_char[n] != char_t'(9'd40));
          3'd2: copy_errors += 3'(tx_char[n] != {1'b0, expect_seq[n][15:8]});
          3'd3: copy_errors += 3'(tx_char[n] != {1'b0, expect_seq[n][7:0]});
          3'd4: copy_errors += 3'(tx_char[n] != CharEop);
          default: ;
        endcase
      end
    end
  end

`ifdef WWK_DN_NETLIST
  // The synthesized netlist has no parameters and holds the default configuration.
  wwk_dual_net u_dual_net (
`else
  wwk_dual_net #(
      .Cfg(TestCfg)
  ) u_dual_net (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .host_tx_char_i (dut_host_char),
      .host_tx_valid_i(dut_host_valid),
      .host_tx_ready_o(host_tx_ready),
      .host_rx_char_o (host_rx_char),
      .host_rx_valid_o(host_rx_valid),
      .host_rx_ready_i(dut_host_ready),
      .net_tx_char_o  (net_tx_char),
      .net_tx_valid_o (net_tx_valid),
      .net_tx_ready_i (dut_tx_ready),
      .net_rx_char_i  (dut_rx_char),
      .net_rx_valid_i (dut_rx_valid),
      .net_rx_ready_o (net_rx_ready),
      .net_link_up_i  (net_link_up),
      .net_link_err_i (net_link_err),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .irq_o          (irq)
  );

endmodule

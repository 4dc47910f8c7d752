// Routing table: shared lookup pipeline, reset-time clear and configuration access on one RAM.
module wwk_route_table #(
    parameter  wwk_pkg::cfg_t Cfg          = wwk_pkg::DefaultCfg,
    parameter  type           lookup_req_t = wwk_pkg::lookup_req_t,
    parameter  type           lookup_rsp_t = wwk_pkg::lookup_rsp_t,
    parameter  type           table_req_t  = wwk_pkg::table_req_t,
    parameter  type           table_rsp_t  = wwk_pkg::table_rsp_t,
    localparam int unsigned   NumPorts     = Cfg.NumPorts
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // LOOKUPS
    input  lookup_req_t [             NumPorts-1:0] lookup_req_i,
    output logic        [             NumPorts-1:0] lookup_gnt_o,
    output lookup_rsp_t                             lookup_rsp_o,
    // CONFIGURATION ACCESS
    input  table_req_t                              cfg_req_i,
    output table_rsp_t                              cfg_rsp_o,
    output logic                                    ready_o,
    // SCRUBBER
    input  logic        [wwk_pkg::ScrubPeriodW-1:0] scrub_period_i,
    // EVENTS
    output logic                                    ecc_corrected_o,
    output logic                                    ecc_uncorrectable_o,
    output logic        [ wwk_pkg::TableIndexW-1:0] ecc_index_o,
    output logic        [                      2:0] tmr_err_o
);

  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned Words = wwk_pkg::TableWords;
  localparam int unsigned IndexW = wwk_pkg::TableIndexW;
  localparam int unsigned DataW = wwk_pkg::TableDataW;
  localparam int unsigned CheckW = wwk_pkg::TableCheckW;
  localparam int unsigned WordW = wwk_pkg::TableWordW;
  localparam int unsigned WaitLimit = Cfg.TableWaitLimit;
  localparam int unsigned WaitW = $clog2(WaitLimit + 1);

  typedef logic [PortW-1:0] port_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [WaitW-1:0] wait_t;
  typedef wwk_pkg::route_entry_t entry_t;

  // RAM access in flight, one cycle after the address is taken
  typedef struct packed {
    logic  lookup;
    logic  cfg;
    logic  read;
    port_t port;
  } access_t;

  // Response register
  typedef struct packed {
    logic  lookup;
    logic  cfg;
    port_t port;
  } answer_t;

  // CHECK BITS
  // The check bits are written as zero and ignored on read, because SECDED is not built yet.
  function automatic word_t encode_word(entry_t entry);
    return {CheckW'(0), entry};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t decode_word(word_t word);
    return entry_t'(word[DataW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam word_t ClearWord = encode_word('0);

  // CONTROL STATE
  index_t  clear_index_q;
  index_t  clear_index_d;
  wait_t   wait_count_q;
  wait_t   wait_count_d;
  access_t access_q;
  access_t access_d;
  answer_t answer_q;
  answer_t answer_d;
  port_t   rotate_q;  // round-robin start, not triplicated
  port_t   rotate_d;

  logic    clearing;

  assign clearing = clear_index_q < index_t'(Words);
  assign ready_o  = !clearing;

  // LOOKUP ARBITRATION
  logic  [NumPorts-1:0] lookup_valid;
  logic  [NumPorts-1:0] upper_valid;
  logic  [NumPorts-1:0] candidates;
  logic  [NumPorts-1:0] lookup_pick;
  port_t                pick_port;
  logic  [         7:0] pick_header;
  logic                 lookup_any;

  // A pointer above the last port, left by an upset, finds no upper request, so the search
  // starts at port 0.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      lookup_valid[port] = lookup_req_i[port].valid;
      upper_valid[port]  = lookup_req_i[port].valid && port_t'(port) >= rotate_q;
    end
  end

  assign lookup_any  = |lookup_valid;
  assign candidates  = (|upper_valid) ? upper_valid : lookup_valid;
  assign lookup_pick = candidates & ~(candidates - 1'b1);

  always_comb begin
    pick_port   = '0;
    pick_header = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (lookup_pick[port]) begin
        pick_port |= port_t'(port);
        pick_header |= lookup_req_i[port].header;
      end
    end
  end

  // RAM SLOT
  // Order: clear, lookup, configuration access. A configuration access that has waited
  // WaitLimit cycles takes one slot ahead of the lookups.
  logic   config_pending;
  logic   config_urgent;
  logic   config_go;
  logic   lookup_go;
  logic   ram_ce;
  logic   ram_we;
  index_t ram_addr;
  word_t  ram_wdata;
  word_t  ram_rdata;

  assign config_pending = cfg_req_i.valid && !access_q.cfg && !answer_q.cfg;
  assign config_urgent = wait_count_q >= wait_t'(WaitLimit);
  assign lookup_go = ready_o && lookup_any && !(config_pending && config_urgent);
  assign config_go = ready_o && config_pending && !lookup_go;

  assign lookup_gnt_o = lookup_go ? lookup_pick : '0;

  always_comb begin
    ram_ce    = 1'b1;
    ram_we    = 1'b0;
    ram_addr  = clear_index_q;
    ram_wdata = ClearWord;
    if (clearing) begin
      ram_we = 1'b1;
    end else if (lookup_go) begin
      ram_addr = pick_header - wwk_pkg::HdrLogicalFirst;
    end else if (config_go) begin
      ram_we    = cfg_req_i.write;
      ram_addr  = cfg_req_i.index;
      ram_wdata = encode_word(cfg_req_i.entry);
    end else begin
      ram_ce = 1'b0;
    end
  end

  wwk_sram_sp #(
      .Words(Words),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // NEXT STATE
  always_comb begin
    clear_index_d = clear_index_q + index_t'(clearing);

    wait_count_d  = '0;
    if (config_pending && ready_o && !config_go) begin
      wait_count_d = wait_count_q + 1'b1;
    end

    access_d = '{
        lookup: lookup_go,
        cfg: config_go,
        read: lookup_go || (config_go && !cfg_req_i.write),
        port: pick_port
    };
    answer_d = '{lookup: access_q.lookup, cfg: access_q.cfg, port: access_q.port};

    rotate_d = rotate_q;
    if (lookup_go) begin
      rotate_d = (pick_port == port_t'(NumPorts - 1)) ? '0 : pick_port + 1'b1;
    end
  end

  // READ DATA
  // One register serves both responses, since only one word is read per cycle.
  entry_t read_entry_q;

  always_ff @(posedge clk_i) begin
    if (access_q.read) begin
      read_entry_q <= decode_word(ram_rdata);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= rotate_d;
    end
  end

  // CONTROL REGISTERS
  logic [2:0] clear_err;
  logic [2:0] wait_err;
  logic [2:0] access_err;
  logic [2:0] answer_err;

  wwk_tmr_reg #(
      .Width    (IndexW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_clear_index (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (clear_index_d),
      .q_o   (clear_index_q),
      .err_o (clear_err)
  );

  wwk_tmr_reg #(
      .Width    (WaitW),
      .TmrEnable(Cfg.TmrEnable)
  ) u_wait_count (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (wait_count_d),
      .q_o   (wait_count_q),
      .err_o (wait_err)
  );

  wwk_tmr_reg #(
      .Width    ($bits(access_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_access (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (access_d),
      .q_o   (access_q),
      .err_o (access_err)
  );

  wwk_tmr_reg #(
      .Width    ($bits(answer_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_answer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (answer_d),
      .q_o   (answer_q),
      .err_o (answer_err)
  );

  assign tmr_err_o = clear_err | wait_err | access_err | answer_err;

  // RESPONSES
  always_comb begin
    lookup_rsp_o               = '0;
    lookup_rsp_o.valid         = answer_q.lookup;
    lookup_rsp_o.port          = answer_q.port;
    lookup_rsp_o.entry         = read_entry_q;
    lookup_rsp_o.uncorrectable = 1'b0;

    cfg_rsp_o                  = '0;
    cfg_rsp_o.valid            = answer_q.cfg;
    cfg_rsp_o.entry            = read_entry_q;
    cfg_rsp_o.uncorrectable    = 1'b0;
  end

  // ECC EVENTS
  assign ecc_corrected_o     = 1'b0;
  assign ecc_uncorrectable_o = 1'b0;
  assign ecc_index_o         = '0;

  // The scrub period has no user until the scrubber is built.
  (* maybe_unused *) logic unused_scrub_period;
  assign unused_scrub_period = ^scrub_period_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic config_waiting;

  assign config_waiting = cfg_req_i.valid && !cfg_rsp_o.valid;

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_gnt_o))
  else $error("more than one lookup grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (lookup_gnt_o & ~lookup_valid) == '0)
  else $error("lookup grant without a request");

  logic [NumPorts-1:0]      lookup_answered;
  logic [NumPorts-1:0]      lookup_waiting;
  logic [NumPorts-1:0][7:0] lookup_header;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      lookup_answered[port] = lookup_rsp_o.valid && lookup_rsp_o.port == port_t'(port);
      lookup_waiting[port]  = lookup_valid[port] && !lookup_gnt_o[port];
      lookup_header[port]   = lookup_req_i[port].header;
    end
  end

  // The properties read module-level nets only, because Verilator 5.052 fired a |=> on a
  // generate-local net in every instance of the loop.
  // verilog_format: off
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_gnt_o[port] |-> ##2 lookup_answered[port])
    else $error("no lookup response two cycles after the grant to input %0d", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_answered[port] |-> $past(lookup_gnt_o[port], 2))
    else $error("lookup response to input %0d without a grant", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_gnt_o[port] |-> lookup_header[port] >= wwk_pkg::HdrLogicalFirst &&
        lookup_header[port] <= wwk_pkg::HdrLogicalLast)
    else $error("lookup of a header outside the logical range from input %0d", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_waiting[port] |=> lookup_valid[port])
    else $error("input %0d dropped its lookup before the grant", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_waiting[port] |=> $stable(lookup_header[port]))
    else $error("input %0d changed its header before the grant", port);
  end
  // verilog_format: on

  assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ready_o |-> !ram_ce || (ram_we && ram_addr == clear_index_q && ram_wdata == ClearWord))
  else $error("RAM access other than the clear before the table is ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ready_o |-> lookup_gnt_o == '0 && !config_go)
  else $error("lookup or configuration access granted before the table is ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> ready_o)
  else $error("table ready fell");

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_index_q <= index_t'(Words))
  else $error("clear index beyond the table");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count_q <= wait_t'(WaitLimit))
  else $error("configuration wait counter beyond its limit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) config_go |-> ##2 cfg_rsp_o.valid)
  else $error("no configuration response two cycles after the access");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_o && config_waiting |-> ##[1:WaitLimit+2] cfg_rsp_o.valid)
  else $error("configuration access not answered within %0d cycles", WaitLimit + 2);

  assert property (@(posedge clk_i) disable iff (!rst_ni) config_waiting |=> $stable(cfg_req_i))
  else $error("configuration request changed before its response");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
        cfg_req_i.valid |-> 32'(cfg_req_i.index) < Words)
  else $error("configuration access beyond the table");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lookup_rsp_o.valid && cfg_rsp_o.valid))
  else $error("lookup and configuration responses in one cycle");
`endif

endmodule

// Decode stage of the EDAC controller: SECDED checks, responses and the merge of partial writes.
module wwk_edac_decode
  import wwk_edac_pkg::*;
#(
    parameter edac_cfg_t Cfg = wwk_edac_pkg::DefaultCfg,
    parameter type rsp_t = wwk_edac_pkg::edac_rsp_t,
    localparam type push_t = struct packed {
      logic valid;
      rsp_t rsp;
    }
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  edac_ctrl_t                    ctrl_i,
    // ACCESSES IN DECODE
    input  host_stage_t                   host_stage_i,
    input  code_t                         held_code_i,
    input  scrub_stage_t                  scrub_stage_i,
    input  code_t         [Cfg.Banks-1:0] bank_rdata_i,
    // RESPONSE BUFFER
    output push_t                         rsp_push_o,
    // PARTIAL WRITE
    output merge_write_t                  merge_write_o,
    output code_t                         merge_code_o,
    // WRITE-BACK
    output correction_t                   host_correction_o,
    output code_t                         host_correction_code_o,
    output correction_t                   scrub_correction_o,
    output code_t                         scrub_correction_code_o,
    // EVENTS
    output error_report_t                 host_error_o,
    output error_report_t                 scrub_error_o,
    output logic                          parity_err_o,             // held write word failed
    output logic          [          1:0] tmr_err_o
);

  localparam int unsigned Banks = Cfg.Banks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned BankSelW = (BankBits > 0) ? BankBits : 1;
  localparam int unsigned ByteW = 8;
  localparam int unsigned BankAddrW = $clog2(Cfg.BankWords);

  typedef logic [BankSelW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] index_t;

  if (Banks != 1 && Banks != 2 && Banks != 4) begin : gen_banks_check
    $error("wwk_edac_decode: Banks of %0d is not 1, 2 or 4", Banks);
  end

  // The bank is the low address bits, none with one bank.
  function automatic bank_t bank_of(addr_t addr);
    return bank_t'(addr & addr_t'(Banks - 1));
  endfunction

  // BANK SELECT
  access_t access;
  bank_t   host_bank;
  bank_t   scrub_bank;
  code_t   host_word;
  code_t   scrub_word;

  assign access     = host_stage_i.access;
  assign host_bank  = bank_of(access.addr);
  assign scrub_bank = bank_of(scrub_stage_i.addr);
  assign host_word  = bank_rdata_i[host_bank];
  assign scrub_word = bank_rdata_i[scrub_bank];

  // DECODERS
  wwk_secded_pkg::hsiao_decode_t host_decoded;
  wwk_secded_pkg::hsiao_decode_t held_decoded;
  wwk_secded_pkg::hsiao_decode_t scrub_decoded;

  assign host_decoded  = wwk_secded_pkg::hsiao_decode(host_word);
  assign held_decoded  = wwk_secded_pkg::hsiao_decode(held_code_i);
  assign scrub_decoded = wwk_secded_pkg::hsiao_decode(scrub_word);

  // HOST ACCESS
  logic host_read;
  logic host_partial;
  logic host_range;
  logic host_reads_word;  // the macro word belongs to the access
  logic word_single;
  logic word_double;
  logic held_single;
  logic held_double;
  logic merge_fail;

  assign host_read       = host_stage_i.valid && access.op == OpRead;
  assign host_partial    = host_stage_i.valid && access.op == OpPartial;
  assign host_range      = host_stage_i.valid && access.op == OpRange;
  assign host_reads_word = host_read || host_partial;

  assign word_single     = host_reads_word && host_decoded.single_error;
  assign word_double     = host_reads_word && host_decoded.double_error;
  assign held_single     = host_partial && held_decoded.single_error;
  assign held_double     = host_partial && held_decoded.double_error;
  assign merge_fail      = word_double || held_double;

  // RESPONSE
  // On a double error the decoder flips nothing, so its data are the bits as stored.
  always_comb begin
    rsp_push_o               = '0;
    rsp_push_o.valid         = host_stage_i.valid;
    rsp_push_o.rsp.corrected = word_single;
    rsp_push_o.rsp.error     = host_range || merge_fail;
    if (host_read) begin
      rsp_push_o.rsp.rdata = host_decoded.data;
    end
  end

  // MERGE
  data_t merged_data;
  code_t inject_mask;
  code_t merge_code_d;

  always_comb begin
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      merged_data[lane*ByteW+:ByteW] = access.strb[lane] ? held_decoded.data[lane*ByteW+:ByteW]
          : host_decoded.data[lane*ByteW+:ByteW];
    end
  end

  assign inject_mask  = access.marked ? {ctrl_i.inject_check, ctrl_i.inject_data} : '0;
  assign merge_code_d = wwk_secded_pkg::hsiao_encode(merged_data) ^ inject_mask;

  // MERGE REGISTER
  // The write goes to the bank reserved at issue, so only the word within the bank is held.
  typedef struct packed {
    logic   valid;
    index_t index;
  } merge_held_t;

  merge_held_t merge_write_d;
  merge_held_t merge_write_q;
  code_t       merge_code_q;  // not reset

  assign merge_write_d = '{
          valid: host_partial && !merge_fail,
          index: index_t'(access.addr >> BankBits)
      };

  wwk_tmr_reg #(
      .Width    ($bits(merge_held_t)),
      .TmrEnable(Cfg.TmrEnable)
  ) u_merge_write (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (merge_write_d),
      .q_o       (merge_write_q),
      .disagree_o(tmr_err_o)
  );

  // The code loads in every cycle, so no enable from the late error flags sits in front of it.
  // The write uses it only while merge_write_q is valid.
  always_ff @(posedge clk_i) begin
    merge_code_q <= merge_code_d;
  end

  assign merge_write_o = '{valid: merge_write_q.valid, index: addr_t'(merge_write_q.index)};
  assign merge_code_o = merge_code_q;

  // CORRECTIONS
  assign host_correction_o = '{
          valid: host_read && host_decoded.single_error && ctrl_i.writeback_enable,
          addr: access.addr
      };
  assign host_correction_code_o = host_decoded.code;

  assign scrub_correction_o = '{
          valid: scrub_stage_i.valid && scrub_decoded.single_error,
          addr: scrub_stage_i.addr
      };
  assign scrub_correction_code_o = scrub_decoded.code;

  // ERROR REPORTS
  assign host_error_o = '{
          valid: word_single || word_double,
          double_error: host_decoded.double_error,
          partial: host_partial,
          addr: access.addr
      };

  assign scrub_error_o = '{
          valid: scrub_stage_i.valid && (scrub_decoded.single_error || scrub_decoded.double_error),
          double_error: scrub_decoded.double_error,
          partial: 1'b0,
          addr: scrub_stage_i.addr
      };

  assign parity_err_o = held_single || held_double;

  // UNUSED
  logic unused_ctrl;
  logic unused_decoded;

  assign unused_ctrl = ^{
          ctrl_i.scrub_enable, ctrl_i.scrub_period, ctrl_i.init_start, ctrl_i.inject_armed
      };
  assign unused_decoded = ^{held_decoded.code, scrub_decoded.data};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Port use
  a_one_access_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_stage_i.valid && !host_range && scrub_stage_i.valid |-> host_bank != scrub_bank)
  else $error("host access and scrub read in decode on one bank");

  a_range_in_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_stage_i.valid && !host_range |-> 32'(access.addr) < Banks * Cfg.BankWords)
  else $error("access past the memory in decode");

  // A read of the word whose merged value is written in this cycle would return the old word.
  a_merge_word_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_write_q.valid && host_stage_i.valid && !host_range
      |-> access.addr != $past(
      access.addr
  ))
  else $error("host access in decode to the word of the merge write");

  a_merge_word_not_scrubbed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_write_q.valid && scrub_stage_i.valid |-> scrub_stage_i.addr != $past(
      access.addr
  ))
  else $error("scrub read in decode of the word of the merge write");

  // Known words
  logic host_word_known;
  logic held_word_known;
  logic scrub_word_known;

  assign host_word_known  = !$isunknown(host_word);
  assign held_word_known  = !$isunknown(held_code_i);
  assign scrub_word_known = !$isunknown(scrub_word);

  a_host_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_reads_word |-> host_word_known)
  else $error("host access decodes an unknown word");

  a_held_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_partial |-> held_word_known)
  else $error("partial write holds an unknown word");

  a_scrub_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_stage_i.valid |-> scrub_word_known)
  else $error("scrub read decodes an unknown word");
`endif

endmodule

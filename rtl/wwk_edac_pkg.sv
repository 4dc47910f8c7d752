// Types, constants and the build configuration of the payload EDAC controller.
package wwk_edac_pkg;

  // SIZES
  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned AddrW = 16;  // host word address, room for every configuration
  localparam int unsigned MaxBanks = 4;
  localparam int unsigned CountW = 16;
  localparam int unsigned PeriodW = 16;
  localparam int unsigned RspDepth = 4;  // response buffer entries, slots reserved at issue
  localparam int unsigned SkipW = 2;  // corrections skipped in one cycle, host and scrub
  localparam int unsigned BankCountW = 3;  // write-backs of every bank in one cycle, plus one

  // BUILD CONFIGURATION
  typedef struct packed {
    bit          TmrEnable;
    int unsigned Banks;             // 1, 2 or 4
    int unsigned BankWords;         // words per bank, a power of two from 2
    int unsigned ScrubStarve;       // wait before a write-back or scrub read goes first, 2 to 255
    int unsigned ScrubPeriodReset;  // cycles between scrub reads after reset, 0 stops
  } edac_cfg_t;

`ifdef WWK_TMR_OFF
  localparam bit DefaultTmr = 1'b0;
`else
  localparam bit DefaultTmr = 1'b1;
`endif

`ifdef WWK_EDAC_BANKS
  localparam int unsigned DefaultBanks = `WWK_EDAC_BANKS;
`else
  localparam int unsigned DefaultBanks = 2;
`endif

`ifdef WWK_EDAC_BANK_WORDS
  localparam int unsigned DefaultBankWords = `WWK_EDAC_BANK_WORDS;
`else
  localparam int unsigned DefaultBankWords = 2048;
`endif

  localparam edac_cfg_t DefaultCfg = '{
      TmrEnable: DefaultTmr,
      Banks: DefaultBanks,
      BankWords: DefaultBankWords,
      ScrubStarve: 64,
      ScrubPeriodReset: 1024
  };

  typedef logic [DataW-1:0] data_t;
  typedef logic [CheckW-1:0] check_t;
  typedef logic [CodeW-1:0] code_t;  // {check bits as stored, data}
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [StrbW-1:0] strb_t;

  // HOST PORT
  // A write with every strobe bit set is a full write, any other write a partial write.
  typedef struct packed {
    logic  write;
    addr_t addr;
    data_t wdata;
    strb_t strb;
  } edac_req_t;

  typedef struct packed {
    data_t rdata;
    logic  corrected;
    logic  error;
  } edac_rsp_t;

  // ACCESSES
  typedef enum logic [1:0] {
    OpRead    = 2'd0,
    OpWrite   = 2'd1,  // full write
    OpPartial = 2'd2,  // read-modify-write
    OpRange   = 2'd3   // address past the memory, answered with an error and no access
  } op_e;

  // Control part of a host access, from the input register to the response
  typedef struct packed {
    op_e   op;
    addr_t addr;
    strb_t strb;
    logic  marked;  // the injection hits this write
  } access_t;

  // Host access or scrub read in its decode cycle, the cycle after its issue
  typedef struct packed {
    logic    valid;
    access_t access;
  } host_stage_t;

  typedef struct packed {
    logic  valid;
    addr_t addr;
  } scrub_stage_t;

  // Merged word of a partial write, written in the slot reserved at its issue
  // The reservation names the bank, so only the word within the bank is carried.
  typedef struct packed {
    logic  valid;
    addr_t index;
  } merge_write_t;

  // Single-bit error found by a read, offered to the write-back register of its bank
  typedef struct packed {
    logic  valid;
    addr_t addr;
  } correction_t;

  // Scrub read request, held until granted
  typedef struct packed {
    logic  valid;
    addr_t addr;
    logic  starving;  // waited ScrubStarve cycles, outranks the host
  } scrub_req_t;

  // Init sweep write of one word index in every bank
  typedef struct packed {
    logic  valid;
    addr_t index;  // word within each bank
  } init_write_t;

  // Response into the buffer, in the decode cycle
  typedef struct packed {
    logic      valid;
    edac_rsp_t rsp;
  } rsp_push_t;

  // APB4
  typedef wwk_pkg::apb_req_t apb_req_t;
  typedef wwk_pkg::apb_rsp_t apb_rsp_t;

  // CONTROL REGISTERS SEEN BY THE DATAPATH
  typedef struct packed {
    logic               scrub_enable;
    logic               writeback_enable;
    logic [PeriodW-1:0] scrub_period;      // 0 stops the scrubber
    logic               init_start;        // one-cycle pulse
    logic               inject_armed;
    data_t              inject_data;       // flip masks of the marked write
    check_t             inject_check;
  } edac_ctrl_t;

  // ERRORS FOUND BY A DECODE
  typedef struct packed {
    logic  valid;
    logic  double_error;  // else a single-bit error, corrected
    logic  partial;       // found by a partial write, else by a read
    addr_t addr;
  } error_report_t;

  // EVENTS COUNTED BY THE REGISTERS
  typedef struct packed {
    error_report_t         host_error;
    error_report_t         scrub_error;
    logic [BankCountW-1:0] wb_written;    // write-backs stored in this cycle
    logic [SkipW-1:0]      wb_skipped;    // corrections dropped, register full
    logic [BankCountW-1:0] wb_cancelled;  // by a younger host write or the init sweep
    logic                  inject_taken;  // the marked write was accepted, arm clears
    logic                  sweep_done;    // the scrubber passed the last word
    logic                  init_done;     // the init sweep wrote its last word
    logic                  parity_err;    // a parity or held-word check failed
    logic [1:0]            tmr_err;       // replicas a and b, b and c differ somewhere
  } edac_event_t;

  // STATUS SEEN BY THE REGISTERS
  typedef struct packed {
    logic                init_busy;
    addr_t               scrub_position;  // word address of the next scrub read
    logic [MaxBanks-1:0] wb_pending;
  } edac_status_t;

  // INTERRUPT CAUSES
  typedef enum int unsigned {
    IrqDisagree = 0,
    IrqParity = 1,
    IrqCorrected = 2,
    IrqUncorrectable = 3,
    IrqInitDone = 4
  } edac_irq_bit_e;

  localparam int unsigned IrqW = 5;

endpackage

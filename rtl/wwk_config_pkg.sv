// Register map, command format and front-end access types of the configuration port.
package wwk_config_pkg;

  // ACCESS WIDTHS
  localparam int unsigned AddrW = 12;
  localparam int unsigned WordW = AddrW - 2;
  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = 4;

  // REGISTER OFFSETS
  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegPortEnable = 12'h004;
  localparam logic [AddrW-1:0] RegLinkStatus = 12'h008;
  localparam logic [AddrW-1:0] RegTimeoutPrescale = 12'h00C;
  localparam logic [AddrW-1:0] RegTimeoutLimit = 12'h010;
  localparam logic [AddrW-1:0] RegScrubPeriod = 12'h014;
  localparam logic [AddrW-1:0] RegTimecode = 12'h018;
  localparam logic [AddrW-1:0] RegBuild = 12'h01C;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [AddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [AddrW-1:0] RegDisagree0 = 12'h028;
  localparam logic [AddrW-1:0] RegDisagree1 = 12'h02C;
  localparam logic [AddrW-1:0] RegDisagree2 = 12'h030;
  localparam logic [AddrW-1:0] RegEccCorrected = 12'h034;
  localparam logic [AddrW-1:0] RegEccUncorrectable = 12'h038;
  localparam logic [AddrW-1:0] RegEccLastIndex = 12'h03C;
  localparam logic [AddrW-1:0] RegTimeoutFlags = 12'h040;
  localparam logic [AddrW-1:0] RegInvalidFlags = 12'h044;
  localparam logic [AddrW-1:0] RegCmdDropped = 12'h048;
  localparam logic [AddrW-1:0] RegParityErrors = 12'h04C;
  localparam logic [AddrW-1:0] RegTableFirst = 12'h400;
  localparam logic [AddrW-1:0] RegTableLast = 12'h77C;

  localparam logic [DataW-1:0] IdValue = 32'h5757_4B01;

  // TABLE WORD FIELDS
  localparam int unsigned TableDeleteBit = 17;
  localparam int unsigned TablePrioBit = 18;

  // COMMAND FORMAT
  localparam int unsigned MaxPathLen = 8;
  localparam int unsigned FieldBytes = 7;  // opcode, address and data
  localparam int unsigned TailBytes = FieldBytes + 1;  // fields and CRC
  localparam logic [7:0] OpRead = 8'h01;
  localparam logic [7:0] OpWrite = 8'h02;

  typedef enum logic [2:0] {
    StatusOk = 3'd0,
    StatusCrc = 3'd1,
    StatusLength = 3'd2,
    StatusOpcode = 3'd3,
    StatusAddress = 3'd4,
    StatusTable = 3'd5
  } status_e;

  // FRONT-END ACCESS
  typedef struct packed {
    logic             valid;  // held until done
    logic             write;
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] wdata;
    logic [StrbW-1:0] strb;
  } access_req_t;

  typedef struct packed {
    logic             done;         // one-cycle pulse
    logic [DataW-1:0] rdata;
    logic             addr_error;   // unmapped, or a partial table write
    logic             table_error;  // uncorrectable table read
  } access_rsp_t;

  // CRC-8, POLYNOMIAL 0x07, ONE BYTE
  function automatic logic [7:0] crc8(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] value;
    value = crc ^ data;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[7] ? {value[6:0], 1'b0} ^ 8'h07 : {value[6:0], 1'b0};
    end
    return value;
  endfunction

endpackage

// Single-port RAM wrapper: behavioral model in simulation, the PDK macro in synthesis.
module wwk_sram_sp #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  // ASAP7 MACROS
  // The smallest macro that holds the size: 256x32 for the router and the interface, 2048x39
  // for the EDAC banks.
  localparam bit Small = Words <= 256 && Width <= 32;
  localparam int unsigned MacroWords = Small ? 256 : 2048;
  localparam int unsigned MacroWidth = Small ? 32 : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroWords);

  if (Words > MacroWords || Width > MacroWidth) begin : gen_size_check
    $error(
        "wwk_sram_sp: %0d x %0d fits neither fakeram7_256x32 nor fakeram7_2048x39", Words, Width
    );
  end

  logic [MacroAddrW-1:0] macro_addr;
  logic [MacroWidth-1:0] macro_wdata;
  logic [MacroWidth-1:0] macro_rdata;

  always_comb begin
    macro_addr             = '0;
    macro_addr[AddrW-1:0]  = addr_i;
    macro_wdata            = '0;
    macro_wdata[Width-1:0] = wdata_i;
  end

  if (Small) begin : gen_macro
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(macro_addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else begin : gen_macro
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(macro_addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end

  assign rdata_o = macro_rdata[Width-1:0];

  if (Width < MacroWidth) begin : gen_pad
    (* maybe_unused *) logic unused_rdata;
    assign unused_rdata = ^macro_rdata[MacroWidth-1:Width];
  end

`else

  // BEHAVIORAL MODEL
  // Read data changes at every enabled edge, also on a write (old word), as the macro does.
  logic [Width-1:0] memory  [Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      rdata_q <= memory[addr_i];
      if (we_i) begin
        memory[addr_i] <= wdata_i;
      end
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) ce_i |-> 32'(addr_i) < Words)
  else $error("RAM access at %0d, above the last word", addr_i);

`endif

endmodule

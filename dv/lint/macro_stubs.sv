// Port-only views of the ASAP7 RAM macros and clock-gate cell for lint and elaboration.

// The stubs share one file and have empty bodies, because the macros are
// black boxes everywhere except in simulation.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
module fakeram_512x8 (
  output logic [7:0] rd_out,
  input  logic [8:0] addr_in,
  input  logic       we_in,
  input  logic [7:0] wd_in,
  input  logic       clk,
  input  logic       ce_in
);
endmodule

module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);
endmodule

module fakeram7_64x25 (
  output logic [24:0] rd_out,
  input  logic [ 5:0] addr_in,
  input  logic        we_in,
  input  logic [24:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);
endmodule

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);
endmodule

module fakeram_64x20 (
  output logic [19:0] rd_out,
  input  logic [ 5:0] addr_in,
  input  logic        we_in,
  input  logic [19:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);
endmodule

module ICGx1_ASAP7_75t_R (
  input  logic CLK,
  input  logic ENA,
  input  logic SE,
  output logic GCLK
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */

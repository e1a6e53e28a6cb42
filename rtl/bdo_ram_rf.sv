// One-read one-write register-file wrapper over the platform macros.

// Read data is valid in the cycle after a read, and only then. Both macro
// clocks take the core clock, and a write changes only the bits whose mask
// bit is set.
module bdo_ram_rf #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              read,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              write,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask
);

  // MACRO SELECTION
  if (WIDTH == 64 && DEPTH == 128) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (read),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (write),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask)
    );
  end else if (WIDTH == 64 && DEPTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (read),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (write),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask)
    );
  end else begin : g_unsupported
    $error("bdo_ram_rf: no platform macro for WIDTH %0d DEPTH %0d", WIDTH, DEPTH);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_read_during_write :
  assert property (@(posedge clk) !(read && write && raddr == waddr))
  else $error("register file read and write of one word in the same cycle");
`endif

endmodule

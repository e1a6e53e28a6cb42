// Single-port RAM wrapper over the platform macros.

// Read data is valid in the cycle after a read with ce high, and only then.
// There is no output register in the wrapper.
module bdo_ram_sp #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO SELECTION
  if (WIDTH == 8 && DEPTH == 512) begin : g_512x8
    fakeram_512x8 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (WIDTH == 25 && DEPTH == 64) begin : g_64x25
    fakeram7_64x25 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (WIDTH == 20 && DEPTH == 64) begin : g_64x20
    fakeram_64x20 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else begin : g_unsupported
    $error("bdo_ram_sp: no platform macro for WIDTH %0d DEPTH %0d", WIDTH, DEPTH);
  end

endmodule

// Project simulation model of the ASAP7 fakeregfile_64x64 1R1W macro.

// This is our own behavioural model, written from the pins and timing arcs of
// the macro's LEF and Liberty views. Both enables and every write-mask bit are
// taken as active high. Synthesis takes the macro from the platform files, so
// this file never goes into the synthesis file list.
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

  logic [63:0] mem[64];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // The Liberty view gives no read-during-write arc, so a read of the word
  // being written returns unknown data.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule

// Project simulation model of the ASAP7 fakeram_64x20 one-port macro.

// This is our own behavioural model, not the platform's. Synthesis takes the
// macro from the platform LEF and Liberty files, so this file never goes into
// the synthesis file list.
module fakeram_64x20 (
    output logic [19:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [19:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [19:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

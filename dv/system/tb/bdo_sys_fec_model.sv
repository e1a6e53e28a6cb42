// Pass-through FEC neighbour that delays every word, sof included, by a fixed number of cycles.

module bdo_sys_fec_model #(
    parameter int unsigned DELAY = 1,
    parameter type word_t = bdo_pkg::line_tx_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  word_t word_in,
    output word_t word_out
);

  word_t stage[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) stage[i] <= '0;
    end else begin
      stage[0] <= word_in;
      for (int i = 1; i < DELAY; i++) stage[i] <= stage[i-1];
    end
  end

  assign word_out = stage[DELAY-1];

endmodule

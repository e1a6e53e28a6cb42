// The service harness for each shipped build, on one input stream.

module bdo_formal_service_builds
  import bdo_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input rx_word_t      rx_word,
    input rx_align_t     align,
    input fec_sideband_t fec_sideband,
    input logic          one_second
);

  logic          line_rst_n;
  rx_word_t      line_word;
  rx_align_t     line_align;
  fec_sideband_t line_fec_sideband;
  logic          line_one_second;

`ifdef FORMAL_COVER
  // COVER PREFIX
  // A no-frame pass is more than 1,024 cycles from reset, too deep for a cover run,
  // so the cover run starts from the state that this fixed line reaches. The sby
  // script simulates the line from reset with every assumption checked. It sends rows
  // 1 and 2 with the one-second strobe on word 1 and then stops. It still drives cycle
  // PREFIX_CYCLES, which is step 0 of the cover run, and leaves every later input free.
  localparam int unsigned PREFIX_CYCLES = 1026;
  localparam int unsigned PREFIX_STOP_WORD = 2 * ROW_WORDS;
  localparam int unsigned PREFIX_W = $clog2(PREFIX_CYCLES + 2);

  logic [PREFIX_W-1:0] prefix_cycle = '0;

  always_ff @(posedge clk) begin
    if (prefix_cycle <= PREFIX_W'(PREFIX_CYCLES)) begin
      prefix_cycle <= prefix_cycle + 1'b1;
    end
  end

  always_comb begin
    line_rst_n        = rst_n;
    line_word         = rx_word;
    line_align        = align;
    line_fec_sideband = fec_sideband;
    line_one_second   = one_second;
    if (prefix_cycle <= PREFIX_W'(PREFIX_CYCLES)) begin
      line_rst_n         = prefix_cycle != '0;
      line_word          = '0;
      line_word.valid    = prefix_cycle != '0 && prefix_cycle <= PREFIX_W'(PREFIX_STOP_WORD);
      line_word.fword    = fword_t'(prefix_cycle - 1'b1);
      line_word.oh_valid = prefix_cycle != '0;
      line_align         = '0;
      line_align.oof     = prefix_cycle == '0;
      line_fec_sideband  = '0;
      line_one_second    = prefix_cycle == PREFIX_W'(2);
    end
  end
`else
  assign line_rst_n        = rst_n;
  assign line_word         = rx_word;
  assign line_align        = align;
  assign line_fec_sideband = fec_sideband;
  assign line_one_second   = one_second;
`endif

  bdo_formal_service #(
      .CFG(BDO_CFG_DEFAULT)
  ) u_default (
      .clk         (clk),
      .rst_n       (line_rst_n),
      .rx_word     (line_word),
      .align       (line_align),
      .fec_sideband(line_fec_sideband),
      .one_second  (line_one_second)
  );

  bdo_formal_service #(
      .CFG(BDO_CFG_SMPM_TCM)
  ) u_smpm_tcm (
      .clk         (clk),
      .rst_n       (line_rst_n),
      .rx_word     (line_word),
      .align       (line_align),
      .fec_sideband(line_fec_sideband),
      .one_second  (line_one_second)
  );

  bdo_formal_service #(
      .CFG(BDO_CFG_SMPM)
  ) u_smpm (
      .clk         (clk),
      .rst_n       (line_rst_n),
      .rx_word     (line_word),
      .align       (line_align),
      .fec_sideband(line_fec_sideband),
      .one_second  (line_one_second)
  );

endmodule

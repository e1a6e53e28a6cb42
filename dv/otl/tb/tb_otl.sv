// Top-level testbench of bdo_otl_top.

module tb_otl;

  import bdo_pkg::*;
  import bdo_otl_pkg::*;
  import bdo_otl_tb_pkg::*;

  // BUILD UNDER TEST
  // The default build, or narrow error counters when the build arguments
  // define BDO_OTL_TB_COUNT_BITS, so that a test can drive them to all ones.
`ifdef BDO_OTL_TB_COUNT_BITS
  localparam bdo_otl_cfg_t CFG = '{
      error_count_bits: 5'(`BDO_OTL_TB_COUNT_BITS),
      llm_restore: BDO_OTL_CFG_DEFAULT.llm_restore,
      llm_insert: BDO_OTL_CFG_DEFAULT.llm_insert
  };
`else
  localparam bdo_otl_cfg_t CFG = BDO_OTL_CFG_DEFAULT;
`endif

  bdo_otl_tb_if tb_if ();

  // CLOCK AND RESET
  initial begin
    tb_if.clk = 1'b0;
    forever #1ns tb_if.clk = ~tb_if.clk;
  end

  // A falling edge on rst_n at the start applies the asynchronous reset
  // before the first clock edge, whatever the random initial state.
  initial begin
    tb_if.rst_n = 1'b1;
    #100ps tb_if.rst_n = 1'b0;
  end

  // DEVICE UNDER TEST
  bdo_otl_top #(
      .CFG(CFG)
  ) u_dut (
      .clk         (tb_if.clk),
      .rst_n       (tb_if.rst_n),
      .lane_rx     (tb_if.lane_rx),
      .otu_rx      (tb_if.otu_rx),
      .lane_tx_slot(tb_if.lane_tx_slot),
      .lane_tx     (tb_if.lane_tx),
      .otu_tx_slot (tb_if.otu_tx_slot),
      .otu_tx      (tb_if.otu_tx),
      .apb_req     (tb_if.apb_req),
      .apb_rsp     (tb_if.apb_rsp),
      .one_second  (tb_if.one_second),
      .irq         (tb_if.irq)
  );

  // PROBES
  assign tb_if.ctrl = u_dut.ctrl;
  assign tb_if.period_tick = u_dut.period_tick;
  assign tb_if.stop_tick = u_dut.stop_tick;
  assign tb_if.lane_status = u_dut.lane_status;
  assign tb_if.lane_errors = u_dut.lane_errors;
  assign tb_if.map_valid = u_dut.map_valid;
  assign tb_if.duplicate = u_dut.duplicate;
  assign tb_if.skew = u_dut.skew;
  assign tb_if.block_status = u_dut.block_status;
  assign tb_if.tx_events = u_dut.tx_events;

  // TEST SELECTION
  initial begin
    string            name;
    int unsigned      seed;
    bdo_otl_test_base test;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=<name> given");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // Debug only: never used in the test list, because it hides design assertions
    if ($test$plusargs("debug_dut_assertions_off")) $assertoff(0, u_dut);
    test = create_test(name, tb_if, CFG);
    if (test == null) $fatal(1, "unknown test %s", name);
    test.run();
  end

  // RESET WINDOW
  // Cycle 0 is the second edge after rst_n rises, when the synchronizer has released.
  logic [1:0] release_count;
  logic       core_out_of_reset;

  always_ff @(posedge tb_if.clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) release_count <= '0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  assign core_out_of_reset = release_count == 2'd2;

  // The first edges are skipped, because flops reset from the synchronized
  // reset may start at their reset value and see no falling edge.
  logic [1:0] edges_after_start = '0;
  always @(posedge tb_if.clk)
    if (edges_after_start != 2'd3)
      edges_after_start <= edges_after_start + 2'd1;

  // ASSERTIONS

  // The slot passes through in its own cycle
  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   core_out_of_reset |-> tb_if.otu_tx_slot == tb_if.lane_tx_slot)
  else $fatal(1, "otu_tx_slot %0d differs from lane_tx_slot %0d", tb_if.otu_tx_slot,
              tb_if.lane_tx_slot);

  // Outputs are quiet in reset and in the synchronizer cycles
  assert property (@(posedge tb_if.clk) edges_after_start == 2'd3 && !core_out_of_reset |->
                   !tb_if.otu_rx.valid && !tb_if.otu_rx.sof && !tb_if.lane_tx.valid &&
                   !tb_if.otu_tx_slot && !tb_if.apb_rsp.pready && !tb_if.irq)
  else
    $fatal(
        1,
        "a port is active in reset: otu_rx %0d lane_tx %0d otu_tx_slot %0d pready %0d irq %0d",
        tb_if.otu_rx.valid,
        tb_if.lane_tx.valid,
        tb_if.otu_tx_slot,
        tb_if.apb_rsp.pready,
        tb_if.irq
    );

  // sof only on a valid word
  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   tb_if.otu_rx.sof |-> tb_if.otu_rx.valid)
  else $fatal(1, "otu_rx.sof without valid");

  // APB response rules
  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   tb_if.apb_rsp.pslverr |-> tb_if.apb_rsp.pready && tb_if.apb_req.psel &&
                   tb_if.apb_req.penable)
  else $fatal(1, "PSLVERR outside a completing access phase");

  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   tb_if.apb_req.psel && !tb_if.apb_req.penable |=>
                   tb_if.apb_req.psel && tb_if.apb_req.penable)
  else $fatal(1, "APB setup phase not followed by an access phase");

  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   tb_if.apb_req.psel && tb_if.apb_req.penable && !tb_if.apb_rsp.pready |=>
                   $stable(
      tb_if.apb_req
  ))
  else $fatal(1, "APB request changed during wait states");

endmodule

// System testbench: framer and OTL4.4 block in one chain through FEC pass-through models.

module tb_system;

  import bdo_pkg::*;
  import bdo_otl_pkg::*;
  import bdo_sys_tb_pkg::*;

  bdo_tb_if framer_if ();
  bdo_otl_tb_if otl_if ();

  // CLOCK AND RESET
  // Both blocks share the clock and the reset line.
  initial begin
    framer_if.clk = 1'b0;
    forever #1ns framer_if.clk = ~framer_if.clk;
  end

  assign otl_if.clk   = framer_if.clk;
  assign otl_if.rst_n = framer_if.rst_n;

  // A falling edge on rst_n at the start applies the asynchronous reset
  // before the first clock edge, whatever the random initial state.
  initial begin
    framer_if.rst_n = 1'b1;
    #100ps framer_if.rst_n = 1'b0;
  end

  // FRAMER
  // Its transmit slot is the OTL block's otu_tx_slot.
  assign framer_if.line_tx_slot = otl_if.otu_tx_slot;

  bdo_top u_framer (
      .clk          (framer_if.clk),
      .rst_n        (framer_if.rst_n),
      .line_rx      (framer_if.line_rx),
      .fec_sideband (framer_if.fec_sideband),
      .client_rx    (framer_if.client_rx),
      .client_tx_req(framer_if.client_tx_req),
      .client_tx_rsp(framer_if.client_tx_rsp),
      .line_tx_slot (framer_if.line_tx_slot),
      .line_tx      (framer_if.line_tx),
      .gcc_rx       (framer_if.gcc_rx),
      .gcc_rx_ready (framer_if.gcc_rx_ready),
      .gcc_tx       (framer_if.gcc_tx),
      .gcc_tx_ready (framer_if.gcc_tx_ready),
      .apb_req      (framer_if.apb_req),
      .apb_rsp      (framer_if.apb_rsp),
      .one_second   (framer_if.one_second),
      .irq          (framer_if.irq)
  );

  // FEC MODELS
  otu_word_t fec_rx_word;

  bdo_sys_fec_model #(
      .DELAY (FEC_TX_DELAY),
      .word_t(otu_word_t)
  ) u_fec_tx (
      .clk     (framer_if.clk),
      .rst_n   (framer_if.rst_n),
      .word_in (framer_if.line_tx),
      .word_out(otl_if.otu_tx)
  );

  bdo_sys_fec_model #(
      .DELAY (FEC_RX_DELAY),
      .word_t(otu_word_t)
  ) u_fec_rx (
      .clk     (framer_if.clk),
      .rst_n   (framer_if.rst_n),
      .word_in (otl_if.otu_rx),
      .word_out(fec_rx_word)
  );

  assign framer_if.line_rx.valid = fec_rx_word.valid;
  assign framer_if.line_rx.data  = fec_rx_word.data;

  // OTL4.4 BLOCK
  bdo_otl_top u_otl (
      .clk         (otl_if.clk),
      .rst_n       (otl_if.rst_n),
      .lane_rx     (otl_if.lane_rx),
      .otu_rx      (otl_if.otu_rx),
      .lane_tx_slot(otl_if.lane_tx_slot),
      .lane_tx     (otl_if.lane_tx),
      .otu_tx_slot (otl_if.otu_tx_slot),
      .otu_tx      (otl_if.otu_tx),
      .apb_req     (otl_if.apb_req),
      .apb_rsp     (otl_if.apb_rsp),
      .one_second  (otl_if.one_second),
      .irq         (otl_if.irq)
  );

  // PROBES
  assign framer_if.align = u_framer.align;
  assign framer_if.status = u_framer.status;
  assign framer_if.slot = u_framer.slot;
  assign framer_if.counters_latched = u_framer.counters_latched;
  assign framer_if.trail_reg_req = u_framer.trail_reg_req;
  assign framer_if.trail_reg_rsp = u_framer.trail_reg_rsp;
  assign otl_if.ctrl = u_otl.ctrl;
  assign otl_if.period_tick = u_otl.period_tick;
  assign otl_if.stop_tick = u_otl.stop_tick;
  assign otl_if.lane_status = u_otl.lane_status;
  assign otl_if.lane_errors = u_otl.lane_errors;
  assign otl_if.map_valid = u_otl.map_valid;
  assign otl_if.duplicate = u_otl.duplicate;
  assign otl_if.skew = u_otl.skew;
  assign otl_if.block_status = u_otl.block_status;
  assign otl_if.tx_events = u_otl.tx_events;

  // TEST SELECTION
  initial begin
    string            name;
    int unsigned      seed;
    bdo_sys_test_base test;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=<name> given");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // Debug only: never used in the test list, because it hides design assertions
    if ($test$plusargs("debug_dut_assertions_off")) begin
      $assertoff(0, u_framer);
      $assertoff(0, u_otl);
    end
    test = create_test(name, framer_if, otl_if, u_framer.CFG);
    if (test == null) $fatal(1, "unknown test %s", name);
    test.run();
  end

  // RESET WINDOW
  // Cycle 0 is the second edge after rst_n rises, when the synchronizers have released.
  logic [1:0] release_count;
  logic       core_out_of_reset;

  always_ff @(posedge framer_if.clk or negedge framer_if.rst_n) begin
    if (!framer_if.rst_n) release_count <= '0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  assign core_out_of_reset = release_count == 2'd2;

  // The first edges are skipped, because flops reset from the synchronized
  // reset may start at their reset value and see no falling edge.
  logic [1:0] edges_after_start = '0;
  always @(posedge framer_if.clk)
    if (edges_after_start != 2'd3)
      edges_after_start <= edges_after_start + 2'd1;

  // ASSERTIONS

  // The slot reaches the framer in its own cycle, and so does the client request
  assert property (@(posedge framer_if.clk) disable iff (!framer_if.rst_n)
                   core_out_of_reset |-> otl_if.otu_tx_slot == otl_if.lane_tx_slot &&
                   framer_if.client_tx_req.valid == otl_if.lane_tx_slot)
  else
    $fatal(
        1,
        "slot %0d gave otu_tx_slot %0d and client_tx_req %0d",
        otl_if.lane_tx_slot,
        otl_if.otu_tx_slot,
        framer_if.client_tx_req.valid
    );

  // Outputs of both blocks are quiet in reset and in the synchronizer cycles
  assert property (@(posedge framer_if.clk) edges_after_start == 2'd3 && !core_out_of_reset |->
                   !framer_if.client_rx.valid && !framer_if.line_tx.valid &&
                   !framer_if.client_tx_req.valid && !framer_if.apb_rsp.pready &&
                   !otl_if.otu_rx.valid && !otl_if.lane_tx.valid && !otl_if.otu_tx_slot &&
                   !otl_if.apb_rsp.pready)
  else $fatal(1, "a port of the chain is active in reset");

  // sof only on a valid word
  assert property (@(posedge framer_if.clk) disable iff (!framer_if.rst_n)
                   otl_if.otu_rx.sof |-> otl_if.otu_rx.valid)
  else $fatal(1, "otu_rx.sof without valid");

  assert property (@(posedge framer_if.clk) disable iff (!framer_if.rst_n)
                   framer_if.line_tx.sof |-> framer_if.line_tx.valid)
  else $fatal(1, "line_tx.sof without valid");

  // APB response rules of both slaves
  assert property (@(posedge framer_if.clk) disable iff (!framer_if.rst_n)
                   framer_if.apb_rsp.pslverr |-> framer_if.apb_rsp.pready &&
                   framer_if.apb_req.psel && framer_if.apb_req.penable)
  else $fatal(1, "framer PSLVERR outside a completing access phase");

  assert property (@(posedge framer_if.clk) disable iff (!framer_if.rst_n)
                   otl_if.apb_rsp.pslverr |-> otl_if.apb_rsp.pready && otl_if.apb_req.psel &&
                   otl_if.apb_req.penable)
  else $fatal(1, "OTL PSLVERR outside a completing access phase");

endmodule

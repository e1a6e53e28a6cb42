// Top-level testbench of bdo_top.

module tb_top;

  import bdo_pkg::*;
  import bdo_tb_pkg::*;

  localparam int unsigned HISTORY = 64;

  bdo_tb_if tb_if ();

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
  bdo_top u_dut (
      .clk          (tb_if.clk),
      .rst_n        (tb_if.rst_n),
      .line_rx      (tb_if.line_rx),
      .fec_sideband (tb_if.fec_sideband),
      .client_rx    (tb_if.client_rx),
      .client_tx_req(tb_if.client_tx_req),
      .client_tx_rsp(tb_if.client_tx_rsp),
      .line_tx_slot (tb_if.line_tx_slot),
      .line_tx      (tb_if.line_tx),
      .gcc_rx       (tb_if.gcc_rx),
      .gcc_rx_ready (tb_if.gcc_rx_ready),
      .gcc_tx       (tb_if.gcc_tx),
      .gcc_tx_ready (tb_if.gcc_tx_ready),
      .apb_req      (tb_if.apb_req),
      .apb_rsp      (tb_if.apb_rsp),
      .one_second   (tb_if.one_second),
      .irq          (tb_if.irq)
  );

  // PROBES
  assign tb_if.align = u_dut.align;
  assign tb_if.status = u_dut.status;
  assign tb_if.slot = u_dut.slot;
  assign tb_if.counters_latched = u_dut.counters_latched;
  assign tb_if.trail_reg_req = u_dut.trail_reg_req;
  assign tb_if.trail_reg_rsp = u_dut.trail_reg_rsp;

  // APB WAIT BOUNDS
  bdo_apb_wait_check u_apb_wait_check (
      .clk             (tb_if.clk),
      .rst_n           (tb_if.rst_n),
      .cfg             (u_dut.CFG),
      .apb_req         (tb_if.apb_req),
      .apb_rsp         (tb_if.apb_rsp),
      .slot            (tb_if.slot),
      .counters_latched(tb_if.counters_latched)
  );

  // FEC ACCUMULATOR DEPOSIT
  // 2^32 sideband events cannot be simulated, so a test may load both FEC
  // accumulators close to their limit. The value is held over one clock edge.
  initial tb_if.fec_deposit = 1'b0;

  always @(posedge tb_if.fec_deposit) begin
    force u_dut.u_oh_extract.fec_sum_corrected_q = tb_if.fec_deposit_value;
    force u_dut.u_oh_extract.fec_sum_uncorrectable_q = tb_if.fec_deposit_value;
    @(negedge tb_if.clk);
    @(negedge tb_if.clk);
    release u_dut.u_oh_extract.fec_sum_corrected_q;
    release u_dut.u_oh_extract.fec_sum_uncorrectable_q;
  end

  // TEST SELECTION
  initial begin
    string        name;
    int unsigned  seed;
    bdo_test_base test;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=<name> given");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // Debug only: never used in the test list, because it hides design assertions
    if ($test$plusargs("debug_dut_assertions_off")) $assertoff(0, u_dut);
    $display("build tcm_levels %0d ftfl %0d aps %0d gcc %0d", u_dut.CFG.tcm_levels, u_dut.CFG.ftfl,
             u_dut.CFG.aps, u_dut.CFG.gcc);
    test = create_test(name, tb_if, u_dut.CFG);
    if (test == null) $fatal(1, "unknown test %s", name);
    test.run();
  end

  // LATENCY HISTORY
  // The first client word fixes the receive latency, and every later word must
  // keep it.
  logic [HISTORY-1:0] rx_valid_history;
  logic [HISTORY-1:0] accept_history;
  int                 rx_latency;
  logic [        1:0] release_count;
  logic               core_out_of_reset;

  always_ff @(posedge tb_if.clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) release_count <= '0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  assign core_out_of_reset = release_count == 2'd2;

  always_ff @(posedge tb_if.clk) begin
    rx_valid_history <= {rx_valid_history[HISTORY-2:0], tb_if.line_rx.valid && core_out_of_reset};
    accept_history <= {accept_history[HISTORY-2:0], core_out_of_reset};
    if (!tb_if.rst_n) rx_valid_history <= '0;
  end

  initial rx_latency = 0;

  always @(posedge tb_if.clk) begin
    if (tb_if.rst_n && rx_latency == 0 && tb_if.client_rx.valid)
      for (int i = 1; i < HISTORY; i++) if (rx_valid_history[i-1]) rx_latency = i;
  end

  // TRANSMIT LATENCY
  // Each slot's line_tx word is due L + D cycles later, with the L that the
  // testbench answers the slot's request with (tb_if.client_latency in the
  // slot's cycle). The first word after reset gives D, and every later word
  // must keep it. Words that a latency change drops are the newest ones in
  // flight, so the testbench count of them (tb_if.tx_dropped) takes them off
  // the end of the queue.
  typedef struct {
    longint cycle;
    int     latency;
  } tx_slot_t;

  tx_slot_t    tx_slots       [$];
  longint      tb_cycle;
  int          tx_depth;
  int unsigned tx_drops_seen;

  initial begin
    tb_cycle = 0;
    tx_depth = -1;
    tx_drops_seen = 0;
    tb_if.tx_dropped = 0;
  end

  always @(posedge tb_if.clk) begin
    if (!tb_if.rst_n || !core_out_of_reset) begin
      tx_slots.delete();
      tx_drops_seen = tb_if.tx_dropped;
    end else begin
      while (tx_drops_seen != tb_if.tx_dropped) begin
        if (tx_slots.size() == 0) $fatal(1, "a dropped transmit word was never in flight");
        void'(tx_slots.pop_back());
        tx_drops_seen++;
      end
      if (tb_if.line_tx_slot)
        tx_slots.push_back('{cycle: tb_cycle, latency: int'(tb_if.client_latency)});
      if (tb_if.line_tx.valid) begin
        tx_slot_t slot;
        int       delay;
        if (tx_slots.size() == 0) $fatal(1, "line_tx valid with no slot in flight");
        slot  = tx_slots.pop_front();
        delay = int'(tb_cycle - slot.cycle) - slot.latency;
        if (tx_depth < 0) begin
          tx_depth = delay;
          $display("TX LATENCY: %0d cycles from slot to line_tx with L = %0d", delay + slot.latency,
                   slot.latency);
        end else if (delay != tx_depth) begin
          $fatal(1, "line_tx %0d cycles after its slot, expected L + D = %0d + %0d",
                 delay + slot.latency, slot.latency, tx_depth);
        end
      end
      if (tx_depth >= 0 && tx_slots.size() > 0 &&
          tb_cycle > tx_slots[0].cycle + longint'(tx_slots[0].latency + tx_depth))
        $fatal(1, "the slot of cycle %0d gave no line_tx word", tx_slots[0].cycle);
    end
    tb_cycle++;
  end

  // ASSERTIONS

  // client_rx follows each accepted line word after one fixed latency
  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   rx_latency > 0 && accept_history[rx_latency] |->
                   tb_if.client_rx.valid == rx_valid_history[rx_latency-1])
  else $fatal(1, "client_rx.valid does not follow line_rx.valid by %0d cycles", rx_latency);

  // Client markers stay inside the frame
  assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                   tb_if.client_rx.valid |-> tb_if.client_rx.word < ROW_WORDS &&
                   (!tb_if.client_rx.sof || (tb_if.client_rx.row == '0 &&
                                             tb_if.client_rx.word == '0)))
  else $fatal(1, "client_rx markers out of range");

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

  // No port accepts or offers a transfer in reset and the synchronizer cycles
  // The first two edges are skipped, because flops reset from the synchronized
  // reset may start at their reset value and see no falling edge.
  logic [1:0] edges_after_start = '0;
  always @(posedge tb_if.clk)
    if (edges_after_start != 2'd3)
      edges_after_start <= edges_after_start + 2'd1;

  assert property (@(posedge tb_if.clk) edges_after_start == 2'd3 && !core_out_of_reset |->
                   !tb_if.client_rx.valid && !tb_if.line_tx.valid && !tb_if.client_tx_req.valid
                   && !tb_if.apb_rsp.pready && tb_if.gcc_tx_ready == '0)
  else
    $fatal(
        1,
        "a port is active during reset: client_rx %0d line_tx %0d req %0d pready %0d gcc_tx_ready %b",
        tb_if.client_rx.valid,
        tb_if.line_tx.valid,
        tb_if.client_tx_req.valid,
        tb_if.apb_rsp.pready,
        tb_if.gcc_tx_ready
    );

  // GCC receive streams hold their byte until taken
  for (genvar channel = 0; channel < GCC_CHANNELS; channel++) begin : g_gcc
    assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                     tb_if.gcc_rx[channel].valid && !tb_if.gcc_rx_ready[channel] |=>
                     tb_if.gcc_rx[channel].valid && $stable(
        tb_if.gcc_rx[channel].data
    ))
    else $fatal(1, "gcc_rx[%0d] dropped or changed a byte before it was taken", channel);
  end

  // Every nonzero BEI the transmitter takes equals the near-end violations of
  // the receive frame it reports. The design keeps no frame tags, so the
  // testbench follows each level's mailbox itself: a report is sent once, a
  // zero report never replaces an unsent nonzero one, and of two unsent nonzero
  // reports the older is dropped. A level that leaves terminate mode empties
  // its mailbox, which the testbench does not see. Its copy may then hold a
  // report the design has dropped, but only until the next nonzero report or
  // take, and the design sends BEI = 0 meanwhile. So a nonzero BEI always
  // finds the report the testbench holds. The inserted byte on the line is
  // checked by the transmit tests.
  logic  [3:0] reported_violations[MAX_TRAILS][MF_FRAMES];
  mfas_t       held_frame         [MAX_TRAILS];
  logic        held_unsent        [MAX_TRAILS];
  logic        held_nonzero       [MAX_TRAILS];

  always_ff @(posedge tb_if.clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) begin
      for (int t = 0; t < MAX_TRAILS; t++) begin
        held_frame[t]   <= '0;
        held_unsent[t]  <= 1'b0;
        held_nonzero[t] <= 1'b0;
      end
    end else begin
      if (u_dut.bwd_report.valid && u_dut.bwd_report.overhead) begin
        reported_violations[u_dut.bwd_report.trail][u_dut.bwd_report.mfas] <=
            u_dut.bwd_report.violations;
      end
      for (int t = 0; t < MAX_TRAILS; t++) begin
        if (u_dut.bwd_take[t]) held_unsent[t] <= 1'b0;
        // A take in the same cycle sends the report held before this one
        if (u_dut.bwd_report.valid && u_dut.bwd_report.overhead &&
            u_dut.bwd_report.trail == trail_t'(t) &&
            (u_dut.bwd_report.violations != '0 || u_dut.bwd_take[t] ||
             !held_unsent[t] || !held_nonzero[t])) begin
          held_frame[t]   <= u_dut.bwd_report.mfas;
          held_unsent[t]  <= 1'b1;
          held_nonzero[t] <= u_dut.bwd_report.violations != '0;
        end
      end
    end
  end

  for (genvar trail = 0; trail < MAX_TRAILS; trail++) begin : g_bei
    assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
                     u_dut.bwd_take[trail] && u_dut.bwd_info[trail].bei_biae != BEI_BIAE
                     && u_dut.bwd_info[trail].bei_biae != '0 |->
                     held_unsent[trail] && u_dut.bwd_info[trail].bei_biae
                     == reported_violations[trail][held_frame[trail]])
    else $fatal(1, "trail %0d sends BEI %0d, the held report of receive frame %0d had %0d%s",
                trail, u_dut.bwd_info[trail].bei_biae, held_frame[trail],
                reported_violations[trail][held_frame[trail]],
                held_unsent[trail] ? "" : " and was already sent");
  end

endmodule

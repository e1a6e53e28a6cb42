// FEC events in every cycle across frame latches and a pass latch: none lost, none counted twice
class rx_fec_boundary extends bdo_test_base;
  localparam int LATCHES = 8;

  bit     events_on;
  longint corrected_sent;
  longint uncorrectable_sent;
  longint corrected_latched;
  longint uncorrectable_latched;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  // One event in every cycle, so that every latch falls on a cycle with an
  // event. The model is not fed: the interface does not give the cycle of the
  // capture against the line word, so latches are checked by their sum.
  task drive_events();
    forever begin
      env.wait_cycles(1);
      if (!events_on) continue;
      vif.fec_sideband.valid = 1'b1;
      vif.fec_sideband.corrected = FEC_CORR_W'($urandom);
      vif.fec_sideband.uncorrectable = $urandom_range(1);
      corrected_sent += longint'(vif.fec_sideband.corrected);
      uncorrectable_sent += longint'(vif.fec_sideband.uncorrectable);
    end
  endtask

  // Latches are counted on counters_latched, and each one is read before the next
  task latch_and_read(input string what);
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    int          pulses = 0;
    vif.one_second = 1'b1;
    env.model.strobe();
    while (pulses == 0) begin
      env.wait_cycles(1);
      pulses += vif.counters_latched;
    end
    env.wait_cycles(20);
    env.apb.read(REG_FEC_CORRECTED, corrected);
    env.apb.read(REG_FEC_UNCORRECTABLE, uncorrectable);
    corrected_latched += longint'(corrected);
    uncorrectable_latched += longint'(uncorrectable);
    $display("%s: latched %0d corrected, %0d uncorrectable", what, corrected, uncorrectable);
  endtask

  virtual task body();
    for (int t = 0; t < MAX_TRAILS; t++) env.ctrl.trail[t].mode = MODE_MONITOR;
    env.set_integration(16, 16);
    wait_in_frame(6);
    env.wait_frames(2);
    fork
      drive_events();
      // The model's FEC latches would need the capture cycle, see above
      forever begin
        env.wait_cycles(1);
        env.pending_fec.delete();
      end
    join_none
    events_on = 1;
    for (int n = 0; n < LATCHES; n++) begin
      env.wait_cycles($urandom_range(3 * FRAME_CYCLES, FRAME_CYCLES / 2));
      latch_and_read($sformatf("frame latch %0d", n));
    end

    // A pass latch with the line stopped, then the line returns
    env.gap.mode = GAP_STOPPED;
    env.wait_frames(2);
    latch_and_read("pass latch");
    env.gap.mode = GAP_RANDOM;
    wait_in_frame(10);
    env.wait_frames(2);
    latch_and_read("frame latch after the stop");

    // Events stop, and the last latch takes the rest
    events_on = 0;
    env.wait_frames(2);
    latch_and_read("last latch");
    if (corrected_latched != corrected_sent || uncorrectable_latched != uncorrectable_sent)
      env.fail($sformatf("latched sums %0d corrected, %0d uncorrectable, but %0d and %0d were sent",
                         corrected_latched, uncorrectable_latched, corrected_sent,
                         uncorrectable_sent));
    $display("%0d corrected and %0d uncorrectable counted over %0d latches", corrected_sent,
             uncorrectable_sent, LATCHES + 3);
  endtask
endclass

// High skew at the period tick, with skews at, above and below the threshold

// HIGH_SKEW edges at the status probe
class high_skew_probe extends bdo_otl_observer;
  virtual bdo_otl_tb_if vif;
  bit                   previous;
  int                   edges;

  function new(input virtual bdo_otl_tb_if vif);
    this.vif = vif;
  endfunction

  virtual function void sample(input longint cycle);
    if (vif.block_status.high_skew !== previous) edges++;
    previous = vif.block_status.high_skew;
  endfunction

  virtual function void reset(input longint cycle);
    previous = 0;
    edges = 0;
  endfunction
endclass

class alarm_skew_ticks extends alarm_base;
  localparam int HOLD_PERIODS = 10;
  localparam int CLEAR_PERIODS = 16;  // long enough for a tick without the jitter chunk

  high_skew_probe probe;
  bit             low;  // threshold below one chunk
  int             lane;
  int             lag_words;
  int             phy;  // physical lane of the lagging lane
  int             ppm;
  bit             walk;  // every lane pauses for a cycle once a period

  // Edge counts at the last BLOCK_STICKY read, and mid-period reads of the status
  int             probe_base;
  int             model_base;
  int             ticks_base;
  int             periods_checked;
  int             sticky_reads_set;
  int             status_reads[2];

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 900_000;
    low = name == "alarm_skew_ticks_low";
    probe = new(vif);
    env.observers.push_back(probe);
  endfunction

  // Every edge the model expects, and every optional one the design showed
  function int model_edges();
    return model.high_skew_certain + model.high_skew_taken;
  endfunction

  // Half a period after the model's tick, away from every design tick
  task wait_mid_period();
    longint limit = env.cycle + 2 * model.frame_period + 8;
    while (model.period_count != model.frame_period / 2) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("the model's period count did not reach mid-period");
    end
  endtask

  // Writes and pauses go in the half period after a read, before the next tick
  task wait_between_ticks();
    longint limit = env.cycle + 2 * model.frame_period + 8;
    while (model.period_count < model.frame_period / 4 ||
           model.period_count > 3 * model.frame_period / 4) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("the model's period count stayed near its tick");
    end
  endtask

  // The probe and BLOCK_STICKY against the model since the last read, and at
  // most one edge for each tick in between
  task check_period();
    logic [31:0] value;
    int          seen;
    int          expected;
    int          ticks;
    wait_mid_period();
    if (model.high_skew_open != null)
      env.fail("a high-skew edge of the model is still open at mid-period");
    status_reads[vif.block_status.high_skew]++;
    seen = probe.edges - probe_base;
    expected = model_edges() - model_base;
    ticks = model.high_skew_ticks - ticks_base;
    if (seen != expected)
      env.fail($sformatf("%0d HIGH_SKEW edges at the status probe since the last read, the model %0d",
                         seen, expected));
    if (seen > ticks)
      env.fail($sformatf("%0d HIGH_SKEW edges between two mid-period reads, %0d ticks between",
                         seen, ticks));
    read_reg(OTL_REG_BLOCK_STICKY, value);
    if (value[OTL_BLOCK_HIGH_SKEW] != (expected > 0))
      env.fail($sformatf("BLOCK_STICKY reads %08h after %0d HIGH_SKEW edges of the model",
                         value, expected));
    if (value[OTL_BLOCK_HIGH_SKEW]) begin
      sticky_reads_set++;
      clear_block_sticky(32'(1) << OTL_BLOCK_HIGH_SKEW);
    end
    probe_base = probe.edges;
    model_base = model_edges();
    ticks_base = model.high_skew_ticks;
    periods_checked++;
    if (walk) begin
      for (int p = 0; p < PHY_LANES; p++) env.far_end.pause(p);
      env.wait_cycles(1);
      for (int p = 0; p < PHY_LANES; p++) env.far_end.resume(p);
    end
  endtask

  task hold(input int periods, input string what);
    int probe_start = probe.edges;
    int ticks_start = model.high_skew_ticks;
    int unsure_start = model.high_skew_unsure;
    for (int i = 0; i < periods; i++) check_period();
    $display("cycle %0d: %s, threshold %0d: %0d edges in %0d ticks (%0d unsure), now %0d, %0d timings left",
             env.cycle, what, model.high_skew_words, probe.edges - probe_start,
             model.high_skew_ticks - ticks_start, model.high_skew_unsure - unsure_start,
             vif.block_status.high_skew, model.skew_timings());
  endtask

  task set_threshold(input int words);
    wait_between_ticks();
    set_high_skew(words);
  endtask

  // The paused physical lanes fall behind the others by `words` lane words
  task pause_lanes(input logic [PHY_LANES-1:0] lanes, input int words);
    real    rate = real'(FRAME_WORDS) / real'(FRAME_PERIOD_DEFAULT) * (1.0 + real'(ppm) * 1.0e-6);
    longint cycles = longint'(real'(words) / rate + 0.5);
    wait_between_ticks();
    for (int p = 0; p < PHY_LANES; p++) if (lanes[p]) env.far_end.pause(p);
    env.wait_cycles(cycles);
    for (int p = 0; p < PHY_LANES; p++) if (lanes[p]) env.far_end.resume(p);
    $display("cycle %0d: physical lanes %b paused for %0d cycles (%0d lane words)", env.cycle,
             lanes, cycles, words);
  endtask

  // Only where the band makes the value certain
  task expect_value(input bit value, input string what);
    expect_model(model.high_skew() == value, $sformatf("high skew %0d %s", value, what));
    if (vif.block_status.high_skew !== value)
      env.fail($sformatf("HIGH_SKEW %0d %s, expected %0d", vif.block_status.high_skew, what,
                         value));
  endtask

  virtual task body();
    logic [PHY_LANES-1:0] own;
    ppm = $urandom_range(100);
    for (int p = 0; p < PHY_LANES; p++) begin
      env.far_end.gap[p].mode = GAP_RANDOM;
      env.far_end.gap[p].ppm  = ppm;
    end
    env.far_end.random_map();
    lane = $urandom_range(OTL_LANES - 1);
    lag_words = low ? 0 : CHUNK_WORDS * $urandom_range(12, 6);
    env.far_end.set_skew(lane, LANE_WORD_BITS * lag_words);
    phy = env.far_end.position_of(lane) / PHY_POSITIONS;
    own = 1 << phy;
    $display("lane %0d on physical lane %0d lags by %0d lane words, random gaps at %0d ppm, map%s",
             lane, phy, lag_words, ppm, env.far_end.map_text());
    restart(8);
    short_integration();
    wait_model_aligned(8);
    wait_mid_period();
    probe_base = probe.edges;
    model_base = model_edges();
    ticks_base = model.high_skew_ticks;
    clear_block_sticky(32'(1) << OTL_BLOCK_HIGH_SKEW);
    if (low) low_body(own);
    else main_body(own);
    $display("%0d periods checked, BLOCK_STICKY HIGH_SKEW set in %0d reads", periods_checked,
             sticky_reads_set);
    $display("high skew: %0d ticks aligned, %0d unsure, %0d edges expected, %0d optional of which %0d shown, %0d of %0d timings left",
             model.high_skew_ticks, model.high_skew_unsure, model.high_skew_certain,
             model.high_skew_optional, model.high_skew_taken, model.skew_timings(),
             SKEW_PHASES * SKEW_SAMPLES);
    check_status_registers();
  endtask

  // The skew of the lagging lane against its own physical lane stays put, so
  // it never falls below the lag
  task main_body(input logic [PHY_LANES-1:0] own);
    set_threshold(lag_words);
    hold(HOLD_PERIODS, "skew at the threshold");
    set_threshold(lag_words - CHUNK_WORDS);
    hold(HOLD_PERIODS, "skew one chunk above the threshold");
    expect_value(1, "with the skew one chunk above the threshold");
    set_threshold(lag_words + CHUNK_WORDS);
    expect_reads(0, CLEAR_PERIODS, "the skew one chunk below the threshold");

    // Moves of the lagging physical lane, three chunks up and back
    for (int round = 0; round < 2; round++) begin
      pause_lanes(own, 3 * CHUNK_WORDS);
      hold(HOLD_PERIODS, "skew two chunks above the threshold");
      expect_value(1, "with the skew two chunks above the threshold");
      pause_lanes(~own, 3 * CHUNK_WORDS);
      expect_reads(0, CLEAR_PERIODS, "the skew back to one chunk below the threshold");
    end
  endtask

  // Below one chunk there is no band, and only a zero skew clears. A zero
  // skew needs the four physical lanes in step, so the gaps become even for
  // it. Even gaps send 102 chunks a period in the same pattern, so a common
  // pause of one cycle a period walks the chunk writes past the tick.
  task low_body(input logic [PHY_LANES-1:0] own);
    set_threshold($urandom_range(CHUNK_WORDS - 1));
    hold(HOLD_PERIODS, "no skew but the gaps");
    pause_lanes(own, 2 * CHUNK_WORDS);
    expect_reads(1, HOLD_PERIODS, "a skew of two chunks");
    pause_lanes(~own, 2 * CHUNK_WORDS);
    hold(HOLD_PERIODS, "skew back to the gaps alone");

    for (int p = 0; p < PHY_LANES; p++) env.far_end.gap[p].mode = GAP_EVEN;
    walk = 1;
    expect_reads(0, CLEAR_PERIODS, "no skew and even gaps");
    set_threshold(CHUNK_WORDS - 1);
    pause_lanes(own, CHUNK_WORDS);
    expect_reads(1, HOLD_PERIODS, "a skew of one chunk and even gaps");
    pause_lanes(~own, CHUNK_WORDS);
    expect_reads(0, CLEAR_PERIODS, "the skew back to zero and even gaps");
  endtask

  // The deskew writes the four lane groups in turn, so a skew read at a tick
  // can be a chunk off the lanes' own. Some tick must still give the value.
  task expect_reads(input bit value, input int periods, input string what);
    int start = status_reads[value];
    hold(periods, {value ? "high skew set with " : "high skew clear with ", what});
    expect_model(status_reads[value] > start,
                 $sformatf("high skew never %0d at mid-period with %s", value, what));
  endtask
endclass

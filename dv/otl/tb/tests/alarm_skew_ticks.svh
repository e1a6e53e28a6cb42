// High skew decided at the period tick on the skews of the whole period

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
  localparam int CLEAR_PERIODS = 16;
  localparam int EXCURSION_WORDS = 4 * CHUNK_WORDS;

  high_skew_probe probe;
  bit             low;  // threshold below one chunk
  int             lane;
  int             lag_words;
  int             phy;  // physical lane of the lagging lane
  int             ppm;

  // Edge counts at the last BLOCK_STICKY read
  int             probe_base;
  int             model_base;
  int             ticks_base;
  int             periods_checked;
  int             sticky_reads_set;
  int             steady_periods;
  int             crossing_periods;
  int             clears_timed;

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

  function int clear_level();
    return model.clear_level(model.high_skew_words);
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

  // The probe and BLOCK_STICKY against the model since the last read, with
  // at most one edge for each tick in between. Returns the edges seen.
  task check_period(output int seen);
    logic [31:0] value;
    int          expected;
    int          ticks;
    wait_mid_period();
    if (model.high_skew_open != null)
      env.fail("a high-skew edge of the model is still open at mid-period");
    seen = probe.edges - probe_base;
    expected = model_edges() - model_base;
    ticks = model.high_skew_ticks - ticks_base;
    if (seen != expected)
      env.fail($sformatf(
               "%0d HIGH_SKEW edges at the status probe since the last read, the model %0d",
               seen,
               expected
               ));
    if (seen > ticks)
      env.fail($sformatf(
               "%0d HIGH_SKEW edges between two mid-period reads, %0d ticks between", seen, ticks));
    read_reg(OTL_REG_BLOCK_STICKY, value);
    if (value[OTL_BLOCK_HIGH_SKEW] != (expected > 0))
      env.fail($sformatf(
               "BLOCK_STICKY reads %08h after %0d HIGH_SKEW edges of the model", value, expected));
    if (value[OTL_BLOCK_HIGH_SKEW]) begin
      sticky_reads_set++;
      clear_block_sticky(32'(1) << OTL_BLOCK_HIGH_SKEW);
    end
    probe_base = probe.edges;
    model_base = model_edges();
    ticks_base = model.high_skew_ticks;
    periods_checked++;
  endtask

  function void report(input string what, input int edges, input int periods, input int unsure);
    $display("cycle %0d: %s, threshold %0d: %0d edges in %0d periods (%0d unsure), now %0d, last period read %0d to %0d (%0d in some phase)",
             env.cycle, what, model.high_skew_words, edges, periods, unsure,
             vif.block_status.high_skew, model.period_least, model.period_most,
             model.period_most_low);
  endfunction

  // The status stays at `value` with no edge and no tick in doubt. With
  // `crossing` set, every period also reads the skew at or below the
  // threshold and above it.
  task expect_steady(input bit value, input int periods, input string what,
                     input bit crossing = 0);
    int seen;
    int edges = 0;
    int unsure_start = model.high_skew_unsure;
    for (int i = 0; i < periods; i++) begin
      check_period(seen);
      edges += seen;
      if (vif.block_status.high_skew !== value)
        env.fail($sformatf("HIGH_SKEW %0d with %s, expected to stay %0d",
                           vif.block_status.high_skew, what, value));
      if (crossing)
        expect_model(model.period_least >= 0 && model.period_least <= int'(model.high_skew_words) &&
                     model.period_most > int'(model.high_skew_words),
                     $sformatf("readings %0d to %0d in a period with %s, threshold %0d",
                               model.period_least, model.period_most, what,
                               model.high_skew_words));
      crossing_periods += crossing;
      steady_periods++;
    end
    report(what, edges, periods, model.high_skew_unsure - unsure_start);
    if (edges > 0)
      env.fail($sformatf("%0d HIGH_SKEW edges with %s, expected none", edges, what));
    expect_model(model.high_skew_unsure == unsure_start,
                 $sformatf("a tick in doubt with %s", what));
  endtask

  // The status moves to `value` at one tick within `allowed` periods. A
  // clear must come at the first tick after a whole period read at or below
  // the clear level. A reading that only some slot phases give can leave
  // that period in doubt, so the clear may come from the first period that
  // some phase reads at or below the level up to the first that every phase
  // does, and one later when the readings near the period ends left that
  // tick in doubt. The period in which the stimulus changed is not whole
  // when `skip_first` is set.
  task expect_change(input bit value, input int allowed, input string what,
                     input bit skip_first = 0);
    int seen;
    int edges = 0;
    int clean_first = -1;  // some phase at or below the clear level
    int clean_last = -1;  // every phase
    int moved = -1;
    int unsure_start = model.high_skew_unsure;
    int periods = 0;
    while (moved < 0 && periods < allowed) begin
      int unsure_before = model.high_skew_unsure;
      check_period(seen);
      edges += seen;
      if ((periods > 0 || !skip_first) && model.period_most_low >= 0) begin
        if (clean_first < 0 && model.period_most_low <= clear_level()) clean_first = periods;
        if (clean_last < 0 && model.period_most <= clear_level())
          clean_last = periods + (model.high_skew_unsure > unsure_before);
      end
      if (vif.block_status.high_skew === value) moved = periods;
      periods++;
    end
    report(what, edges, periods, model.high_skew_unsure - unsure_start);
    expect_model(model.high_skew() == value,
                 $sformatf("high skew %0d within %0d periods with %s", value, allowed, what));
    if (moved < 0)
      env.fail($sformatf("HIGH_SKEW %0d after %0d periods with %s, expected %0d",
                         vif.block_status.high_skew, allowed, what, value));
    if (edges != 1)
      env.fail($sformatf("%0d HIGH_SKEW edges with %s, expected one", edges, what));
    if (!value) begin
      expect_model(clean_first >= 0,
                   $sformatf("no period at or below the clear level with %s", what));
      if (moved < clean_first || (clean_last >= 0 && moved > clean_last))
        env.fail($sformatf(
                 "HIGH_SKEW cleared %0d periods after %s, the first whole period at or below the clear level ended %0d after",
                 moved + 1,
                 what,
                 clean_first + 1
                 ));
      clears_timed++;
    end
  endtask

  task set_threshold(input int words);
    wait_between_ticks();
    set_high_skew(words);
  endtask

  // The paused physical lanes fall behind the others by `words` lane words
  task pause_lanes(input logic [PHY_LANES-1:0] lanes, input int words);
    real    rate = real'(FRAME_WORDS) / real'(FRAME_PERIOD_DEFAULT) * (1.0 + real'(ppm) * 1.0e-6);
    longint cycles = longint'(real'(words) / rate + 0.5);
    for (int p = 0; p < PHY_LANES; p++) if (lanes[p]) env.far_end.pause(p);
    env.wait_cycles(cycles);
    for (int p = 0; p < PHY_LANES; p++) if (lanes[p]) env.far_end.resume(p);
    $display("cycle %0d: physical lanes %b paused for %0d cycles (%0d lane words)", env.cycle,
             lanes, cycles, words);
  endtask

  task move_lanes(input logic [PHY_LANES-1:0] lanes, input int words);
    wait_between_ticks();
    pause_lanes(lanes, words);
  endtask

  virtual task body();
    logic [PHY_LANES-1:0] own;
    int                   seen;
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
    check_period(seen);
    clear_block_sticky(32'(1) << OTL_BLOCK_HIGH_SKEW);
    expect_steady(0, 2, "the reset threshold");
    if (low) low_body(own);
    else main_body(own);
    $display("%0d periods checked, %0d steady (%0d crossing the threshold), %0d clears timed, BLOCK_STICKY HIGH_SKEW set in %0d reads",
             periods_checked, steady_periods, crossing_periods, clears_timed, sticky_reads_set);
    $display("high skew: %0d ticks aligned, %0d unsure, %0d edges expected, %0d optional of which %0d shown",
             model.high_skew_ticks, model.high_skew_unsure, model.high_skew_certain,
             model.high_skew_optional, model.high_skew_taken);
    check_status_registers();
  endtask

  // The lagging lane keeps its lag to the other lanes of its physical lane,
  // so the skew never falls below it. Its reading swings a chunk either way
  // with the write rotation and the gaps.
  task main_body(input logic [PHY_LANES-1:0] own);
    // Readings across the threshold in every period
    set_threshold(lag_words);
    expect_change(1, 1, "the skew at the threshold");
    expect_steady(1, HOLD_PERIODS, "the skew at the threshold", 1);
    set_threshold(lag_words - CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "the skew one chunk above the threshold");

    // One chunk below reads up to the threshold, above the clear level
    set_threshold(lag_words + CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "the skew one chunk below the threshold");
    set_threshold(lag_words + 2 * CHUNK_WORDS);
    expect_change(0, CLEAR_PERIODS, "the skew two chunks below the threshold", 1);
    expect_steady(0, 2, "the skew two chunks below the threshold");

    // A short excursion inside one period
    wait_between_ticks();
    pause_lanes(own, EXCURSION_WORDS);
    pause_lanes(~own, EXCURSION_WORDS);
    expect_change(1, 1, "an excursion of four chunks");
    expect_change(0, CLEAR_PERIODS, "the skew back from the excursion");
    expect_steady(0, 2, "the skew back from the excursion");

    // Moves of the lagging physical lane, three chunks up and back
    for (int round = 0; round < 2; round++) begin
      move_lanes(own, 3 * CHUNK_WORDS);
      expect_change(1, 1, "the skew one chunk above the threshold");
      expect_steady(1, HOLD_PERIODS, "the skew one chunk above the threshold");
      move_lanes(~own, 3 * CHUNK_WORDS);
      expect_change(0, CLEAR_PERIODS, "the skew back to two chunks below the threshold");
      expect_steady(0, HOLD_PERIODS / 2, "the skew two chunks below the threshold");
    end
  endtask

  // Below one chunk only a reading of zero in every cycle clears. The write
  // rotation reads a zero skew as one chunk for part of every chunk time, so
  // a link without lane skew stays declared, and even gaps change nothing.
  task low_body(input logic [PHY_LANES-1:0] own);
    set_threshold($urandom_range(CHUNK_WORDS - 1));
    expect_change(1, 1, "no skew but the gaps");
    expect_steady(1, HOLD_PERIODS, "no skew but the gaps", 1);
    move_lanes(own, 2 * CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "a skew of two chunks");
    move_lanes(~own, 2 * CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "the skew back to the gaps alone");

    for (int p = 0; p < PHY_LANES; p++) env.far_end.gap[p].mode = GAP_EVEN;
    expect_steady(1, HOLD_PERIODS, "no skew and even gaps", 1);

    // One chunk of threshold holds, two clear
    set_threshold(CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "no skew, even gaps and a threshold of one chunk");
    set_threshold(2 * CHUNK_WORDS);
    expect_change(0, CLEAR_PERIODS, "no skew, even gaps and a threshold of two chunks", 1);
    expect_steady(0, 2, "no skew, even gaps and a threshold of two chunks");

    set_threshold(CHUNK_WORDS - 1);
    expect_change(1, 1, "no skew and even gaps");
    move_lanes(own, CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "a skew of one chunk and even gaps");
    move_lanes(~own, CHUNK_WORDS);
    expect_steady(1, HOLD_PERIODS, "the skew back to zero and even gaps", 1);
  endtask
endclass

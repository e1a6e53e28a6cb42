// Latches placed around two close error pulses of one position

// CLOSE PAIR AROUND A LATCH
// Every physical lane is held for one stopped period a few lane words before
// the decision of an errored lane frame of one position, then resumed. The
// held words come back to back, so the stopped period's errors and that lane
// frame's errors come a fixed number of cycles apart. The lanes are held
// together so that no skew builds up and the block stays aligned. The stopped
// period pulses at a known offset from the model's, but the lane frame's error
// may pulse from 16 cycles before to 48 after the model's decision, and a
// latch inside that window is compared with the pulses only. Every latch is
// therefore placed outside the window, and each must equal the model's latch.
class alarm_counter_latch extends alarm_latch_stop;
  localparam int FAS_BYTE = 3;  // an OA2 of the check pattern
  localparam logic [7:0] FAS_MASK = 8'h10;
  localparam int HELD_WORDS = 8;  // lane words of the position before its decision at the hold
  localparam int DECISION_WORDS = 4;  // lane frame words 0 to 3, the last with the MFAS
  localparam longint PAIR_CYCLES = 12;  // stopped period pulse to the lane frame's decision
  localparam longint LATCH_GAP = 3;  // latch to the nearest pulse or window edge

  typedef enum int {
    LATCH_BETWEEN,
    LATCH_BEFORE,
    LATCH_AFTER,
    WALK_INSIDE,
    WALK_ACROSS
  } placement_e;

  int position;
  longint errored_frame;
  longint stop_cycle;  // the model's stopped period of the position's physical lane
  longint stop_pulse;  // its error pulses
  longint stop_cycles[PHY_LANES];  // of every physical lane, -1 before the first hold
  longint stop_pulses[PHY_LANES];
  longint decision;  // the model's decision of the errored lane frame
  int base_count;  // errors on every counter of every position before the round

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    foreach (stop_cycles[p]) stop_cycles[p] = -1;
    foreach (stop_pulses[p]) stop_pulses[p] = -1;
    watchdog_cycles = 1_200_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  // STIMULUS
  function void choose_position();
    position = $urandom_range(OTL_LANES - 1);
    phy = position / PHY_POSITIONS;
  endfunction

  function void corrupt_frame(input longint frame, input int byte_index, input logic [7:0] mask);
    chunk_t error = chunk_t'(mask) << (8 * (CHUNK_BITS / 8 - 1 - byte_index));
    if (mask == '0) return;
    if (env.far_end.chunk0_sent.exists(frame))
      env.fail($sformatf("test timing: frame %0d has already been sent", frame));
    if (env.far_end.chunk0_error.exists(frame)) env.far_end.chunk0_error[frame] ^= error;
    else env.far_end.chunk0_error[frame] = error;
  endfunction

  // First frame of the position's lane that opens a lane frame, at least
  // `ahead` lane words past the next word to be sent
  function longint lane_frame_after(input longint ahead);
    longint frame = (env.far_end.next_word[position] + ahead + FRAME_LANE_WORDS - 1) /
        FRAME_LANE_WORDS;
    while (env.far_end.frame_llm(frame) % OTL_LANES != env.far_end.source[position]) frame++;
    return frame;
  endfunction

  // Lane words of the position up to and including the one that decides its
  // next lane frame, as the model and as the far end see them
  function longint model_words_left();
    return (model.frame_start[position] + DECISION_BIT + LANE_WORD_BITS - model.bits[position]) /
        LANE_WORD_BITS;
  endfunction

  function longint sent_words_left(input longint frame);
    return frame * FRAME_LANE_WORDS + DECISION_WORDS - env.far_end.next_word[position];
  endfunction

  // Holds every physical lane when the errored lane frame is decided
  // HELD_WORDS lane words later, and predicts the stopped periods
  task hold_before(input longint frame);
    longint limit = env.cycle + 2 * sent_words_left(frame) +
        longint'(2 * LANE_FRAME_FRAMES) * FRAME_PERIOD_DEFAULT;
    while (sent_words_left(frame) > 2 * FRAME_LANE_WORDS) env.wait_cycles(FRAME_PERIOD_DEFAULT);
    while (sent_words_left(frame) != HELD_WORDS || model_words_left() != HELD_WORDS) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("test timing: the errored lane frame was not reached");
    end
    for (int p = 0; p < PHY_LANES; p++) begin
      env.far_end.hold(p);
      stop_cycles[p] = env.cycle + longint'(LANE_FRAME_FRAMES) * model.frame_period - model.idle[p];
    end
    stop_cycle = stop_cycles[phy];
    $display("cycle %0d: lanes held %0d lane words before the decision of frame %0d",
             env.cycle, HELD_WORDS, frame);
  endtask

  // The lanes resume so that the model decides the errored lane frame in the given cycle
  task resume_for(input longint cycle);
    longint resume_at = cycle - HELD_WORDS;
    longint last_stop = stop_cycle;
    foreach (stop_cycles[p]) if (stop_cycles[p] > last_stop) last_stop = stop_cycles[p];
    if (resume_at < last_stop || resume_at <= env.cycle)
      env.fail($sformatf(
               "test timing: resume in cycle %0d, stopped period in %0d, now %0d",
               resume_at,
               last_stop,
               env.cycle
               ));
    decision = cycle;
    fork
      begin
        run_to(resume_at);
        for (int p = 0; p < PHY_LANES; p++) env.far_end.resume(p);
      end
    join_none
  endtask

  // Stopped period pulse: predicted once the offset is known, else waited for
  task find_stop_pulse();
    if (model.stop_pulse_offset != OFFSET_UNKNOWN) stop_pulse = stop_cycle + model.stop_pulse_offset;
    else begin
      while (!stopped_pulse()) begin
        run_to(env.cycle + 1);
        if (env.cycle > stop_cycle + model.late_cycles) env.fail("no error pulse from the held lane");
      end
      stop_pulse = env.cycle;
    end
    foreach (stop_pulses[p]) stop_pulses[p] = stop_cycles[p] + stop_pulse - stop_cycle;
  endtask

  // The pulses of the pair where the plan put them
  task check_pair_timing();
    run_to(decision + model.late_cycles + 1);
    expect_model(model.stopped_periods[phy] > 0 && pulse_cycles.size() > 0 &&
                 pulse_cycles[0] == stop_pulse, $sformatf(
                 "stopped period pulses in cycle %0d, seen in cycles %p", stop_pulse, pulse_cycles));
    expect_model(model.last_decision[position] == decision, $sformatf(
                 "the errored lane frame decided in cycle %0d, the model decided in %0d",
                 decision, model.last_decision[position]));
  endtask

  // CHECKS
  // The model's latch against the stimulus: the stopped period of the
  // position's physical lane (given), those of the other physical lanes (by
  // their pulse cycles, a few cycles from it) and the errored lane frame
  function void expect_counts(input lane_count_latch_t latch, input int stopped,
                              input int fas, input int llm, input int mfas, input string what);
    longint from = -1;
    foreach (model.latches[i]) if (model.latches[i].cycle < latch.cycle) from = model.latches[i].cycle;
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
      int expected = stopped;
      if (p / PHY_POSITIONS != phy)
        expected = stop_pulses[p/PHY_POSITIONS] > from && stop_pulses[p/PHY_POSITIONS] <= latch.cycle;
      expected += base_count;
      if (p == position) expected += k == LANE_ERROR_FAS ? fas : k == LANE_ERROR_LLM ? llm : mfas;
      expect_model(latch.count[p][k] == expected, $sformatf(
                   "%s: %0d %s errors latched on position %0d, expected %0d",
                   what,
                   latch.count[p][k],
                   lane_error_name(
                       k
                   ),
                   p,
                   expected
                   ));
    end
  endfunction

  // Every counter read back against the pulses and the model's latch, which
  // must be clear of every error window
  task check_latch_exact(input int stopped, input int fas, input int llm, input int mfas,
                         input string what);
    check_counters();
    if (model.latches[$].cycle != alarms.latch_cycles[$] || !model.latches[$].exact)
      env.fail($sformatf(
               "%s: the model's latch of cycle %0d is not exact (latch in cycle %0d)",
               what,
               model.latches[$].cycle,
               alarms.latch_cycles[$]
               ));
    expect_counts(model.latches[$], stopped, fas, llm, mfas, what);
  endtask

  // The next latch away from every decision, checked
  task strobe_check_exact(input int stopped, input int fas, input int llm, input int mfas,
                          input string what);
    strobe();
    env.wait_cycles(model.late_cycles + 8);
    check_latch_exact(stopped, fas, llm, mfas, what);
  endtask

  // A new round waits for alignment and a quiet latch
  task settle_round();
    wait_model_aligned(12);
    strobe_check_exact(0, 0, 0, 0, "latch before the round");
  endtask

  // ROUNDS
  // The stopped periods give one FAS, LLM and MFAS error on every position,
  // and the errored lane frame one more FAS error on the position.
  task pair_round(input placement_e placement);
    longint latch_cycle;
    longint held_latch;
    string what = placement.name();
    settle_round();
    choose_position();
    errored_frame = lane_frame_after(2 * FRAME_LANE_WORDS);
    corrupt_frame(errored_frame, FAS_BYTE, FAS_MASK);
    $display("cycle %0d: %s, position %0d (lane %0d), FAS error in frame %0d", env.cycle, what,
             position, env.far_end.source[position], errored_frame);
    watch_pulses();
    hold_before(errored_frame);
    pulse_cycles.delete();
    if (placement != LATCH_BETWEEN && model.stop_pulse_offset == OFFSET_UNKNOWN)
      env.fail("test order: the stopped period offset is learnt in the first round");
    find_stop_pulse();

    case (placement)
      LATCH_BETWEEN: begin
        latch_cycle = stop_pulse + 2;
        resume_for(latch_cycle + model.early_cycles + LATCH_GAP + 1);
        latch_at(latch_cycle);
        check_pair_timing();
        check_latch_exact(1, 0, 0, 0, "latch between the pulses");
        strobe_check_exact(0, 1, 0, 0, "latch after the pair");
      end
      LATCH_BEFORE: begin
        latch_cycle = stop_pulse - LATCH_GAP;
        resume_for(latch_cycle + model.early_cycles + LATCH_GAP + 1);
        latch_at(latch_cycle);
        check_latch_exact(0, 0, 0, 0, "latch before the pair");
        check_pair_timing();
        strobe_check_exact(1, 1, 0, 0, "latch after the pair");
      end
      LATCH_AFTER: begin
        resume_for(stop_pulse + PAIR_CYCLES);
        latch_cycle = decision + model.late_cycles + LATCH_GAP - 1;
        latch_at(latch_cycle);
        check_pair_timing();
        check_latch_exact(1, 1, 0, 0, "latch just after the pair");
        strobe_check_exact(0, 0, 0, 0, "latch after that");
      end
      // The lane frame's window ends in the held latch cycle
      WALK_INSIDE: begin
        latch_cycle = stop_pulse - 2;
        held_latch = latch_cycle + COUNTER_WALK_CYCLES + 1;
        resume_for(held_latch - model.late_cycles);
        latch_at(latch_cycle);
        strobe_in_walk(latch_cycle, held_latch);
        check_pair_timing();
        check_latch_exact(1, 1, 0, 0, "held latch at the end of the walk");
        strobe_check_exact(0, 0, 0, 0, "latch after the held one");
      end
      default: begin
        latch_cycle = stop_pulse - 2;
        held_latch = latch_cycle + COUNTER_WALK_CYCLES + 1;
        resume_for(held_latch + model.early_cycles + LATCH_GAP + 1);
        latch_at(latch_cycle);
        strobe_in_walk(latch_cycle, held_latch);
        check_pair_timing();
        check_latch_exact(1, 0, 0, 0, "held latch between the pulses");
        strobe_check_exact(0, 1, 0, 0, "latch after the pair");
      end
    endcase
  endtask

  // A strobe in the walk after the latch, held to the walk's end. The first
  // latch's counters of the position are read in the walk, before the held latch.
  task strobe_in_walk(input longint latch_cycle, input longint held_latch);
    logic [31:0] value[LANE_ERROR_KINDS];
    lane_count_latch_t first;
    run_to(latch_cycle + COUNTER_WALK_CYCLES / 2 - 1);
    env.strobes_requested++;
    for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
      otl_reg_addr_t base = k == LANE_ERROR_FAS ? OTL_REG_FAS_COUNT :
        k == LANE_ERROR_LLM ? OTL_REG_LLM_COUNT : OTL_REG_MFAS_COUNT;
      read_reg(otl_position_reg(base, position), value[k]);
    end
    if (env.cycle >= held_latch) env.fail("test timing: the reads in the walk ran into the latch");
    run_to(held_latch + 1);
    if (alarms.latch_cycles.size() < 2 || alarms.latch_cycles[$-1] != latch_cycle ||
        alarms.latch_cycles[$] != held_latch)
      env.fail($sformatf("the strobe in the walk latched in cycle %0d, expected %0d",
                         alarms.latch_cycles[$], held_latch));
    while (model.latches.size() < 2 || !model.latches[$-1].settled) env.wait_cycles(1);
    first = model.latches[$-1];
    if (first.cycle != latch_cycle || !first.exact)
      env.fail($sformatf("the model's latch of cycle %0d is not exact", first.cycle));
    expect_counts(first, 0, 0, 0, 0, "latch before the walk");
    for (int k = 0; k < LANE_ERROR_KINDS; k++)
      if (value[k] != 32'(first.count[position][k]))
        env.fail($sformatf(
                 "%s_COUNT of position %0d reads %0d in the walk, the model latched %0d",
                 lane_error_name(
                     k
                 ),
                 position,
                 value[k],
                 first.count[position][k]
                 ));
  endtask

  task configure();
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
  endtask

  virtual task body();
    string only;
    configure();
    pair_round(LATCH_BETWEEN);
    // Debug only: one later round, never used in the test list
    if ($value$plusargs("round=%s", only)) begin
      placement_e placement;
      placement = LATCH_BETWEEN;
      while (placement.name() != only && placement != placement.last()) placement = placement.next();
      if (placement.name() != only) env.fail($sformatf("no round %s", only));
      pair_round(placement);
    end else if (name == "alarm_counter_latch_walk") begin
      pair_round(WALK_INSIDE);
      pair_round(WALK_ACROSS);
    end else begin
      pair_round(LATCH_BEFORE);
      pair_round(LATCH_AFTER);
    end
    settle_round();
    env.wait_frames(2);
  endtask
endclass

// SATURATION AND A CLOSE PAIR
// In one interval a position gets 253 LLM and 254 MFAS errors and then the
// close pair, each pulse with all three kinds. The LLM counter reaches all
// ones with the pair's second pulse, and the MFAS counter reaches it with the
// first and saturates on the second. The lane frame after the pair is an LLM
// and MFAS error against it and falls in the next interval.
//
// The run is filled at a PERIOD of one cycle. Every physical lane is held for
// four stopped periods just after lane frame word 0 of each of the first 50
// errored lane frames, which keeps the FAS run below OOF and gives five LLM
// and five MFAS errors per lane frame. Every position also takes the four
// FAS, LLM and MFAS errors of each hold. PERIOD goes back to its reset value
// before the pair.
class alarm_counter_latch_saturation extends alarm_counter_latch;
  localparam int LLM_BEFORE = 253;
  localparam int MFAS_BEFORE = 254;
  localparam logic [7:0] MFAS_MASK = 8'h01;
  localparam int unsigned FILL_PERIOD = 1;
  localparam int FILL_HOLDS = 50;  // lane frames with stopped periods before them
  localparam int FILL_STOPS = 4;  // stopped periods per hold
  localparam int FILL_ERRORS = FILL_HOLDS * FILL_STOPS;
  localparam int LLM_FRAMES = LLM_BEFORE - FILL_ERRORS;  // odd, for llm_offset
  localparam int MFAS_FRAMES = MFAS_BEFORE - FILL_ERRORS;
  localparam longint WRITE_CYCLES = 16;  // FRAME_CTRL write to the new PERIOD counting

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = longint'(MFAS_FRAMES + 40) * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  // LLM offset of lane frame i of a run of an odd number of errors, in steps of
  // one lane. Each lane frame differs from the one before, the last is zero,
  // and the lane number never changes.
  function int llm_offset(input int i);
    if (i >= LLM_FRAMES) return 0;
    if (i < 3) return i == 0 ? OTL_LANES : i == 1 ? 2 * OTL_LANES : 0;
    return (i - 3) % 2 == 0 ? OTL_LANES : 0;
  endfunction

  function void set_llm_offset(input longint frame, input int offset);
    int sent = env.far_end.frame_llm(frame);
    corrupt_frame(frame, FAS_LLM_BYTE, 8'(sent) ^ 8'((sent + offset) % LLM_COUNT));
  endfunction

  // PERIOD CHANGE
  // Written right after a design tick, so that no tick of the old value can
  // be taken for the first one of the new value
  task set_period(input int unsigned period);
    longint limit = env.cycle + 2 * longint'(model.frame_period) + 16;
    wait_settled();
    while (!vif.period_tick) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no period_tick to write FRAME_CTRL after");
    end
    alarms.new_period = period;
    alarms.relearn_after = env.cycle + 2048;
    alarms.relearn = 1;
    env.ctrl.frame_period = period_t'(period);
    write_reg(OTL_REG_FRAME_CTRL, {22'h0, env.ctrl.frame_period});
    alarms.relearn_after = env.cycle + WRITE_CYCLES;
    limit = env.cycle + 2048;
    while (alarms.relearn) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no period_tick in 2,048 cycles after a PERIOD write");
    end
    $display("cycle %0d: PERIOD %0d", env.cycle, period);
  endtask

  // FILL
  // Until the position has been given every lane word before `word`
  task wait_word(input longint word);
    longint limit = env.cycle + 4 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (env.far_end.next_word[position] < word) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("position %0d did not reach lane word %0d",
                                                position, word));
    end
    if (env.far_end.next_word[position] != word)
      env.fail($sformatf("test timing: position %0d passed lane word %0d", position, word));
  endtask

  function bit stops_reached(input int start[PHY_LANES]);
    for (int p = 0; p < PHY_LANES; p++)
    if (model.stopped_periods[p] < start[p] + FILL_STOPS) return 0;
    return 1;
  endfunction

  // Every physical lane held after lane frame word 0 of the frame until the
  // model has counted four stopped periods on each of them
  task hold_in_frame(input longint frame);
    int     start[PHY_LANES];
    int     counted;
    longint limit;
    wait_word(frame * FRAME_LANE_WORDS + 1);
    counted = model.counted_frames[position];
    foreach (start[p]) start[p] = model.stopped_periods[p];
    for (int p = 0; p < PHY_LANES; p++) env.far_end.hold(p);
    limit = env.cycle + longint'(FILL_STOPS + 1) * LANE_FRAME_FRAMES * model.frame_period + 64;
    while (!stops_reached(start)) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no stopped periods from the held lanes");
    end
    for (int p = 0; p < PHY_LANES; p++) env.far_end.resume(p);
    wait_word(frame * FRAME_LANE_WORDS + DECISION_WORDS);
    env.wait_cycles(2);
    expect_model(model.counted_frames[position] == counted + 1 && !model.oof[position],
                 $sformatf("position %0d: lane frame %0d read in frame after the hold", position,
                           frame));
    foreach (start[p])
    expect_model(model.stopped_periods[p] == start[p] + FILL_STOPS, $sformatf(
                 "physical lane %0d: %0d stopped periods in the hold, expected %0d", p,
                 model.stopped_periods[p] - start[p], FILL_STOPS));
  endtask

  virtual task body();
    longint first_frame;
    longint limit;
    int     counted;
    int count_max = (1 << cfg_bits()) - 1;
    if (count_max != 255)
      env.fail($sformatf("the test needs 8-bit counters, the build has %0d", cfg_bits()));
    configure();
    strobe_check_exact(0, 0, 0, 0, "latch before the run");
    set_period(FILL_PERIOD);

    // MFAS corrupted in lane frames 0 to 52, so 53 is an error against 52,
    // and LLMs off in 0 to 52; lane frame 54 is the errored one of the pair
    choose_position();
    first_frame = lane_frame_after(2 * FRAME_LANE_WORDS);
    for (int i = 0; i < MFAS_FRAMES; i++) begin
      longint frame = first_frame + longint'(i) * OTL_LANES;
      set_llm_offset(frame, llm_offset(i));
      if (i < MFAS_FRAMES - 1) corrupt_frame(frame, FAS_MFAS_BYTE, i % 2 == 0 ? 8'h01 : 8'h02);
    end
    errored_frame = first_frame + longint'(MFAS_FRAMES) * OTL_LANES;
    corrupt_frame(errored_frame, FAS_BYTE, FAS_MASK);
    corrupt_frame(errored_frame, FAS_MFAS_BYTE, MFAS_MASK);
    set_llm_offset(errored_frame, OTL_LANES);
    $display("cycle %0d: position %0d (lane %0d), errors in frames %0d to %0d", env.cycle,
             position, env.far_end.source[position], first_frame, errored_frame);

    for (int i = 0; i < FILL_HOLDS; i++) hold_in_frame(first_frame + longint'(i) * OTL_LANES);
    base_count = FILL_ERRORS;
    $display("cycle %0d: %0d holds of %0d stopped periods done", env.cycle, FILL_HOLDS,
             FILL_STOPS);
    set_period(FRAME_PERIOD_DEFAULT);

    watch_pulses();
    hold_before(errored_frame);
    pulse_cycles.delete();
    find_stop_pulse();
    resume_for(stop_pulse + PAIR_CYCLES);
    check_pair_timing();
    strobe_check_exact(1, 1, LLM_BEFORE + 1 - base_count, count_max - 1 - base_count,
                       "latch after the pair");
    expect_model(model.latches[$].errors[position][LANE_ERROR_LLM] == LLM_BEFORE + 2 &&
                 model.latches[$].errors[position][LANE_ERROR_MFAS] == MFAS_BEFORE + 2,
                 "the pair took LLM to all ones and MFAS one past it");
    base_count = 0;

    // The lane frame after the errored one. The strobe waits for its decision
    // and pulse window, else the latch comes a lane frame too early.
    counted = model.counted_frames[position];
    wait_model_aligned(12);
    limit = env.cycle + 2 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (model.counted_frames[position] == counted) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("the lane frame after the errored one was not read");
    end
    run_to(model.last_decision[position] + model.late_cycles + LATCH_GAP);
    strobe_check_exact(0, 0, 1, 1, "latch after the saturated one");
    env.wait_frames(2);
  endtask

  function int cfg_bits();
    return int'(env.cfg.error_count_bits);
  endfunction
endclass

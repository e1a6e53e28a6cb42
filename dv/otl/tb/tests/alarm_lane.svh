// Lane errors and lane alarms, each raised by the impairment that causes it

// FAS, LLM or MFAS errors on one lane: a short run, then one long enough for the alarm
class alarm_lane_errors extends alarm_base;
  int lane;
  int position;
  int kind;
  int byte_index;
  int short_run;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 600_000;
    case (name)
      "alarm_fas": kind = LANE_ERROR_FAS;
      "alarm_llm": kind = LANE_ERROR_LLM;
      default: kind = LANE_ERROR_MFAS;
    endcase
    // OA2 of FAS byte 3 is in the search and the check pattern
    byte_index = kind == LANE_ERROR_FAS ? 3 : kind == LANE_ERROR_LLM ? FAS_LLM_BYTE : FAS_MFAS_BYTE;
    short_run = kind == LANE_ERROR_FAS ? 4 : 3;
  endfunction

  // Errors in the lane frames: the FAS in every damaged one, the LLM and MFAS
  // also in the first good one after them
  function int errors_of(input int frames);
    return kind == LANE_ERROR_FAS ? frames : frames + 1;
  endfunction

  task errored_run(input int frames);
    logic [7:0] masks[$];
    if (kind == LANE_ERROR_FAS) for (int i = 0; i < frames; i++) masks.push_back(8'h10);
    else alternating(frames, masks);
    corrupt_lane_frames(lane, byte_index, masks);
    wait_lane_frames(frames + 3);
  endtask

  virtual task body();
    int alarm_sig = kind == LANE_ERROR_FAS ? ALARM_OOF : kind == LANE_ERROR_LLM ? ALARM_OOLLM : ALARM_OOMFAS;
    int matched_before;
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    lane = $urandom_range(OTL_LANES - 1);
    position = env.far_end.position_of(lane);
    $display("lane %0d at position %0d, map%s", lane, position, env.far_end.map_text());
    strobe_and_check();

    // Four errors in a row raise no alarm
    errored_run(short_run);
    expect_model(!model.lane_alarm(alarm_sig, position), "no alarm after four errors");
    strobe_and_check();
    expect_model(model.latches[$].count[position][kind] == errors_of(short_run), $sformatf(
                 "%0d %s errors latched", errors_of(short_run), lane_error_name(kind)));
    check_status_registers();

    // Six errored lane frames raise it, and it clears once they are good again
    matched_before = alarms.slot_matched[model.slot_of(alarm_sig, position)];
    errored_run(6);
    wait_model_aligned(8);
    wait_settled();
    expect_model(alarms.slot_matched[model.slot_of(alarm_sig, position)] == matched_before + 2,
                 "the alarm was declared and cleared once");
    strobe_and_check();
    expect_model(model.latches[$].count[position][kind] == (kind == LANE_ERROR_FAS ? 5 : 7),
                 "the errors of the long run latched");
    check_status_registers();
    env.wait_frames(2 * short_periods);
  endtask
endclass

// The far end sends OA2 in place of the LLM, then inserts it again
class alarm_llm_off extends alarm_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 800_000;
  endfunction

  // Every position OOR, LOR and OOLLM, the block OOL and LOL, no duplicate
  function bit none_accepted();
    for (int p = 0; p < OTL_LANES; p++)
    if (!model.lane_alarm(ALARM_OOR, p) || !model.lane_alarm(ALARM_LOR, p) ||
        !model.lane_alarm(ALARM_OOLLM, p))
      return 0;
    return model.lol() && !model.block_aligned() && !model.duplicate &&
        model.lane_alarm(ALARM_OOL, ALARM_BLOCK) && !model.map_valid;
  endfunction

  virtual task body();
    longint limit;
    longint words;
    longint gains;
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);

    // No LLM follows the one before, so every number is withdrawn and none accepted
    env.far_end.llm_insert = 0;
    limit = env.cycle + 16 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (!none_accepted()) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("stimulus check: a position still in recovery or LOR clear");
    end
    wait_settled();
    words = env.rx_sb.words_checked;
    gains = env.rx_sb.alignment_gains;
    for (int i = 0; i < 6; i++) begin
      wait_lane_frames(1);
      expect_model(none_accepted(), "no number accepted while the LLM is off");
    end
    if (env.rx_sb.words_checked != words || env.rx_sb.alignment_gains != gains)
      env.fail($sformatf("the block aligned %0d times and gave %0d words with the LLM off",
                         env.rx_sb.alignment_gains - gains, env.rx_sb.words_checked - words));
    strobe_and_check();
    check_status_registers();

    env.far_end.llm_insert = 1;
    wait_model_aligned(16);
    env.wait_frames(2 * short_periods);
    strobe_and_check();
    check_status_registers();
  endtask
endclass

// One position carries a copy of another lane, so one number is duplicated and one missing
class alarm_duplicate extends alarm_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 700_000;
  endfunction

  virtual task body();
    int lane_at     [OTL_LANES];
    int original_map[OTL_LANES];
    int copy;
    int original;
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    foreach (lane_at[s]) lane_at[s] = env.far_end.source[s];
    original_map = lane_at;
    copy = $urandom_range(OTL_LANES - 1);
    original = (copy + $urandom_range(OTL_LANES - 1, 1)) % OTL_LANES;
    $display("position %0d carries lane %0d, lane %0d is missing", copy, lane_at[original],
             lane_at[copy]);
    lane_at[copy] = lane_at[original];

    // The position keeps its old number until it leaves frame, so the words
    // it delivers meanwhile are another lane's
    env.rx_sb.expect_corruption = 1;
    env.far_end.set_map(lane_at);
    wait_lane_frames(10);
    expect_model(model.duplicate && model.lol(), "duplicate number and LOL");
    strobe_and_check();
    check_status_registers();

    env.far_end.set_map(original_map);
    wait_model_aligned(12);
    env.wait_frames(2 * short_periods);
    strobe_and_check();
    check_status_registers();
  endtask
endclass

// A lane stuck at all ones goes missing without a duplicate
class alarm_stuck extends alarm_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 700_000;
  endfunction

  virtual task body();
    int lane = $urandom_range(OTL_LANES - 1);
    int position;
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    position = env.far_end.position_of(lane);
    env.rx_sb.expect_corruption = 1;
    env.far_end.stick(lane, 16'hFFFF);
    wait_lane_frames(9);
    expect_model(
        model.oof[position] && model.oollm[position] && model.oomfas[position] &&
                 model.lof_early[position].declared && !model.duplicate,
        "OOF, OOLLM, OOMFAS and LOF on the stuck lane, no duplicate");
    strobe_and_check();
    check_status_registers();
    env.far_end.unstick(lane);
    wait_model_aligned(6);
    env.wait_frames(2 * short_periods);
    strobe_and_check();
    check_status_registers();
  endtask
endclass

// A bit deleted from or inserted into one lane
class alarm_slip extends alarm_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 600_000;
  endfunction

  virtual task body();
    int lane = $urandom_range(OTL_LANES - 1);
    int position;
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    position = env.far_end.position_of(lane);
    env.rx_sb.expect_corruption = 1;
    env.far_end.skew_step(lane, name == "alarm_slip_insert" ? 1 : -1);
    wait_lane_frames(6);
    expect_model(model.candidates_taken[position] >= 1, "the slipped lane searched again");
    wait_model_aligned(6);
    if (model.reacquire_notes[position] > 0)
      $display("note: the shifted FAS ended right at the OOF decision of position %0d", position);
    env.wait_frames(2 * short_periods);
    strobe_and_check();
    check_status_registers();
  endtask
endclass

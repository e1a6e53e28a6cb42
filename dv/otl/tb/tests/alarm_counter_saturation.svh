// Error counters driven past all ones, for a build with narrow counters

// SATURATION IN ONE INTERVAL
// Four logical lanes get FAS, LLM and MFAS errors between two strobes. Three
// of them end one below, at and one above all ones, each in another kind. The
// fourth has an LLM and an MFAS error in every lane frame and a FAS error in
// four of every five, because a fifth in a row would take it out of frame. The
// next interval has a few errors on the same lanes and must count from zero.
class alarm_counter_saturation extends alarm_base;
  localparam int SATURATION_LANES = 4;
  localparam int FAS_BYTE = 3;  // an OA2 of the check pattern
  localparam logic [7:0] FAS_MASK = 8'h10;
  localparam int FAS_RUN = BAD_LANE_FRAMES - 1;  // FAS errors in a row that keep the lane in frame
  localparam int MAX_COUNT_BITS = 10;  // wider counters take too long to fill
  localparam int SATURATED_COUNTERS = 9;  // two on each of the first three lanes, three on the last

  int unsigned count_max;
  int lanes[SATURATION_LANES];
  int positions[SATURATION_LANES];
  int planned[OTL_LANES][LANE_ERROR_KINDS];  // errors of the interval per position
  longint last_frame;  // last frame that carries a planned error
  longint first_free;  // first frame a new plan may use
  int saturated_reads;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    count_max = (32'd1 << cfg.error_count_bits) - 1;
    last_frame = -1;
    watchdog_cycles = longint'(fas_frames(count_max + 1) + 60) * LANE_FRAME_FRAMES *
        FRAME_PERIOD_DEFAULT;
  endfunction

  // Lane frames that hold a number of FAS errors, in runs of four
  function int fas_frames(input int errors);
    return errors == 0 ? 0 : errors + (errors - 1) / FAS_RUN;
  endfunction

  // LLM offset of lane frame i, in steps of one lane. Each lane frame's offset
  // differs from the one before, so each is an LLM error, and the last is zero,
  // so the lane frame after the run is good. The lane number never changes.
  function int llm_offset(input int i, input int errors);
    if (i >= errors) return 0;
    if (errors % 2 == 0) return i % 2 == 0 ? OTL_LANES : 0;
    if (i < 3) return i == 0 ? OTL_LANES : i == 1 ? 2 * OTL_LANES : 0;
    return (i - 3) % 2 == 0 ? OTL_LANES : 0;
  endfunction

  function void add_error(input longint frame, input int byte_index, input logic [7:0] mask);
    chunk_t error = chunk_t'(mask) << (8 * (CHUNK_BITS / 8 - 1 - byte_index));
    if (mask == '0) return;
    if (env.far_end.chunk0_error.exists(frame)) env.far_end.chunk0_error[frame] ^= error;
    else env.far_end.chunk0_error[frame] = error;
  endfunction

  // STIMULUS
  // Errors in the lane frames of one lane from the second frame ahead of its
  // furthest position. LLM and MFAS runs end with one good lane frame, which is
  // still an error because the one before it was bad. A new plan leaves every
  // lane one good lane frame after the last one, so that a FAS run of the
  // earlier plan is not extended to five.
  function void plan_lane(input int slot, input int fas, input int llm, input int mfas);
    int     lane = lanes[slot];
    int     frames = fas_frames(fas);
    longint frame = 0;
    if (llm == 1 || mfas == 1) env.fail("a run of one LLM or MFAS error cannot be planned");
    if (llm > frames) frames = llm;
    if (mfas > frames) frames = mfas;
    for (int s = 0; s < OTL_LANES; s++)
    if (env.far_end.source[s] == lane && env.far_end.next_word[s] / FRAME_LANE_WORDS > frame)
      frame = env.far_end.next_word[s] / FRAME_LANE_WORDS;
    frame += 2;
    if (frame < first_free) frame = first_free;
    while (env.far_end.frame_llm(frame) % OTL_LANES != lane) frame++;

    for (int i = 0; i < frames; i++) begin
      int llm_sent = env.far_end.frame_llm(frame);
      int llm_bad = (llm_sent + llm_offset(i, llm)) % LLM_COUNT;
      if (i < fas_frames(fas) && i % (FAS_RUN + 1) != FAS_RUN) add_error(frame, FAS_BYTE, FAS_MASK);
      add_error(frame, FAS_LLM_BYTE, 8'(llm_sent) ^ 8'(llm_bad));
      if (i < mfas - 1) add_error(frame, FAS_MFAS_BYTE, i % 2 == 0 ? 8'h01 : 8'h02);
      if (frame > last_frame) last_frame = frame;
      frame += OTL_LANES;
    end
    planned[positions[slot]][LANE_ERROR_FAS]  = fas;
    planned[positions[slot]][LANE_ERROR_LLM]  = llm;
    planned[positions[slot]][LANE_ERROR_MFAS] = mfas;
  endfunction

  function void clear_plan();
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++) planned[p][k] = 0;
    first_free = last_frame < 0 ? 0 : last_frame + OTL_LANES + 1;
    last_frame = -1;
  endfunction

  // Until every position has sent the frame after the last planned error
  task wait_plan_sent();
    longint frames_left = last_frame + 4 - env.far_end.next_word[0] / FRAME_LANE_WORDS;
    longint limit = env.cycle + frames_left * FRAME_PERIOD_DEFAULT;
    for (int s = 0; s < OTL_LANES; s++)
      while (env.far_end.next_word[s] / FRAME_LANE_WORDS <= last_frame + 1) begin
        env.wait_cycles(FRAME_PERIOD_DEFAULT / 4);
        if (env.cycle > limit) env.fail($sformatf("frame %0d not sent in time", last_frame + 1));
      end
    env.wait_cycles(model.late_cycles + 8);
  endtask

  // CHECK
  // Every counter against the pulses the checker saw, the model's latch and the
  // plan, which saturates at all ones and counts each interval from zero
  task check_interval(input string what);
    lane_count_latch_t latch;
    logic [31:0] value;
    strobe();
    env.wait_cycles(model.late_cycles + 8);
    while (env.cycle < alarms.latch_cycles[$] + 8 || !model.latches[$].settled) env.wait_cycles(1);
    latch = model.latches[$];
    expect_model(latch.cycle == alarms.latch_cycles[$] && latch.exact,
                 "the latch is clear of every error decision");
    counter_checks++;
    model_counter_checks++;
    for (int p = 0; p < OTL_LANES; p++)
      for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
        otl_reg_addr_t base = k == LANE_ERROR_FAS ? OTL_REG_FAS_COUNT :
          k == LANE_ERROR_LLM ? OTL_REG_LLM_COUNT : OTL_REG_MFAS_COUNT;
        int expected = planned[p][k] > int'(count_max) ? int'(count_max) : planned[p][k];
        expect_model(latch.errors[p][k] == planned[p][k], $sformatf(
                     "%0d %s errors of position %0d in the %s, the model counted %0d",
                     planned[p][k],
                     lane_error_name(
                         k
                     ),
                     p,
                     what,
                     latch.errors[p][k]
                     ));
        read_reg(otl_position_reg(base, p), value);
        if (value != 32'(expected) || value != 32'(latch.count[p][k]) ||
          value != 32'(alarms.latched[p][k]))
          env.fail($sformatf(
                   "%s_COUNT of position %0d reads %0d after %0d errors in the %s: expected %0d, model %0d, pulses %0d",
                   lane_error_name(
                       k
                   ),
                   p,
                   value,
                   planned[p][k],
                   what,
                   expected,
                   latch.count[p][k],
                   alarms.latched[p][k]
                   ));
        if (value == count_max) saturated_reads++;
      end
    $display("cycle %0d: %s checked, counts of the lanes under test:", env.cycle, what);
    for (int slot = 0; slot < SATURATION_LANES; slot++)
      $display(
          "  lane %0d at position %0d: FAS %0d, LLM %0d, MFAS %0d errors",
          lanes[slot],
          positions[slot],
          planned[positions[slot]][LANE_ERROR_FAS],
          planned[positions[slot]][LANE_ERROR_LLM],
          planned[positions[slot]][LANE_ERROR_MFAS]
      );
  endtask

  virtual task body();
    int                 order [OTL_LANES];
    int unsigned        span;
    logic        [31:0] value;
    if (int'(env.cfg.error_count_bits) > MAX_COUNT_BITS)
      env.fail($sformatf(
               "%0d-bit counters: the test needs a build with at most %0d",
               env.cfg.error_count_bits,
               MAX_COUNT_BITS
               ));
    read_reg(OTL_REG_BUILD, value);
    if (value[4:0] != env.cfg.error_count_bits)
      env.fail(
          $sformatf(
          "BUILD reads %08h, the testbench built %0d-bit counters", value, env.cfg.error_count_bits
          ));

    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    clear_plan();
    strobe_and_check();

    // Interval up to and past all ones
    foreach (order[l]) order[l] = l;
    order.shuffle();
    for (int slot = 0; slot < SATURATION_LANES; slot++) begin
      lanes[slot] = order[slot];
      positions[slot] = env.far_end.position_of(lanes[slot]);
    end
    span = fas_frames(count_max + 1);
    plan_lane(0, count_max - 1, count_max, count_max + 1);
    plan_lane(1, count_max, count_max + 1, count_max - 1);
    plan_lane(2, count_max + 1, count_max - 1, count_max);
    plan_lane(3, count_max + 1, span, span);
    $display("cycle %0d: errors planned up to frame %0d, %0d lane frames", env.cycle, last_frame,
             span);
    wait_plan_sent();
    check_interval("interval past saturation");
    expect_model(saturated_reads == SATURATED_COUNTERS, $sformatf(
                 "%0d counters read all ones", saturated_reads));
    check_status_registers();

    // The next interval starts from zero
    clear_plan();
    plan_lane(0, 1, 2, 3);
    plan_lane(2, 4, 3, 2);
    plan_lane(3, 3, 5, 6);
    wait_plan_sent();
    check_interval("interval after saturation");
    check_status_registers();
    env.wait_frames(2 * short_periods);
  endtask
endclass

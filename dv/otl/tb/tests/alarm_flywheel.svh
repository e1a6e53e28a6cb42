// LLM flywheel against the received LLM, in the reset configuration

// Lanes and lane recovery watched against the model. A lane whose flywheel is
// off by a multiple of 20 leaves recovery after five counted lane frames,
// accepts its number again with the right flywheel, and the block aligns.
class alarm_flywheel extends alarm_base;
  // Seven lane frames and two frame periods at the nominal rate
  localparam longint REALIGN_CYCLES = 7 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT +
      2 * FRAME_PERIOD_DEFAULT;
  localparam int SKEW_WORDS = 20;
  localparam int WRONG_ACCEPT_LANE = 17;
  localparam int CHECK_FRAMES = 12;

  // OOR changes of every position, as counted lane frames from base_frames
  int     base_frames  [OTL_LANES];
  bit     was_oor      [OTL_LANES];
  int     withdrawn_at [OTL_LANES] [$];
  int     accepted_at  [OTL_LANES] [$];
  int     accepted_llm [OTL_LANES] [$];
  longint accepted_when[OTL_LANES] [$];
  bit     watching;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 1_000_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  // SETUP
  // Random map, up to 20 lane words of skew, registers at their reset values
  task start_lanes();
    env.far_end.random_map();
    for (int l = 0; l < OTL_LANES; l++)
      env.far_end.set_skew(l, $urandom_range(LANE_WORD_BITS * SKEW_WORDS));
    $display("map%s", env.far_end.map_text());
    restart(8);
  endtask

  task wait_rx_words();
    longint limit = env.cycle + 4 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (env.rx_sb.words_checked == 0) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("otu_rx carries no word after alignment");
    end
  endtask

  // LLM byte of a frame as the far end will send it
  function void set_llm(input longint frame, input int value);
    logic [7:0] mask = 8'(env.far_end.frame_llm(frame) ^ value);
    chunk_t     error = chunk_t'(mask) << CHUNK_LLM_LSB;
    if (env.far_end.chunk0_sent.exists(frame))
      env.fail($sformatf("test timing: frame %0d has already been sent", frame));
    if (env.far_end.chunk0_error.exists(frame)) env.far_end.chunk0_error[frame] ^= error;
    else env.far_end.chunk0_error[frame] = error;
  endfunction

  // First frame of a lane's FAS block from the second frame ahead of the far end
  function longint next_lane_frame(input int lane);
    longint frame = 0;
    for (int s = 0; s < OTL_LANES; s++)
    if (env.far_end.next_word[s] / FRAME_LANE_WORDS > frame)
      frame = env.far_end.next_word[s] / FRAME_LANE_WORDS;
    frame += 2;
    while (env.far_end.frame_llm(frame) % OTL_LANES != lane) frame++;
    return frame;
  endfunction

  // RECOVERY WATCH
  function void watch_from_here();
    for (int p = 0; p < OTL_LANES; p++) begin
      base_frames[p] = model.counted_frames[p];
      was_oor[p] = model.oor[p];
      withdrawn_at[p].delete();
      accepted_at[p].delete();
      accepted_llm[p].delete();
      accepted_when[p].delete();
    end
  endfunction

  function void watch();
    for (int p = 0; p < OTL_LANES; p++) begin
      if (model.oor[p] == was_oor[p]) continue;
      was_oor[p] = model.oor[p];
      if (model.oor[p]) withdrawn_at[p].push_back(model.counted_frames[p] - base_frames[p]);
      else begin
        accepted_at[p].push_back(model.counted_frames[p] - base_frames[p]);
        accepted_llm[p].push_back(model.anchor_llm[p]);
        accepted_when[p].push_back(env.cycle);
      end
    end
  endfunction

  task start_watch();
    watch_from_here();
    if (watching) return;
    watching = 1;
    fork
      forever begin
        env.wait_cycles(1);
        watch();
      end
    join_none
  endtask

  function string list_text(input int values[$]);
    string text = "";
    foreach (values[i]) text = {text, i > 0 ? ", " : "", $sformatf("%0d", values[i])};
    return {"(", text, ")"};
  endfunction

  function string recovery_text(input int p);
    return $sformatf("position %0d: OOR at counted lane frames %s, IR at %s with LLM %s", p,
                     list_text(withdrawn_at[p]), list_text(accepted_at[p]),
                     list_text(accepted_llm[p]));
  endfunction

  // CHECKS
  // The design must align within the bound counted from the cycle from which
  // every lane carries clean lane frames, and the model must agree.
  task wait_realigned(input longint clean_from);
    longint limit = clean_from + REALIGN_CYCLES;
    while (!vif.block_status.aligned) begin
      if (env.cycle > limit)
        env.fail($sformatf(
                 "not aligned %0d cycles after every lane carries clean lane frames (cycle %0d)",
                 REALIGN_CYCLES,
                 clean_from
                 ));
      env.wait_cycles(1);
    end
    $display("cycle %0d: aligned %0d cycles after clean lane frames from cycle %0d, bound %0d",
             env.cycle, env.cycle - clean_from, clean_from, REALIGN_CYCLES);
    wait_model_aligned(1);
  endtask

  // The stream is exact word for word for a number of frames, with no loss
  task check_stream(input int frames);
    longint losses = env.rx_sb.alignment_losses;
    wait_words(longint'(frames) * FRAME_WORDS, frames + 8);
    if (env.rx_sb.alignment_losses != losses)
      env.fail($sformatf("alignment lost %0d times", env.rx_sb.alignment_losses - losses));
  endtask

  function void check_numbers_of_map();
    for (int p = 0; p < OTL_LANES; p++)
    expect_model(!model.oof[p] && !model.oor[p] && model.accepted[p] == env.far_end.source[p],
                 $sformatf("position %0d accepted lane %0d, the far end sends lane %0d", p,
                           model.accepted[p], env.far_end.source[p]));
  endfunction

  // Latched errors since the last latch, against the expected count on one
  // position and zero everywhere else
  function void expect_latched(input int position, input int kind, input int count);
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
      int expected = (p == position && k == kind) ? count : 0;
      expect_model(model.latches[$].count[p][k] == expected, $sformatf(
                   "%0d %s errors latched on position %0d, expected %0d",
                   model.latches[$].count[p][k], lane_error_name(k), p, expected));
    end
  endfunction

  // CASE: WORDS LOST
  // One physical lane loses whole lane frames of words while the far end runs
  // on, so its five positions stay in frame with their numbers and a flywheel
  // off by 20 per lane frame lost.
  task lost_lane_frames(input int lane_frames);
    int     phy = $urandom_range(PHY_LANES - 1);
    int     stops;
    longint restore;
    longint sent;
    longint limit;
    start_lanes();
    wait_model_aligned(8);
    wait_rx_words();
    check_stream(2);
    strobe_and_check();

    stops = model.stopped_periods[phy];
    $display("cycle %0d: physical lane %0d drops %0d words", env.cycle, phy,
             lane_frames * LANE_FRAME_WORDS);
    env.far_end.drop(phy, longint'(lane_frames) * LANE_FRAME_WORDS);
    limit = env.cycle + longint'(lane_frames + 1) * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (env.far_end.drop_end[phy] == NEVER) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("the lane has not lost its words");
    end
    restore = env.far_end.drop_end[phy] + 1;

    // The idle run may still end in a stopped period after the restore, up to the first word
    sent = env.far_end.words_sent[phy];
    while (env.far_end.words_sent[phy] == sent) env.wait_cycles(1);
    stops = model.stopped_periods[phy] - stops;
    start_watch();
    $display("cycle %0d: physical lane %0d may deliver again, %0d stopped periods", restore, phy,
             stops);
    for (int q = 0; q < PHY_POSITIONS; q++)
      expect_model(!model.oof[PHY_POSITIONS*phy+q] && !model.oor[PHY_POSITIONS*phy+q],
                   "the positions of the lane are IF and IR when it delivers again");
    expect_model(!model.block_aligned(), "alignment lost while the lane drops its words");
    if (vif.block_status.aligned) env.fail("the block is aligned with a lane missing its words");

    wait_realigned(restore);
    check_numbers_of_map();

    // A stopped period while IR counts toward OOR as one lane frame
    for (int p = 0; p < OTL_LANES; p++) begin
      int withdraw = int'(BAD_LANE_FRAMES) - stops;
      if (p / PHY_POSITIONS != phy) begin
        expect_model(withdrawn_at[p].size() == 0 && accepted_at[p].size() == 0,
                     $sformatf("position %0d of another physical lane keeps its number", p));
        continue;
      end
      $display("%s", recovery_text(p));
      expect_model(withdrawn_at[p].size() == 1 && withdrawn_at[p][0] == withdraw,
                   $sformatf("position %0d OOR at counted lane frame %0d after the restore", p,
                             withdraw));
      expect_model(accepted_at[p].size() == 1 && accepted_at[p][0] == withdraw + 1,
                   $sformatf("position %0d IR at the lane frame after", p));
    end

    check_stream(CHECK_FRAMES);
    strobe_and_check();
    check_status_registers();
  endtask

  // CASE: WRONG NUMBER ACCEPTED FROM RESET
  // Lane 17 sends its candidate and confirming lane frames with the LLM off
  // by the same multiple of 20, so it accepts its own number with a flywheel
  // off by that much.
  task wrong_accept();
    int     lane = WRONG_ACCEPT_LANE;
    int     position;
    int     offset = OTL_LANES * $urandom_range(LLM_COUNT / OTL_LANES - 1, 1);
    longint first_word;
    longint candidate_frame;
    int     wrong_llm;
    longint clean_from;
    longint limit;

    env.far_end.random_map();
    for (int l = 0; l < OTL_LANES; l++)
      env.far_end.set_skew(l, $urandom_range(LANE_WORD_BITS * SKEW_WORDS));
    position = env.far_end.position_of(lane);
    $display("map%s, lane %0d at position %0d", env.far_end.map_text(), lane, position);

    // Own restart, so that the errors are in place before the first lane frame
    env.reset(8);
    first_word = $urandom_range(4 * FRAME_LANE_WORDS);
    env.far_end.start(first_word);
    candidate_frame = (first_word + FRAME_LANE_WORDS - 1) / FRAME_LANE_WORDS;
    while (env.far_end.frame_llm(candidate_frame) % OTL_LANES != lane) candidate_frame++;
    for (int i = 0; i < 2; i++) begin
      longint frame = candidate_frame + i * LANE_FRAME_FRAMES;
      wrong_llm = (env.far_end.frame_llm(frame) + offset) % LLM_COUNT;
      set_llm(frame, wrong_llm);
    end
    $display("lane %0d: LLM %0d sent as %0d in frames %0d and %0d", lane,
             env.far_end.frame_llm(candidate_frame + LANE_FRAME_FRAMES), wrong_llm,
             candidate_frame, candidate_frame + LANE_FRAME_FRAMES);
    env.start_tx_source();
    env.wait_cycles(2);
    env.apply_ctrl();
    start_watch();

    // The confirming lane frame accepts the number with the errored LLM
    limit = env.cycle + 4 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (accepted_at[position].size() == 0) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("the lane has not accepted a number");
    end
    clean_from = accepted_when[position][0];
    expect_model(model.candidates_taken[position] == 1 && accepted_llm[position][0] == wrong_llm,
                 $sformatf("the errored lane frames were the candidate and confirming ones (%s)",
                           recovery_text(position)));

    wait_realigned(clean_from);
    check_numbers_of_map();
    $display("%s", recovery_text(position));
    for (int p = 0; p < OTL_LANES; p++) begin
      if (p != position) begin
        expect_model(withdrawn_at[p].size() == 0 && accepted_at[p].size() == 1,
                     $sformatf("position %0d accepted its number once", p));
        continue;
      end
      expect_model(withdrawn_at[p].size() == 1 && withdrawn_at[p][0] == int'(BAD_LANE_FRAMES),
                   "OOR at the fifth counted lane frame");
      expect_model(accepted_at[p].size() == 2 && accepted_at[p][1] == int'(BAD_LANE_FRAMES) + 1 &&
                   accepted_llm[p][1] ==
                   env.far_end.frame_llm(candidate_frame + (BAD_LANE_FRAMES + 2) * LANE_FRAME_FRAMES),
                   "IR again at the sixth with the lane frame's own LLM");
    end

    // Only the first counted lane frame has an LLM error, against the confirming one
    check_stream(CHECK_FRAMES);
    strobe_and_check();
    expect_model(model.latches.size() == 1, "one latch since the reset");
    expect_latched(position, LANE_ERROR_LLM, 1);
    check_status_registers();
  endtask

  // CASE: ISOLATED ERRORED LLM
  // Single errored LLMs on one lane, each followed by two clean lane frames.
  // Each costs one count toward OOR, which the next clean lane frame restarts,
  // and two LLM errors: its own and the next lane frame's against it.
  task isolated_errors();
    int     lane = $urandom_range(OTL_LANES - 1);
    int     position;
    int     oor_edges;
    longint losses;
    start_lanes();
    wait_model_aligned(8);
    wait_rx_words();
    check_stream(2);
    strobe_and_check();
    position = env.far_end.position_of(lane);
    oor_edges = alarms.slot_matched[model.slot_of(ALARM_OOR, position)];
    losses = env.rx_sb.alignment_losses;
    start_watch();

    for (int round = 0; round < 6; round++) begin
      longint frame = next_lane_frame(lane);
      int     llm = env.far_end.frame_llm(frame);
      int     value;
      longint limit = env.cycle + 4 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
      case (round)
        0, 3: value = (llm + OTL_LANES * $urandom_range(LLM_COUNT / OTL_LANES - 1, 1)) % LLM_COUNT;
        1: value = (llm + $urandom_range(OTL_LANES - 1, 1)) % LLM_COUNT;
        2: value = $urandom_range(255, LLM_COUNT);
        4: value = llm ^ (1 << $urandom_range(7));
        default: begin
          value = $urandom_range(255);
          if (value == llm) value = (value + 1) % 256;
        end
      endcase
      set_llm(frame, value);
      $display("cycle %0d: lane %0d (position %0d) sends LLM %0d as %0d in frame %0d", env.cycle,
               lane, position, llm, value, frame);
      // Word 8 of the lane frame two after it has the decision behind it
      while (env.far_end.arrivals.lane_word(
          lane, (frame + 2 * LANE_FRAME_FRAMES) * FRAME_LANE_WORDS + BLOCK_WORDS) == NEVER) begin
        env.wait_cycles(1);
        if (env.cycle > limit) env.fail("the errored lane frame and two after it were not read");
      end
      expect_model(model.mismatch_run[position] == 0 && !model.oor[position],
                   "the clean lane frame restarted the count, no OOR");
      strobe_and_check();
      expect_latched(position, LANE_ERROR_LLM, 2);
      expect_model(env.rx_sb.alignment_losses == losses, "no alignment loss");
    end

    check_stream(2);
    for (int p = 0; p < OTL_LANES; p++)
      expect_model(withdrawn_at[p].size() == 0 && accepted_at[p].size() == 0,
                   $sformatf("position %0d kept its number", p));
    if (alarms.slot_matched[model.slot_of(ALARM_OOR, position)] != oor_edges)
      env.fail($sformatf("OOR of position %0d moved", position));
    if (env.rx_sb.alignment_losses != losses)
      env.fail($sformatf("alignment lost %0d times", env.rx_sb.alignment_losses - losses));
    check_status_registers();
  endtask

  virtual task body();
    case (name)
      "alarm_flywheel_lost_one": lost_lane_frames(1);
      "alarm_flywheel_lost_two": lost_lane_frames(2);
      "alarm_flywheel_wrong_accept": wrong_accept();
      default: isolated_errors();
    endcase
  endtask
endclass

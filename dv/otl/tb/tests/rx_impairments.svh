// Data path across lane impairments
class rx_impairments extends rx_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    if (name != "rx_slip" && name != "rx_lane_hold" && name != "rx_lane_hold_short")
      min_rx_words = 0;
  endfunction

  virtual task body();
    int lane_at[OTL_LANES];
    int first = $urandom_range(OTL_LANES - 1);
    int second = (first + $urandom_range(OTL_LANES - 1, 1)) % OTL_LANES;
    env.far_end.random_map();
    bit_offsets(LANE_WORD_BITS * 8);
    $display("map%s", env.far_end.map_text());
    case (name)
      "rx_slip": begin
        restart(4);
        align();
        check_frames(3);
        slip();
      end
      "rx_lane_hold", "rx_lane_hold_short": begin
        int lane = $urandom_range(OTL_LANES - 1);
        // 18 cycles are 16 lane words, the stated gap difference
        int hold_cycles = (name == "rx_lane_hold_short") ? 18 : 30;
        for (int l = 0; l < OTL_LANES; l++) env.far_end.set_skew(l, 0);
        env.far_end.set_skew(lane, LANE_WORD_BITS * 20);
        restart(4);
        align();
        check_frames(2);
        hold_lanes(lane, 12, hold_cycles);
      end
      "rx_duplicate_lane": begin
        foreach (lane_at[s]) lane_at[s] = env.far_end.source[s];
        lane_at[second] = lane_at[first];
        env.far_end.set_map(lane_at);
        $display("positions %0d and %0d both carry lane %0d", first, second, lane_at[first]);
        never_aligned();
      end
      default: begin
        env.far_end.llm_insert = 0;
        never_accepted();
      end
    endcase
  endtask

  // One bit more on one lane: its data is wrong until it leaves frame, and
  // the block realigns on the new position
  task slip();
    int     lane = $urandom_range(OTL_LANES - 1);
    int     bits = $urandom_range(1) ? 1 : -1;
    longint losses = env.rx_sb.alignment_losses;
    longint gains = env.rx_sb.alignment_gains;
    longint limit;
    $display("lane %0d slips by %0d bit", lane, bits);
    env.far_end.skew_step(lane, bits);
    env.rx_sb.expect_corruption = 1;
    limit = env.cycle + longint'(BAD_LANE_FRAMES + 2) * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (env.rx_sb.alignment_losses == losses) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("the block stays aligned on the slipped lane");
    end
    wait_aligned(120);
    check_frames(4);
    if (env.rx_sb.alignment_losses != losses + 1 || env.rx_sb.alignment_gains != gains + 1)
      env.fail($sformatf("%0d losses and %0d gains of alignment after one slip",
                         env.rx_sb.alignment_losses - losses, env.rx_sb.alignment_gains - gains));
    $display("%0d words were corrupt before the lane left frame", env.rx_sb.words_corrupt);
  endtask

  // The lagging lane's physical lane holds its words right after the lane
  // completes a chunk, and then catches up. The word that needs the chunk must
  // still leave within the bound.
  task hold_lanes(input int lane, input int count, input int hold_cycles);
    int phy = env.far_end.position_of(lane) / PHY_POSITIONS;
    $display("lane %0d lags by 20 lane words, physical lane %0d holds for %0d cycles", lane, phy,
             hold_cycles);
    for (int i = 0; i < count; i++) begin
      longint last;
      env.wait_cycles($urandom_range(600, 200));
      do begin
        env.wait_cycles(1);
        last = env.far_end.arrivals.first_word[lane] +
            longint'(env.far_end.arrivals.arrival[lane].size()) - 1;
      end while (env.far_end.arrivals.lane_word(lane, last) != env.cycle ||
                 last % CHUNK_WORDS != CHUNK_WORDS - 1);
      if (env.verbose) $display("cycle %0d: physical lane %0d holds", env.cycle, phy);
      env.far_end.hold(phy);
      env.wait_cycles(hold_cycles);
      env.far_end.resume(phy);
    end
    check_frames(4);
    $display("%0d holds, latency up to %0d cycles", count, env.rx_sb.max_latency);
  endtask

  // The lanes lock with a duplicate number, and no word ever leaves
  task never_aligned();
    longint limit;
    restart(4);
    env.set_integration(short_periods);
    wait_lanes_in_frame(90);
    limit = env.cycle + 60 * FRAME_PERIOD_DEFAULT;
    while (1) begin
      bit accepted = 1;
      for (int s = 0; s < OTL_LANES; s++) if (vif.lane_status[s].oor) accepted = 0;
      if (accepted && vif.duplicate) break;
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no duplicate lane number with every position accepted");
    end
    check_lane_numbers();
    check_never_aligned(60);
    if (!vif.block_status.ool) env.fail("OOL is not held");
    if (!vif.duplicate) env.fail("no duplicate lane number is seen");
  endtask

  // Without the LLM no lane frame follows the one before, so no position
  // accepts a number. OOLLM gives LOL, and no word ever leaves.
  task never_accepted();
    longint limit;
    longint words;
    longint gains;
    restart(4);
    env.set_integration(short_periods);
    words = env.rx_sb.words_checked;
    gains = env.rx_sb.alignment_gains;
    wait_lanes_in_frame(90);
    limit = env.cycle + longint'(BAD_LANE_FRAMES + 3) * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (1) begin
      bit all = 1;
      for (int s = 0; s < OTL_LANES; s++) if (!vif.lane_status[s].oollm) all = 0;
      if (all) break;
      check_unaccepted();
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("a position is not OOLLM with the LLM off");
    end

    // LOL follows OOLLM by a cycle, then everything holds for 60 frames
    env.wait_cycles(2);
    fork
      check_never_aligned(60);
      repeat (60 * FRAME_PERIOD_DEFAULT) begin
        check_unaccepted();
        for (int s = 0; s < OTL_LANES; s++)
          if (vif.lane_status[s].oof || !vif.lane_status[s].oollm)
            env.fail($sformatf("position %0d: OOF %0d OOLLM %0d, expected IF and OOLLM", s,
                               vif.lane_status[s].oof, vif.lane_status[s].oollm));
        if (!vif.block_status.lol) env.fail("LOL is not held");
        env.wait_cycles(1);
      end
    join
    for (int s = 0; s < OTL_LANES; s++)
      if (!vif.lane_status[s].lor) env.fail($sformatf("position %0d has no LOR", s));
    if (env.rx_sb.words_checked != words || env.rx_sb.alignment_gains != gains)
      env.fail($sformatf("the block aligned %0d times and gave %0d words since the reset",
                         env.rx_sb.alignment_gains - gains, env.rx_sb.words_checked - words));
  endtask

  // Every position OOR, the block OOL, no duplicate and no map
  function void check_unaccepted();
    for (int s = 0; s < OTL_LANES; s++)
      if (!vif.lane_status[s].oor)
        env.fail($sformatf("position %0d accepted lane number %0d", s, vif.lane_status[s].number));
    if (!vif.block_status.ool) env.fail("OOL is not held");
    if (vif.duplicate || vif.map_valid)
      env.fail($sformatf("duplicate %0d map valid %0d with no number accepted", vif.duplicate,
                         vif.map_valid));
  endfunction
endclass

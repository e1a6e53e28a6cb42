// CLIENT_LATENCY of the framer and TX_LATENCY of the OTL block changed
// together, with TX_LATENCY = CLIENT_LATENCY + 3 + the FEC model's delay. A
// change in traffic is written early in a frame, so both writes decode between
// the same two word-0 slots, and both blocks take it at the next one.
class system_latency extends bdo_sys_test_base;
  int     interval_frames = 6;
  longint take_cycle;

  // The last lossy change and the far end's response to it
  longint lane_oof       [OTL_LANES];
  longint lane_oor       [OTL_LANES];
  longint lane_fas_frame [OTL_LANES];  // frame of the fifth lane FAS after the slip
  longint first_oof;
  longint ool;
  longint aligned;
  longint line_last;  // last line_rx word of the framer before the far end aligned again

  function new(input string name, input virtual bdo_tb_if framer_if,
               input virtual bdo_otl_tb_if otl_if, input bdo_cfg_t framer_cfg);
    super.new(name, framer_if, otl_if, framer_cfg);
    watchdog_cycles = 500_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  virtual task body();
    set_lanes(100, 1);
    if (name == "system_latency_lossless") begin
      env.client_latency = 10;
      bring_up();
      clean_change(4, 1);
      clean_change(13, 0);
      clean_change(7, 1);
    end else begin
      bring_up();
      clean_change(10, 0);
      lossy_change(4);
      clean_change(13, 0);
      lossy_change(7);
    end
  endtask

  // WRITES AND TAKES
  // Returns once the framer's next slot is past word `index` of a new frame
  task wait_framer_word(input int index);
    longint limit = env.cycle + 3 * FRAME_PERIOD_DEFAULT;
    while (env.framer_take.launched % FRAME_WORDS != 0) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no framer word-0 slot in three frame periods");
    end
    while (env.framer_take.launched % FRAME_WORDS <= index) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("no framer slot of word %0d", index));
    end
  endtask

  // The slots stop for more than the old TX_LATENCY, the larger of the two, for
  // a lossless change. Both writes start in the same cycle.
  task change_latency(input int latency, input bit stopped);
    int       framer_takes = env.framer_take.takes.size();
    int       otl_takes = env.otl_take.takes.size();
    int       old_latency = env.framer_take.in_use;
    longint   limit;
    tx_take_t framer_taken;
    tx_take_t otl_taken;
    if (stopped) begin
      env.slots_enable = 0;
      env.wait_cycles(env.otl_take.in_use + 1);
    end else wait_framer_word($urandom_range(300, 20));
    fork
      env.framer_apb.write(REG_TX_CTRL, 32'(latency));
      env.otl_apb.write(OTL_REG_TX_CTRL, 32'(bdo_sys_env::otl_latency_for(latency)));
    join
    limit = env.cycle + 2 * FRAME_PERIOD_DEFAULT;
    while (env.framer_take.takes.size() == framer_takes || env.otl_take.takes.size() == otl_takes)
    begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("latency not taken in two frame periods");
    end
    env.slots_enable = 1;
    framer_taken = env.framer_take.takes[$];
    otl_taken = env.otl_take.takes[$];
    take_cycle = otl_taken.cycle;
    $display("cycle %0d: CLIENT_LATENCY %0d to %0d written in cycle %0d, taken in cycle %0d, %0d dropped",
             env.cycle, framer_taken.from, framer_taken.to, env.framer_write_cycle,
             framer_taken.cycle, framer_taken.drops);
    $display("cycle %0d: TX_LATENCY %0d to %0d written in cycle %0d, taken in cycle %0d, %0d dropped",
             env.cycle, otl_taken.from, otl_taken.to, env.otl_write_cycle, otl_taken.cycle,
             otl_taken.drops);
    if (stopped) begin
      if (framer_taken.word_zero || otl_taken.word_zero || framer_taken.drops != 0 ||
          otl_taken.drops != 0)
        env.fail("a change with the slots stopped was not taken with no slot awaiting");
    end else begin
      if (framer_taken.cycle != otl_taken.cycle || !framer_taken.word_zero ||
          !otl_taken.word_zero)
        env.fail("both blocks must take a change written in traffic at the same word-0 slot");
      if (framer_taken.drops != otl_taken.drops)
        env.fail("the framer and the OTL transmitter dropped different slots");
      if (latency > old_latency && otl_taken.drops != 0) env.fail("an increase dropped slots");
      if (latency < old_latency && (otl_taken.drops == 0 || otl_taken.drops > old_latency -
                                    latency))
        env.fail($sformatf("%0d slots dropped, from 1 to %0d expected", otl_taken.drops,
                           old_latency - latency));
    end
  endtask

  // The event bits of the change: LATENCY_DROP is set in the cycle after the
  // first response under the new value is due, the misplaced sof when the take
  // slot's word arrives.
  task clear_change_events();
    env.framer_apb.write(REG_EVENT_STICKY, 32'h0000_0008);
    env.otl_apb.write(OTL_REG_BLOCK_STICKY, 32'h0000_0400);
  endtask

  task check_change_events(input int latency, input bit lossy);
    longint wait_until = take_cycle + longint'(bdo_sys_env::otl_latency_for(latency)) + 8;
    if (env.cycle < wait_until) env.wait_cycles(wait_until - env.cycle);
    env.expect_framer_register(FRAMER_REG_TX_STATUS, 32'hF, 32'(latency), "TX_STATUS LATENCY");
    env.expect_framer_register(REG_EVENT_STICKY, 32'hB, lossy ? 32'h8 : 32'h0,
                               "EVENT_STICKY after the latency change");
    env.expect_otl_register(OTL_REG_BLOCK_STICKY, 32'h0000_0700, lossy ? 32'h0000_0400 : 32'h0,
                            "BLOCK_STICKY transmit events after the latency change");
    if (env.sof_error_pulses != longint'(env.striping.sof_errors))
      env.fail($sformatf("%0d OTL misplaced-sof events, the lane model has %0d",
                         env.sof_error_pulses, env.striping.sof_errors));
  endtask

  // LOSSLESS CHANGES
  // Written in the middle of a clean run, whose checks hold through it
  task clean_change(input int latency, input bit stopped);
    open_clean();
    clear_change_events();
    env.wait_frames(2);
    change_latency(latency, stopped);
    check_change_events(latency, 0);
    clean_interval(interval_frames, interval_frames);
    close_clean(interval_frames);
  endtask

  // LOSSY CHANGE
  // Every logical lane loses the lane words of the dropped slots, so the far
  // end's lanes slip. Each position then misses its lane FAS in the next five
  // lane frames and goes OOF at the fifth, the block leaves alignment, and
  // each position finds the lane FAS again one lane frame later and confirms
  // it at the next.
  task lossy_change(input int latency);
    int sof_errors = env.striping.sof_errors;
    wait_settled(bring_up_frames);
    clear_change_events();
    change_latency(latency, 0);
    check_change_events(latency, 1);
    if (env.striping.sof_errors != sof_errors + 1)
      env.fail("the take slot's sof is not the one misplaced sof of the lane model");
    $display("cycle %0d: frame %0d of the lane model starts after the slip of %0d lane words",
             env.cycle, env.slip_frame, env.slip_words);
    wait_lanes_out();
    check_slip();
    wait_aligned_again();
    check_lanes_back();
    wait_settled(bring_up_frames);
    check_integrations();
    env.client_hold = 0;
    clean_run(1, interval_frames);
  endtask

  task wait_lanes_out();
    longint limit = take_cycle + 5 * LANE_FRAME_CYCLES + 3 * FRAME_PERIOD_DEFAULT;
    bit     all_out = 0;
    while (!all_out) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("not every position OOF %0d cycles after the take",
                                                limit - take_cycle));
      all_out = 1;
      for (int s = 0; s < OTL_LANES; s++)
      if (env.recorder.first_edge(lane_signal(s, LANE_OOF), 1, take_cycle) == NEVER) all_out = 0;
    end
    env.wait_cycles(2 * EDGE_DELAY_MAX);
  endtask

  // Cycles in which the lane words of a frame reached the receive ports
  function longint arrival(input int lane, input longint frame, input int word);
    longint seen = env.lanes.arrivals.lane_word(lane, frame * FRAME_LANE_WORDS + word);
    if (seen == NEVER)
      env.fail($sformatf("arrival of lane word %0d of frame %0d on lane %0d is not recorded", word,
                         frame, lane));
    return seen;
  endfunction

  // PREDICTIONS FOR THE SLIP
  // The FAS of lane l comes in the frames whose LLM is l modulo 20, that is
  // the lane model's frame numbers l modulo 20. The check of a position's lane
  // frame is made at the lane word that holds the first bit of lane frame word
  // 2 or 3. The slip moves the expected place d lane words behind the FAS, so
  // the check falls on lane words d + 2 or d + 3 of the FAS frame.
  function void check_slip();
    bdo_sys_recorder record = env.recorder;
    int              d = env.slip_words;
    first_oof = NEVER;
    for (int s = 0; s < OTL_LANES; s++) begin
      int     lane = env.lanes.source[s];
      longint first_fas = env.slip_frame + (lane - env.slip_frame % OTL_LANES + OTL_LANES) %
          OTL_LANES;
      int     errors;
      lane_fas_frame[s] = first_fas + (BAD_LANE_FRAMES - 1) * LANE_FRAME_FRAMES;
      lane_oof[s] = record.first_edge(lane_signal(s, LANE_OOF), 1, take_cycle);
      lane_oor[s] = record.first_edge(lane_signal(s, LANE_OOR), 1, take_cycle);
      expect_in($sformatf("position %0d OOF", s), lane_oof[s],
                arrival(lane, lane_fas_frame[s], d + 1),
                arrival(lane, lane_fas_frame[s], d + 3) + EDGE_DELAY_MAX);
      expect_in($sformatf("position %0d OOR", s), lane_oor[s], lane_oof[s],
                lane_oof[s] + EDGE_DELAY_MAX);
      errors = record.fas_error_count(s, take_cycle, lane_oof[s] + EDGE_DELAY_MAX);
      if (errors != BAD_LANE_FRAMES)
        env.fail($sformatf("position %0d had %0d FAS errors up to its OOF, expected %0d", s,
                           errors, BAD_LANE_FRAMES));
      if (first_oof == NEVER || lane_oof[s] < first_oof) first_oof = lane_oof[s];
    end

    // The lanes slip together, so the block stays aligned until a position
    // goes OOF. Words built from the slipped lanes differ from line_tx.
    ool = record.first_edge(OTL_OOL, 1, take_cycle);
    expect_in("OTL OOL", ool, first_oof, first_oof + EDGE_DELAY_MAX);
    expect_edges(OTL_ALIGNED, take_cycle, ool + EDGE_DELAY_MAX, 1);
    if (env.otu_slip_cycle == NEVER || env.otu_slip_cycle < take_cycle || env.otu_slip_cycle > ool)
      env.fail("otu_rx did not depart from line_tx between the take and the loss of alignment");
    $display("otu_rx departed from line_tx in cycle %0d, %0d words left unchecked until OOL",
             env.otu_slip_cycle, env.otu_skipped);
  endfunction

  // The start row is named by the first chunk of a frame written once the
  // map is valid, and every lane reaches it within the skew spread, so the
  // block aligns within two frame periods of the last position's recovery.
  task wait_aligned_again();
    longint last_oof = 0;
    longint limit;
    foreach (lane_oof[s]) if (lane_oof[s] > last_oof) last_oof = lane_oof[s];
    limit = last_oof + 2 * LANE_FRAME_CYCLES + 3 * FRAME_PERIOD_DEFAULT;
    while (!env.otl_if.block_status.aligned) begin
      env.wait_cycles(1);
      line_last = env.last_line_valid;
      if (env.cycle > limit)
        env.fail($sformatf("OTL block not aligned again %0d cycles after the last OOF",
                           limit - last_oof));
    end
    aligned = env.cycle;
    $display("cycle %0d: OTL block aligned again, %0d cycles after the take", aligned,
             aligned - take_cycle);
  endtask

  // The search after OOF starts past this lane frame's FAS, so it finds the
  // next one and confirms it a lane frame later. Its number equals the
  // candidate's, which accepts it.
  function void check_lanes_back();
    bdo_sys_recorder record = env.recorder;
    longint          last_ir = 0;
    for (int s = 0; s < OTL_LANES; s++) begin
      int     lane = env.lanes.source[s];
      longint confirm = lane_fas_frame[s] + 2 * LANE_FRAME_FRAMES;
      longint in_frame = record.first_edge(lane_signal(s, LANE_OOF), 0, lane_oof[s]);
      longint in_recovery = record.first_edge(lane_signal(s, LANE_OOR), 0, lane_oor[s]);
      expect_in($sformatf("position %0d in frame", s), in_frame, arrival(lane, confirm, 1),
                arrival(lane, confirm, 3) + EDGE_DELAY_MAX);
      expect_in($sformatf("position %0d in recovery", s), in_recovery, in_frame,
                arrival(lane, confirm, 3) + EDGE_DELAY_MAX);
      if (in_recovery > last_ir) last_ir = in_recovery;
    end
    expect_in("OTL aligned", record.first_edge(OTL_ALIGNED, 1, ool), last_ir + 1,
              last_ir + 2 * FRAME_PERIOD_DEFAULT);
  endfunction

  // INTEGRATIONS AND THE FRAMER
  // Every position stays OOF for a lane frame and the block OOL longer, both
  // far beyond the integration counts. LOL may also come earlier from OOLLM.
  // The framer's line stops with the alignment, so by five periods after its
  // last word it is OOF whatever it made of the slipped stream, and it stays
  // so until the block aligns again.
  function void check_integrations();
    bdo_sys_recorder record = env.recorder;
    longint          oollm_clear = aligned;
    longint          lol_low;
    longint          lol_high;
    longint          framer_in_frame;
    longint          framer_in_multiframe;
    for (int s = 0; s < OTL_LANES; s++) begin
      longint in_frame = record.first_edge(lane_signal(s, LANE_OOF), 0, lane_oof[s]);
      longint in_recovery = record.first_edge(lane_signal(s, LANE_OOR), 0, lane_oor[s]);
      longint clear = record.first_edge(lane_signal(s, LANE_OOLLM), 0, take_cycle);
      expect_integration($sformatf("position %0d LOF", s),
                         record.first_edge(lane_signal(s, LANE_LOF), 1, take_cycle), lane_oof[s],
                         env.lane_periods);
      expect_integration($sformatf("position %0d LOR", s),
                         record.first_edge(lane_signal(s, LANE_LOR), 1, take_cycle), lane_oor[s],
                         env.lane_periods);
      expect_integration($sformatf("position %0d LOF clear", s),
                         record.first_edge(lane_signal(s, LANE_LOF), 0, in_frame), in_frame,
                         env.lane_periods);
      expect_integration($sformatf("position %0d LOR clear", s),
                         record.first_edge(lane_signal(s, LANE_LOR), 0, in_recovery),
                         in_recovery, env.lane_periods);
      if (clear != NEVER && clear > oollm_clear) oollm_clear = clear;
    end
    expect_in("OTL LOL", record.first_edge(OTL_LOL, 1, take_cycle), first_oof,
              record.tick_after(ool + TICK_AMBIGUITY, env.lol_periods) + EDGE_DELAY_MAX);
    lol_low = record.tick_after(aligned - TICK_AMBIGUITY - 1, env.lol_periods);
    lol_high = record.tick_after(aligned + TICK_AMBIGUITY, env.lol_periods);
    if (oollm_clear > lol_low) lol_low = oollm_clear;
    if (oollm_clear > lol_high) lol_high = oollm_clear;
    expect_in("OTL LOL clear", record.first_edge(OTL_LOL, 0, aligned), lol_low,
              lol_high + EDGE_DELAY_MAX);

    if (!record.value_at(FRAMER_OOF, line_last + 5 * FRAME_PERIOD_DEFAULT + FRAMER_LATE, 1) ||
        !record.value_at(FRAMER_LOF, aligned, 0) || !record.value_at(FRAMER_LOM, aligned, 0))
      env.fail("the framer is not OOF with dLOF and dLOM declared while the far end realigns");
    framer_in_frame = record.first_edge(FRAMER_OOF, 0, aligned);
    framer_in_multiframe = record.first_edge(FRAMER_OOM, 0, aligned);
    expect_in("framer in frame", framer_in_frame, aligned, aligned + 3 * FRAME_PERIOD_DEFAULT);
    expect_in("framer in multiframe", framer_in_multiframe, framer_in_frame,
              framer_in_frame + 2 * FRAME_PERIOD_DEFAULT);
    expect_frames("framer dLOF clear", framer_in_frame, record.first_edge(FRAMER_LOF, 0, aligned),
                  env.lof_frames);
    expect_frames("framer dLOM clear", framer_in_multiframe,
                  record.first_edge(FRAMER_LOM, 0, aligned), env.lom_frames);
  endfunction
endclass

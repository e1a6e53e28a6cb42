// Skew just inside and just beyond the capacity, set from reset or stepped
// while aligned, held for many frames. Every physical lane has even gaps, so
// the skew is exactly the one applied.
class rx_skew_capacity extends rx_base;
  int hold_frames = 60;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    void'($value$plusargs("hold=%d", hold_frames));
    if (name == "rx_skew_beyond" || name == "rx_skew_step_beyond") min_rx_words = 0;
    for (int p = 0; p < PHY_LANES; p++) env.far_end.gap[p].mode = GAP_EVEN;
  endfunction

  function bit beyond();
    return name == "rx_skew_beyond" || name == "rx_skew_step_beyond";
  endfunction

  // Skew at the start, or added while aligned
  function longint capacity_bits();
    int words;
    case (name)
      "rx_skew_inside": words = START_ALWAYS_WORDS;
      "rx_skew_beyond": words = START_NEVER_WORDS;
      "rx_skew_step_inside": words = ALIGNED_SAFE_WORDS;
      default: words = OVERFLOW_WORDS;
    endcase
    // Debug only: probes the boundary, never used in the test list
    void'($value$plusargs("skew_words=%d", words));
    return LANE_WORD_BITS * words;
  endfunction

  virtual task body();
    if (name == "rx_skew_step_inside" || name == "rx_skew_step_beyond") step_body();
    else reset_body();
  endtask

  // The lagging lane has the capacity skew from the start
  task reset_body();
    int lane = $urandom_range(OTL_LANES - 1);
    logic [3:0] alarms;
    env.far_end.random_map();
    for (int l = 0; l < OTL_LANES; l++)
      env.far_end.set_skew(l, (l == lane) ? capacity_bits() : 0);
    $display("lane %0d lags by %0d bits, map%s", lane, capacity_bits(), env.far_end.map_text());
    restart(4);
    env.set_integration(short_periods);
    if (!beyond()) begin
      wait_aligned(90);
      check_frames(hold_frames);
      return;
    end
    wait_lane_numbers(90);
    wait_lol(2 * short_periods);
    clear_sticky();
    check_never_aligned(hold_frames);
    read_block_alarms(alarms);
    if (alarms != 4'b0000)
      env.fail($sformatf("block sticky bits %b while the skew is held", alarms));
    if (!vif.block_status.ool || !vif.block_status.lol) env.fail("OOL or LOL is not held");
    if (!vif.map_valid || vif.duplicate)
      env.fail("the lane map is not valid while the skew is held");
    check_lane_numbers();
  endtask

  // One physical lane pauses while aligned, so its five lanes fall behind
  task step_body();
    int     phy = $urandom_range(PHY_LANES - 1);
    longint pause_cycles;
    logic [3:0] alarms;
    longint losses;
    env.far_end.random_map();
    $display("map%s", env.far_end.map_text());
    restart(4);
    align();
    check_frames(2);

    // A paused lane falls behind by one word every 467 / 408 cycles
    pause_cycles = capacity_bits() / LANE_WORD_BITS * FRAME_PERIOD_DEFAULT / FRAME_WORDS;
    $display("cycle %0d: physical lane %0d (positions %0d to %0d) pauses for %0d cycles", env.cycle,
             phy, PHY_POSITIONS * phy, PHY_POSITIONS * phy + PHY_POSITIONS - 1, pause_cycles);
    losses = env.rx_sb.alignment_losses;
    env.far_end.pause(phy);
    env.wait_cycles(pause_cycles);
    env.far_end.resume(phy);
    if (!beyond()) begin
      check_frames(hold_frames);
      return;
    end
    env.wait_frames(2);
    if (env.rx_sb.alignment_losses != losses + 1)
      env.fail($sformatf("%0d alignment losses after the step",
                         env.rx_sb.alignment_losses - losses));
    wait_lol(2 * short_periods);
    clear_sticky();
    check_never_aligned(hold_frames);
    read_block_alarms(alarms);
    if (alarms != 4'b0000)
      env.fail($sformatf("block sticky bits %b while the skew is held", alarms));
    check_lane_numbers();
  endtask

  task wait_lol(input int max_frames);
    longint limit = env.cycle + longint'(max_frames) * FRAME_PERIOD_DEFAULT;
    while (!vif.block_status.lol) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("no LOL in %0d frames of OOL", max_frames));
    end
  endtask
endclass

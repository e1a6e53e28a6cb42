// RECEIVE TEST BASE

// Skew limits of the deskew, in lane words (two lane bytes)
localparam int unsigned SKEW_USABLE_WORDS = 64;  // 128 lane bytes, at least the 126 of 180 ns
localparam int unsigned GAP_DIFFERENCE_WORDS = 16;
localparam int unsigned START_ALWAYS_WORDS = 80;  // a skew up to this always starts the reader
localparam int unsigned START_NEVER_WORDS = 87;  // and from this never does
localparam int unsigned ALIGNED_SAFE_WORDS = 110;  // once aligned, no overflow up to this
localparam int unsigned OVERFLOW_WORDS = 132;  // a lead past 32 chunks, an overflow in any phase

// Bursts of at most this many words keep two lanes within the gap difference
localparam int unsigned GAP_BURST_MAX = GAP_DIFFERENCE_WORDS - 1;

class rx_base extends bdo_otl_test_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  // Each physical lane gets its own pattern, all at the far end's ppm
  function void mixed_gaps(input int burst_max, input int ppm);
    gap_mode_e modes[5] = '{GAP_RANDOM, GAP_CLUSTERED, GAP_BACK_TO_BACK, GAP_EVEN, GAP_DRAIN};
    for (int p = 0; p < PHY_LANES; p++) begin
      env.far_end.gap[p].mode = modes[$urandom_range(4)];
      env.far_end.gap[p].burst_max = burst_max;
      env.far_end.gap[p].ppm = ppm;
    end
  endfunction

  function string gap_text();
    string text = "";
    for (int p = 0; p < PHY_LANES; p++)
      text = {
        text, $sformatf(" %s/%0d", env.far_end.gap[p].mode.name(), env.far_end.gap[p].burst_max)
      };
    return {text, $sformatf(" at %0d ppm", env.far_end.gap[0].ppm)};
  endfunction

  // Random bit offsets, so no lane word boundary is shared with the far end
  function void bit_offsets(input int max_bits);
    for (int l = 0; l < OTL_LANES; l++) env.far_end.set_skew(l, $urandom_range(max_bits));
  endfunction

  task align(input int max_frames = 90);
    env.set_integration(short_periods);
    wait_lane_numbers(max_frames);
    wait_aligned(max_frames);
    check_lane_numbers();
  endtask

  // The stream stays aligned and exact for this many frames
  task check_frames(input int frames);
    longint losses = env.rx_sb.alignment_losses;
    wait_words(longint'(frames) * FRAME_WORDS, frames + 8);
    if (env.rx_sb.alignment_losses != losses)
      env.fail($sformatf("alignment lost %0d times", env.rx_sb.alignment_losses - losses));
  endtask

  // No alignment gain, loss or word for this many frames
  task check_never_aligned(input int frames);
    longint gains = env.rx_sb.alignment_gains;
    longint words = env.rx_sb.words_checked;
    env.wait_frames(frames);
    if (env.rx_sb.alignment_gains != gains || env.rx_sb.words_checked != words)
      env.fail($sformatf("the block aligned %0d times and gave %0d words",
                         env.rx_sb.alignment_gains - gains, env.rx_sb.words_checked - words));
  endtask

  task wait_lanes_in_frame(input int max_frames);
    longint limit = env.cycle + longint'(max_frames) * FRAME_PERIOD_DEFAULT;
    while (1) begin
      bit all = 1;
      for (int s = 0; s < OTL_LANES; s++) if (vif.lane_status[s].oof) all = 0;
      if (all) break;
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("a lane is not in frame after %0d frames", max_frames));
    end
  endtask

  // Every position has accepted the logical lane the far end puts there
  task check_lane_numbers();
    for (int s = 0; s < OTL_LANES; s++) begin
      lane_status_t status = vif.lane_status[s];
      if (status.oof || status.oor || int'(status.number) != env.far_end.source[s])
        env.fail($sformatf("position %0d: OOF %0d OOR %0d number %0d, the far end sends lane %0d",
                           s, status.oof, status.oor, status.number, env.far_end.source[s]));
    end
  endtask

  task wait_lane_numbers(input int max_frames);
    longint limit = env.cycle + longint'(max_frames) * FRAME_PERIOD_DEFAULT;
    while (!vif.map_valid) begin
      env.wait_cycles(1);
      if (env.cycle > limit) check_lane_numbers();
      if (env.cycle > limit) env.fail($sformatf("no valid lane map after %0d frames", max_frames));
    end
    check_lane_numbers();
  endtask

  // Block-level sticky bits [3:0] set since the last clear
  task read_block_alarms(output logic [3:0] bits);
    logic [31:0] value;
    env.apb.read(OTL_REG_BLOCK_STICKY, value);
    bits = value[3:0];
  endtask

  task clear_sticky();
    env.apb.write(OTL_REG_BLOCK_STICKY, 32'hFFFF_FFFF);
  endtask
endclass

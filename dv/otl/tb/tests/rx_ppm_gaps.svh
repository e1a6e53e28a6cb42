// Lanes 100 ppm fast, each physical lane with its own gap pattern, also
// across the LLM wrap
class rx_ppm_gaps extends rx_base;
  int frames = 40;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    gap_mode_e modes[4];
    super.new(name, vif, cfg);
    void'($value$plusargs("frames=%d", frames));
    min_rx_words = frames * FRAME_WORDS;
    case (name)
      "rx_ppm_random": modes = '{GAP_RANDOM, GAP_RANDOM, GAP_RANDOM, GAP_RANDOM};
      "rx_ppm_clustered": modes = '{GAP_CLUSTERED, GAP_CLUSTERED, GAP_CLUSTERED, GAP_CLUSTERED};
      "rx_ppm_back_to_back": modes = '{GAP_BACK_TO_BACK, GAP_RANDOM, GAP_BACK_TO_BACK, GAP_RANDOM};
      "rx_ppm_even": modes = '{GAP_EVEN, GAP_EVEN, GAP_EVEN, GAP_EVEN};
      "rx_ppm_drain": modes = '{GAP_DRAIN, GAP_EVEN, GAP_DRAIN, GAP_RANDOM};
      default: modes = '{GAP_RANDOM, GAP_CLUSTERED, GAP_BACK_TO_BACK, GAP_CLUSTERED};
    endcase
    for (int p = 0; p < PHY_LANES; p++) begin
      env.far_end.gap[p].mode = modes[p];
      env.far_end.gap[p].burst_max = GAP_BURST_MAX;
      env.far_end.gap[p].ppm = 100;
    end
    apply_gap_plusargs();
  endfunction

  virtual task body();
    longint first;
    env.far_end.random_map();
    bit_offsets(LANE_WORD_BITS * SKEW_USABLE_WORDS);
    // LLM 239 is then sent some 20 frames after alignment
    if (name == "rx_llm_wrap") env.far_end.llm_first = LLM_COUNT - 80;
    $display("map%s, gaps%s", env.far_end.map_text(), gap_text());
    restart(4);
    align();
    first = env.rx_sb.last_frame;
    check_frames(frames);
    if (name == "rx_llm_wrap" &&
        (env.far_end.frame_llm(first) < LLM_COUNT / 2 ||
         env.far_end.frame_llm(env.rx_sb.last_frame) > LLM_COUNT / 2))
      env.fail($sformatf("frames %0d to %0d do not cross the LLM wrap", first,
                         env.rx_sb.last_frame));
    for (int p = 0; p < PHY_LANES; p++)
      $display("physical lane %0d: %0d words", p, env.far_end.words_sent[p]);
  endtask
endclass

// Transmit lanes looped through a skew model into the receiver
class tx_loopback extends rx_base;
  int frames = 20;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    void'($value$plusargs("frames=%d", frames));
    env.loopback = 1;
    env.far_end.loopback = 1;
    env.rx_sb.source = env.tx_model;
    min_rx_words = frames * FRAME_WORDS;
    min_tx_words = frames * FRAME_WORDS;
    for (int p = 0; p < PHY_LANES; p++) env.far_end.gap[p].ppm = 200;
  endfunction

  virtual task body();
    env.far_end.random_map();
    bit_offsets(LANE_WORD_BITS * SKEW_USABLE_WORDS);
    if (name == "tx_loopback_no_restore") env.ctrl.llm_restore = 0;
    restart(4);
    start_slots();
    align(110);
    check_frames(frames);
  endtask
endclass

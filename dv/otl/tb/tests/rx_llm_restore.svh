// The sixth FAS byte leaves as OA2 with LLM restore and as the received LLM
// without it. Errored FAS, LLM and MFAS bytes in fewer than five lane frames
// in a row pass through and move no data.
class rx_llm_restore extends rx_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    min_rx_words = 60 * FRAME_WORDS;
  endfunction

  virtual task body();
    bit restore = name != "rx_llm_restore_off";
    env.far_end.random_map();
    bit_offsets(LANE_WORD_BITS * 8);
    restart(4);
    env.ctrl.llm_restore = restore;
    align();
    check_frames(4);

    // Errors on three lanes, two lane frames each
    for (int i = 0; i < 3; i++) begin
      int lane = $urandom_range(OTL_LANES - 1);
      int byte_index = (i == 0) ? $urandom_range(4) : (i == 1) ? FAS_LLM_BYTE : FAS_MFAS_BYTE;
      env.far_end.corrupt(lane, byte_index, 8'(1 << $urandom_range(7)), 2);
      $display("lane %0d: byte %0d errored in two lane frames", lane, byte_index);
    end
    check_frames(56);
  endtask
endclass

// Every logical lane in turn lags or leads the others by the usable skew, under
// a random lane map, random bit offsets and mixed gaps. Every fourth step
// spreads the skew at random instead.
class rx_skew_sweep extends rx_base;
  int steps = OTL_LANES;
  int frames = 3;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("frames=%d", frames));
    min_rx_words = steps * frames * FRAME_WORDS;
  endfunction

  virtual task body();
    int order[OTL_LANES];
    foreach (order[l]) order[l] = l;
    order.shuffle();
    for (int step = 0; step < steps; step++) begin
      int     lane = order[step%OTL_LANES];
      bit     lead = step % 2 == 1;
      longint usable = LANE_WORD_BITS * SKEW_USABLE_WORDS;
      longint skew = usable;
      env.far_end.random_map();
      bit_offsets(LANE_WORD_BITS - 1);

      // The skew to the least delayed lane stays between 126 and 128 lane bytes
      for (int l = 0; l < OTL_LANES; l++) begin
        if (l == lane && !lead) begin
          longint least = usable;
          foreach (env.far_end.skew_bits[other])
            if (other != lane && env.far_end.skew_bits[other] < least)
              least = env.far_end.skew_bits[other];
          env.far_end.set_skew(l, least + usable - $urandom_range(LANE_WORD_BITS - 1));
        end
        if (l != lane && lead)
          env.far_end.set_skew(l, env.far_end.skew_bits[lane] + usable -
                                      $urandom_range(LANE_WORD_BITS - 1));
      end
      if (step % 4 == 3) skew = $urandom_range(usable);
      if (step % 4 == 3)
        for (int l = 0; l < OTL_LANES; l++)
          if ((l == lane) != lead) env.far_end.set_skew(l, $urandom_range(skew));

      mixed_gaps(GAP_BURST_MAX, $urandom_range(100));
      $display("step %0d: lane %0d %0s by up to %0d bits, map%s, gaps%s", step, lane,
               lead ? "leads" : "lags", skew, env.far_end.map_text(), gap_text());
      restart(4);
      align();
      check_frames(frames);
    end
  endtask
endclass

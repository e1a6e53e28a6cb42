// TX_LATENCY written in traffic and taken at the word-0 slot. Every value is
// at least 8, because random slot gaps leave at most three empty cycles, so
// only a word-0 slot or a forced gap can take. In tx_latency_down the slots
// run in every cycle before word 0, so exactly old minus new slots drop. In
// tx_latency_down_stray the stand-in still answers a dropped slot whenever no
// other answer is due, a gap after the take slot leaves room for those
// answers, and each of them is unexpected. In tx_latency_after_sof a sof
// early or late by a few words comes first, and the next take must be at the
// word 0 counted from it.
class tx_latency_take extends tx_latency_base;
  int     lossy_takes;
  longint unexpected_words;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    env.tx_answer_dropped = name == "tx_latency_down_stray";
  endfunction

  virtual task body();
    begin_at(name == "tx_latency_down" || name == "tx_latency_down_gaps" ||
             name == "tx_latency_down_stray" ? 24 : 8);
    case (name)
      "tx_latency_up": begin
        word_zero_step(9);
        word_zero_step(15);
        word_zero_step(24);
      end
      "tx_latency_down", "tx_latency_down_gaps", "tx_latency_down_stray": begin
        word_zero_step(15);
        word_zero_step(9);
        word_zero_step(8);
        word_zero_step(16);
        word_zero_step(8);
      end
      "tx_latency_after_sof": begin
        misplaced_sof(5);
        word_zero_step(15);
        misplaced_sof(-3);
        word_zero_step(9);
      end
      default: begin
        word_zero_step(17);
        stopped_step(8);
        word_zero_step(20);
        exact_gap_step(11);
      end
    endcase

    expect_that(takes() == expected_takes, $sformatf(
                "%0d latency takes, expected %0d", takes(), expected_takes));
    check_tx_against_model();
    if (name == "tx_latency_down" || name == "tx_latency_down_stray")
      expect_that(lossy_takes == 4, $sformatf("%0d takes dropped slots, expected 4", lossy_takes));
    else if (name == "tx_latency_up" || name == "tx_latency_down_stopped")
      expect_that(lossy_takes == 0, $sformatf("%0d takes dropped slots", lossy_takes));
    if (name == "tx_latency_down_stray") begin
      $display("%0d answers of dropped slots sent, %0d of them unexpected", env.strays_sent,
               unexpected_words);
      expect_that(unexpected_words > 0, "an answer of a dropped slot in a cycle with no slot due");
    end
    $display("%0d takes, %0d of them dropped slots, %0d slots dropped in all", takes(),
             lossy_takes, env.tx_slots_dropped);
    min_tx_words = 4 * FRAME_WORDS;
  endtask

  task begin_at(input int latency);
    env.ctrl.tx_latency = 6'(latency);
    env.apply_ctrl();
    start_slots();
    run_frames(2);
    expected_takes = takes();
  endtask

  // Written mid-frame in traffic and taken at the next word-0 slot. A lower
  // value drops the slots launched in the old minus new latency cycles before
  // it, and the sof of the take slot's word is then a misplaced sof.
  task word_zero_step(input int latency);
    int       from = env.tx_latency_in_use;
    int       cut_slots = env.tx_model.cut_row_slots;
    int       short_frame;  // words of the frame that the take ends
    tx_take_t taken;
    clear_tx_sticky();
    if ((name == "tx_latency_down" || name == "tx_latency_down_stray") && latency < from)
      env.tx_solid_words = from - latency;
    wait_word($urandom_range(300, 20));
    env.write_tx_latency(latency);

    // A gap after the take slot leaves the cycles of the later dropped answers free
    if (env.tx_answer_dropped && from - latency > 1) begin
      while (env.tx_index != 0) env.wait_cycles(1);
      env.tx_gap_request = from - latency - 1;
    end
    wait_take(2 * FRAME_PERIOD_DEFAULT);
    taken = last_take();
    expected_takes++;
    expect_word_zero_take();
    if (latency > from) expect_that(taken.drops == 0, "no slot dropped by a higher latency");
    else if (env.tx_solid_words > 0)
      expect_that(taken.drops == from - latency, $sformatf(
                  "%0d slots dropped, the %0d slots before word 0 expected", taken.drops,
                  from - latency));
    else
      expect_that(taken.drops <= from - latency, $sformatf(
                  "%0d slots dropped, at most %0d expected", taken.drops, from - latency));
    env.tx_solid_words = 0;
    run_frames(1);

    // The frame before the take is short by the dropped words. A cut block row
    // gives the next row's eight slots all-zero lane words.
    short_frame = FRAME_WORDS - taken.drops;
    expect_that(env.tx_model.sof_errors == (taken.drops > 0), $sformatf(
                "%0d misplaced sof in the model after %0d drops", env.tx_model.sof_errors,
                taken.drops));
    expect_that(env.tx_model.cut_row_slots - cut_slots ==
                ((taken.drops > 0 && short_frame % ROW_OTU_WORDS != 0) ? ROW_OTU_WORDS : 0),
                "all-zero lane words exactly for the block row after a cut one");
    unexpected_words += env.event_predicted[1];
    check_tx_against_model();
    if (taken.drops > 0) lossy_takes++;
    $display("TX_LATENCY %0d to %0d at the word-0 slot of cycle %0d: %0d slots dropped, %0s",
             from, latency, taken.cycle, taken.drops,
             taken.drops == 0 ? "no misplaced sof" : short_frame % ROW_OTU_WORDS != 0 ?
             "misplaced sof in a block row" : "misplaced sof on a block row boundary");
  endtask

  // The stand-in skips (positive) or repeats words before its next sof, which
  // restarts the transmitter's word count
  task misplaced_sof(input int shift);
    clear_tx_sticky();
    env.tx_sof_shift = shift;
    while (env.tx_sof_shift != 0) env.wait_cycles(1);
    run_frames(2);
    expect_that(env.tx_model.sof_errors == 1, "one misplaced sof in the model");
    check_tx_against_model();
    $display("cycle %0d: sof moved by %0d words", env.cycle, shift);
  endtask

  // Written while the slots are stopped for longer than the old latency
  task stopped_step(input int latency);
    int gap = env.tx_latency_in_use + 12;
    clear_tx_sticky();
    env.tx_gap_request = gap;
    while (env.tx_gap_left <= 0) env.wait_cycles(1);
    env.write_tx_latency(latency);
    while (env.tx_gap_left >= 0) env.wait_cycles(1);
    expected_takes++;
    expect_that(env.tx_latency_in_use == latency, "the lower latency taken in the gap");
    expect_gap_take();
    expect_that(last_take().cycle > env.tx_gap_slot && last_take().cycle <= env.tx_gap_slot + gap,
                "taken inside the gap");
    run_frames(1);
    check_tx_against_model();
  endtask

  // Written early in a frame, then a gap of exactly the old latency: taken at
  // the slot after the gap, as the last old word is due in the cycle before
  task exact_gap_step(input int latency);
    int from = env.tx_latency_in_use;
    clear_tx_sticky();
    wait_word(20);
    env.write_tx_latency(latency);
    env.slot_gap_after_next(from);
    expected_takes++;
    expect_that(env.tx_latency_in_use == latency, "the lower latency taken after the gap");
    expect_gap_take();
    expect_that(last_take().cycle == env.tx_gap_slot + longint'(from) + 1, $sformatf(
                "taken in cycle %0d, the slot after a gap of %0d cycles from %0d", last_take().cycle,
                from, env.tx_gap_slot));
    run_frames(1);
    check_tx_against_model();
  endtask
endclass

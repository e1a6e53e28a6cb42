// High skew against its threshold, and the measured skew of every position
// The small-skew variant stays below the reset threshold of 63 lane words.
class alarm_high_skew extends alarm_base;
  localparam int MARGIN_WORDS = 10;
  localparam int READ_TOLERANCE = 8;  // chunk granularity and gap jitter

  int first_words;
  int second_words;
  bit small_skew;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 700_000;
    small_skew = name == "alarm_high_skew_small";
    first_words = small_skew ? 16 : 40;
    second_words = small_skew ? 36 : 72;
  endfunction

  task check_skew_registers();
    logic [31:0] value;
    wait_settled();
    for (int p = 0; p < OTL_LANES; p++) begin
      longint expected = model.skew_of(model.accepted[p]);
      read_reg(otl_position_reg(OTL_REG_LANE_SKEW, p), value);
      if (expected < 0) env.fail($sformatf("no model skew for position %0d", p));
      if (longint'(value) < expected - READ_TOLERANCE || longint'(value) > expected + READ_TOLERANCE)
        env.fail($sformatf(
                 "LANE_SKEW of position %0d (lane %0d) reads %0d, the model %0d",
                 p,
                 model.accepted[p],
                 value,
                 expected
                 ));
    end
  endtask

  // The tick after the write may still collect cycles of the old threshold,
  // so the value is read after the second
  task threshold(input int words, input bit expected);
    set_high_skew(words);
    env.wait_cycles(2 * longint'(model.frame_period) + model.late_cycles + 16);
    expect_model(model.high_skew() == expected, $sformatf(
                 "high skew %0d at threshold %0d, lead %0d", expected, words, model.lead));
    check_status_registers();
  endtask

  virtual task body();
    int lane = $urandom_range(OTL_LANES - 1);
    env.far_end.random_map();
    env.far_end.set_skew(lane, LANE_WORD_BITS * first_words);
    restart(8);
    short_integration();
    wait_model_aligned(6);
    $display("lane %0d lags by %0d lane words, lead %0d", lane, first_words, model.lead);
    check_skew_registers();
    expect_model(!model.high_skew(), "no high skew below the reset threshold");
    threshold(first_words - MARGIN_WORDS, 1);
    threshold(first_words + MARGIN_WORDS, 0);
    threshold(first_words - MARGIN_WORDS, 1);

    // A skew step past the threshold takes the lane out of frame once
    threshold(small_skew ? first_words + MARGIN_WORDS : HIGH_SKEW_RESET, 0);
    env.rx_sb.expect_corruption = 1;
    env.far_end.skew_step(lane, LANE_WORD_BITS * (second_words - first_words));
    while (model.map_valid) env.wait_cycles(1);
    wait_model_aligned(8);
    $display("lane %0d lags by %0d lane words, lead %0d", lane, second_words, model.lead);
    env.wait_cycles(longint'(model.frame_period) + model.late_cycles + 16);
    expect_model(model.high_skew(), "high skew above the reset threshold");
    check_skew_registers();
    check_status_registers();
    threshold(second_words + MARGIN_WORDS, 0);
    threshold(second_words - MARGIN_WORDS, 1);
    env.wait_frames(2 * short_periods);
  endtask
endclass

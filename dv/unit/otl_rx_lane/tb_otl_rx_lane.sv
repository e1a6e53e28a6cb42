// Unit testbench of the receive lanes: the timer and the five positions of one physical lane.

module tb_otl_rx_lane;
  import bdo_otl_pkg::*;
  import otl_rx_lane_tb_pkg::*;

  localparam real FAST_RATE = 408.0 * 1.0001 / 467.0;  // words per cycle at +100 ppm
  localparam int DEFAULT_PERIODS = 2570;
  localparam int SHORT_PERIODS = 30;
  localparam int HOLD_CYCLES = 30;
  localparam int WORD_LATENCY = 3;  // from the lane word with the last bit at lane_rx

  typedef enum int {
    GAP_NOMINAL,
    GAP_RANDOM,
    GAP_CLUSTERED,
    GAP_BACK_TO_BACK,
    GAP_HOLD,
    GAP_STOPPED
  } gap_e;

  // DUT
  logic                             clk;
  logic                             rst_n;
  lane_rx_t     [    PHY_LANES-1:0] lane_rx;
  period_t                          frame_period;
  integration_t                     lof_periods;
  integration_t                     lor_periods;
  logic                             period_tick;
  logic         [    PHY_LANES-1:0] stop_tick;
  lane_word_t   [PHY_POSITIONS-1:0] word;
  lane_status_t [PHY_POSITIONS-1:0] status;
  lane_errors_t [PHY_POSITIONS-1:0] errors;

  bdo_otl_rx_timer u_timer (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_rx     (lane_rx),
      .frame_period(frame_period),
      .period_tick (period_tick),
      .stop_tick   (stop_tick)
  );

  for (genvar position = 0; position < PHY_POSITIONS; position++) begin : g_lane
    bdo_otl_rx_lane #(
        .POSITION(position)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .lane_rx    (lane_rx[0]),
        .period_tick(period_tick),
        .stop_tick  (stop_tick[0]),
        .lof_periods(lof_periods),
        .lor_periods(lor_periods),
        .word       (word[position]),
        .status     (status[position]),
        .errors     (errors[position])
    );
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // TESTBENCH STATE
  typedef struct {
    string  name;
    bit     value;
    longint cycle;
    longint frame;  // lane frame of the position's last delivered bit
  } edge_t;

  typedef struct packed {
    bit oof;
    bit oor;
    bit oollm;
    bit oomfas;
    bit lof;
    bit lor;
  } flags_t;

  string         test_name;
  int            seed;
  gap_e          gap_mode;
  real           credit;
  int            burst_left;
  int            burst_want;
  int            hold_left;
  int            holds;
  longint        cycle;
  longint        watchdog;
  longint        reset_cycle;
  longint        idle_cycles;
  longint        last_word_cycle;
  longint        last_tick;
  longint        stop_cycles     [            $];
  edge_t         edges           [            $];

  // Cleared by tests that change the far end's LLM sequence
  bit            truth_frame;

  lane_source    source          [PHY_POSITIONS];
  lane_model     model           [PHY_POSITIONS];
  flags_t        flags_seen      [PHY_POSITIONS];
  int            error_count     [PHY_POSITIONS] [3];
  int            words_out       [PHY_POSITIONS];
  int            truth_checked   [PHY_POSITIONS];
  int            latency_max     [PHY_POSITIONS];

  // Cycle of every delivered lane word at lane_rx, by position and word index
  longint        port_cycle      [PHY_POSITIONS] [longint];

  // Expected status, applied from the model's snapshots as their cycles come
  model_status_t expected        [PHY_POSITIONS];

  // LOF and LOR integrators on the expected status
  int            oof_periods     [PHY_POSITIONS];
  int            if_periods      [PHY_POSITIONS];
  int            oor_periods     [PHY_POSITIONS];
  int            ir_periods      [PHY_POSITIONS];
  bit            lof             [PHY_POSITIONS];
  bit            lor             [PHY_POSITIONS];

  function automatic void fail(string reason);
    $display("FAIL %s at cycle %0d: %s", test_name, cycle, reason);
    $fatal(1, "TEST FAILED: %s", test_name);
  endfunction

  // GAP PATTERNS
  function automatic bit next_valid();
    case (gap_mode)
      GAP_NOMINAL: return $urandom_range(466, 0) < 408;
      GAP_RANDOM: return real'($urandom) / 4294967296.0 < FAST_RATE;
      GAP_CLUSTERED: begin
        credit += FAST_RATE;
        if (burst_left > 0) begin
          burst_left--;
          credit -= 1.0;
          return 1'b1;
        end
        if (credit >= real'(burst_want)) begin
          burst_left = burst_want - 1;
          burst_want = $urandom_range(64, 1);
          credit -= 1.0;
          return 1'b1;
        end
        return 1'b0;
      end
      GAP_BACK_TO_BACK: return 1'b1;
      GAP_HOLD: begin
        if (hold_left > 0) begin
          hold_left--;
          return 1'b0;
        end
        return real'($urandom) / 4294967296.0 < FAST_RATE;
      end
      default: return 1'b0;
    endcase
  endfunction

  // MONITOR
  // Outputs are sampled at the falling edge, before the inputs of the next
  // rising edge are driven.
  task automatic check_position(int q);
    lane_model m = model[q];
    model_errors_t want_errors = '0;
    flags_t now;

    while (m.snapshots.size() > 0 && m.snapshots[0].cycle <= cycle) begin
      expected[q] = m.snapshots.pop_front().status;
    end
    while (m.pulses.size() > 0 && m.pulses[0].cycle <= cycle) begin
      pulse_t pulse = m.pulses.pop_front();
      if (pulse.cycle < cycle)
        fail($sformatf("position %0d: pulse of cycle %0d left", q, pulse.cycle));
      want_errors |= pulse.errors;
    end

    if (status[q].oof !== expected[q].oof)
      fail($sformatf("position %0d: oof %b, model %b", q, status[q].oof, expected[q].oof));
    if (status[q].oor !== expected[q].oor)
      fail($sformatf("position %0d: oor %b, model %b", q, status[q].oor, expected[q].oor));
    if (status[q].oollm !== expected[q].oollm)
      fail($sformatf("position %0d: oollm %b, model %b", q, status[q].oollm, expected[q].oollm));
    if (status[q].oomfas !== expected[q].oomfas)
      fail($sformatf("position %0d: oomfas %b, model %b", q, status[q].oomfas, expected[q].oomfas));
    if (!expected[q].oor && status[q].number !== expected[q].number) begin
      fail($sformatf(
           "position %0d: lane number %0d, model %0d", q, status[q].number, expected[q].number));
    end
    if (status[q].lof !== lof[q])
      fail($sformatf("position %0d: lof %b, model %b", q, status[q].lof, lof[q]));
    if (status[q].lor !== lor[q])
      fail($sformatf("position %0d: lor %b, model %b", q, status[q].lor, lor[q]));
    if (errors[q] !== lane_errors_t'(want_errors)) begin
      fail($sformatf("position %0d: errors {fas,llm,mfas} %b, model %b", q, errors[q], want_errors
           ));
    end
    if (errors[q].fas) error_count[q][0]++;
    if (errors[q].llm) error_count[q][1]++;
    if (errors[q].mfas) error_count[q][2]++;

    // Aligned words
    if (m.aligned.size() > 0 && m.aligned[0].cycle < cycle) fail("aligned word left behind");
    if (m.aligned.size() > 0 && m.aligned[0].cycle == cycle) begin
      aligned_t a = m.aligned.pop_front();
      bit want_valid = !expected[q].oor;
      longint last_word = (a.first_bit + LANE_WORD_BITS - 1) / LANE_WORD_BITS;
      longint latency;
      if (word[q].valid !== want_valid)
        fail($sformatf("position %0d: word valid %b, model %b", q, word[q].valid, want_valid));
      if (!port_cycle[q].exists(last_word))
        fail($sformatf("position %0d: lane word %0d was never sent", q, last_word));
      latency = cycle - port_cycle[q][last_word];
      port_cycle[q].delete(last_word);
      if (want_valid) begin
        words_out[q]++;
        if (latency != WORD_LATENCY) begin
          fail($sformatf("position %0d: word out %0d cycles after its last lane word", q, latency));
        end
        if (latency > latency_max[q]) latency_max[q] = int'(latency);
        if (word[q].data !== a.data)
          fail($sformatf("position %0d: data %h, model %h", q, word[q].data, a.data));
        if (word[q].word !== block_word_t'(a.word) || word[q].block_row !== block_row_t'(a.row)
            || word[q].frame !== llm_t'(a.frame)) begin
          fail($sformatf(
               "position %0d: tags word %0d row %0d frame %0d, model %0d %0d %0d",
               q,
               word[q].word,
               word[q].block_row,
               word[q].frame,
               a.word,
               a.row,
               a.frame
               ));
        end
        check_truth(q, a);
      end
    end else if (word[q].valid) begin
      fail($sformatf("position %0d: word without a lane word behind it", q));
    end

    now = '{
        oof: status[q].oof,
        oor: status[q].oor,
        oollm: status[q].oollm,
        oomfas: status[q].oomfas,
        lof: status[q].lof,
        lor: status[q].lor
    };
    if (now.oof != flags_seen[q].oof) add_edge(q, "oof", now.oof);
    if (now.oor != flags_seen[q].oor) add_edge(q, "oor", now.oor);
    if (now.oollm != flags_seen[q].oollm) add_edge(q, "oollm", now.oollm);
    if (now.oomfas != flags_seen[q].oomfas) add_edge(q, "oomfas", now.oomfas);
    if (now.lof != flags_seen[q].lof) add_edge(q, "lof", now.lof);
    if (now.lor != flags_seen[q].lor) add_edge(q, "lor", now.lor);
    flags_seen[q] = now;
  endtask

  // A word that starts at a true lane word start and has no slip inside is
  // compared with the far end: data, word in block, block row and, unless the
  // test changes the LLM sequence, the frame.
  function automatic void check_truth(int q, aligned_t a);
    longint lane_bit = source[q].lane_bit_of(a.first_bit);
    longint index;
    longint lane_frame;
    int offset;
    int frame;
    if (lane_bit % 16 != 0 || source[q].lane_bit_of(a.first_bit + 15) != lane_bit + 15) return;
    index = lane_bit / 8;
    lane_frame = index / LANE_FRAME_BYTES;
    offset = int'(index % LANE_FRAME_BYTES);
    frame = (source[q].clean_llm(lane_frame) + offset / FRAME_LANE_BYTES) % LLM_COUNT;
    if (a.data !== {source[q].lane_byte(index), source[q].lane_byte(index + 1)}) begin
      fail($sformatf("position %0d: data differs from the far end at lane byte %0d", q, index));
    end
    if (a.word != (offset % BLOCK_BYTES) / 2
        || a.row != (offset % FRAME_LANE_BYTES) / BLOCK_BYTES) begin
      fail($sformatf(
           "position %0d: word %0d row %0d at lane frame byte %0d", q, a.word, a.row, offset));
    end
    if (truth_frame && a.frame != frame) begin
      fail($sformatf("position %0d: frame %0d, far end %0d", q, a.frame, frame));
    end
    truth_checked[q]++;
  endfunction

  function automatic void add_edge(int q, string name, bit value);
    edges.push_back('{$sformatf("%0d.%s", q, name), value, cycle, source[q].current_frame()});
  endfunction

  // Integrators on the expected status at a period tick, seen from the next cycle
  function automatic void integrate(int q);
    if (!expected[q].oof) begin
      if_periods[q]++;
      if (if_periods[q] >= int'(lof_periods)) begin
        oof_periods[q] = 0;
        lof[q] = 1'b0;
      end
    end else begin
      if_periods[q] = 0;
      oof_periods[q]++;
      if (oof_periods[q] >= int'(lof_periods)) lof[q] = 1'b1;
    end
    if (!expected[q].oor) begin
      ir_periods[q]++;
      if (ir_periods[q] >= int'(lor_periods)) begin
        oor_periods[q] = 0;
        lor[q] = 1'b0;
      end
    end else begin
      ir_periods[q] = 0;
      oor_periods[q]++;
      if (oor_periods[q] >= int'(lor_periods)) lor[q] = 1'b1;
    end
  endfunction

  task automatic check_outputs();
    bit want_stop;
    longint want_tick;
    if ($isunknown({period_tick, stop_tick, status, errors})) fail("unknown value on an output");
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if ($isunknown(word[q].valid)) fail("unknown word valid");
      check_position(q);
    end

    // Timer: the first tick one period after reset, then one every period
    want_tick = last_tick < 0 ? reset_cycle + longint'(frame_period) - 1 :
        last_tick + longint'(frame_period);
    if (period_tick) begin
      if (cycle != want_tick)
        fail($sformatf("period tick at cycle %0d, expected %0d", cycle, want_tick));
      last_tick = cycle;
      for (int q = 0; q < PHY_POSITIONS; q++) integrate(q);
    end else if (cycle >= want_tick) begin
      fail($sformatf("%s period tick missing at cycle %0d", last_tick < 0 ? "first" : "a", want_tick
           ));
    end
    want_stop = stop_cycles.size() > 0 && stop_cycles[0] == cycle;
    if (want_stop) void'(stop_cycles.pop_front());
    if (stop_tick[0] !== want_stop)
      fail($sformatf("stop tick %b, expected %b", stop_tick[0], want_stop));
    // Lanes 1 to 3 carry no words, so their periods all end together
    if (stop_tick[PHY_LANES-1:1] != '0 && stop_tick[PHY_LANES-1:1] != '1) begin
      fail("idle lanes tick apart");
    end
  endtask

  // DRIVER
  task automatic drive_input();
    bit valid = next_valid();
    bit chunk_end;
    lane_rx_t phy = '0;
    longint sample = cycle + 1;  // the rising edge that takes these inputs

    phy.valid = valid;
    if (valid) begin
      for (int q = 0; q < PHY_POSITIONS; q++) begin
        bit [15:0] value = source[q].next_word();
        for (int k = 0; k < LANE_WORD_BITS; k++)
        phy.data[PHY_WORD_BITS-1-PHY_POSITIONS*k-q] = value[15-k];
        port_cycle[q][source[q].delivered/LANE_WORD_BITS-1] = cycle;
        model[q].word(value, sample);
      end
      idle_cycles = 0;
      last_word_cycle = sample;

      // Hold after some of the words that end a chunk on position 0
      chunk_end = model[0].aligned[$].word % 4 == 3;
      if (gap_mode == GAP_HOLD && chunk_end && $urandom_range(3, 0) == 0) begin
        hold_left = HOLD_CYCLES;
        holds++;
      end
    end else begin
      idle_cycles++;
      if (idle_cycles == longint'(LANE_FRAME_FRAMES) * longint'(frame_period)) begin
        idle_cycles = 0;
        stop_cycles.push_back(sample);
        for (int q = 0; q < PHY_POSITIONS; q++) model[q].stop(sample);
      end
    end
    lane_rx    = '0;
    lane_rx[0] = phy;
  endtask

  // One process checks and drives every cycle while the lanes are out of reset,
  // and the tests wait on its event.
  logic active;
  event stepped;

  always @(negedge clk) begin
    cycle++;
    if (active) begin
      if (cycle > watchdog) fail("watchdog expired");
      check_outputs();
      drive_input();
    end
    ->stepped;
  end

  task automatic run(longint cycles);
    for (longint count = 0; count < cycles; count++) @(stepped);
  endtask

  // Runs until position q has delivered the first words of lane frame
  // lane_frame and a few more cycles, so that lane frame's decisions are out.
  task automatic run_to_frame(int q, longint lane_frame);
    while (source[q].current_frame() < lane_frame || source[q].lane_bit_of(
        source[q].delivered - 1
    ) % LANE_FRAME_BITS < 128) begin
      @(stepped);
    end
    run(8);
  endtask

  // RESET
  // Reset is held for three cycles. The first rising edge after it takes no
  // word, and the stopped-lane count starts with it.
  task automatic apply_reset();
    active  = 1'b0;
    rst_n   = 1'b0;
    lane_rx = '0;
    run(3);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      model[q].reset(source[q].delivered);
      expected[q] = model[q].status();
      flags_seen[q] = '{oof: 1'b1, oor: 1'b1, default: 1'b0};
      oof_periods[q] = 0;
      if_periods[q] = 0;
      oor_periods[q] = 0;
      ir_periods[q] = 0;
      lof[q] = 1'b0;
      lor[q] = 1'b0;
    end
    stop_cycles.delete();
    idle_cycles = 1;
    last_tick = -1;
    rst_n = 1'b1;
    reset_cycle = cycle + 1;
    active = 1'b1;
  endtask

  // SOURCES
  // Position q takes a lane whose frames start at bit offset `offset` of its
  // lane words, from a random point of lane frame 0.
  function automatic void new_source(int q, int number, int offset, int llm_frame = -1);
    longint start = 16 * longint'($urandom_range(LANE_FRAME_WORDS - 64, 1)) + (16 - offset) % 16;
    if (llm_frame < 0) llm_frame = $urandom_range(11, 0);
    source[q] = new(number, llm_frame, $urandom_range(255, 0), start);
    port_cycle[q].delete();
  endfunction

  function automatic void new_sources();
    int numbers[$];
    for (int n = 0; n < LANES; n++) numbers.push_back(n);
    numbers.shuffle();
    for (int q = 0; q < PHY_POSITIONS; q++) new_source(q, numbers[q], $urandom_range(15, 0));
  endfunction

  // EDGE QUERIES
  function automatic int edge_count(int q, string name, bit value);
    int count = 0;
    string key = $sformatf("%0d.%s", q, name);
    foreach (edges[i]) if (edges[i].name == key && edges[i].value == value) count++;
    return count;
  endfunction

  function automatic edge_t nth_edge(int q, string name, bit value, int n);
    int count = 0;
    string key = $sformatf("%0d.%s", q, name);
    foreach (edges[i]) begin
      if (edges[i].name == key && edges[i].value == value) begin
        if (count == n) return edges[i];
        count++;
      end
    end
    fail($sformatf("position %0d: %s edge to %0b number %0d not seen", q, name, value, n));
    return edges[0];
  endfunction

  function automatic void expect_edge_frame(int q, string name, bit value, int n,
                                            longint lane_frame);
    edge_t found = nth_edge(q, name, value, n);
    if (found.frame != lane_frame) begin
      fail($sformatf(
           "position %0d: %s edge to %0b in lane frame %0d, expected %0d",
           q,
           name,
           value,
           found.frame,
           lane_frame
           ));
    end
  endfunction

  function automatic void expect_edges(int q, string name, int rises, int falls);
    if (edge_count(q, name, 1'b1) != rises || edge_count(q, name, 1'b0) != falls) begin
      fail($sformatf(
           "position %0d: %s rises %0d times and falls %0d times, expected %0d and %0d",
           q,
           name,
           edge_count(
               q, name, 1'b1
           ),
           edge_count(
               q, name, 1'b0
           ),
           rises,
           falls
           ));
    end
  endfunction

  function automatic void expect_errors(int q, int fas, int llm, int mfas);
    if (error_count[q][0] != fas || error_count[q][1] != llm || error_count[q][2] != mfas) begin
      fail($sformatf(
           "position %0d: errors fas %0d llm %0d mfas %0d, expected %0d %0d %0d",
           q,
           error_count[q][0],
           error_count[q][1],
           error_count[q][2],
           fas,
           llm,
           mfas
           ));
    end
  endfunction

  function automatic void clear_counts();
    edges.delete();
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      error_count[q] = '{0, 0, 0};
      words_out[q] = 0;
      truth_checked[q] = 0;
      latency_max[q] = 0;
    end
    holds = 0;
  endfunction

  // Every position in frame with an accepted number, and words checked against the far end
  function automatic void expect_locked();
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (status[q].oof || status[q].oor) fail($sformatf("position %0d not locked at the end", q));
      if (status[q].number != lane_t'(source[q].number)) begin
        fail($sformatf(
             "position %0d: lane number %0d, far end %0d", q, status[q].number, source[q].number));
      end
      if (truth_checked[q] == 0)
        fail($sformatf("position %0d: no word checked against the far end", q));
    end
  endfunction

  // Lock takes the candidate lane frame and the confirming one
  task automatic acquire();
    apply_reset();
    run_to_frame(0, 2);
    for (int q = 0; q < PHY_POSITIONS; q++) run_to_frame(q, 2);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (status[q].oof || status[q].oor)
        fail($sformatf("position %0d not locked in two lane frames", q));
    end
  endtask

  // Every position has the FAS block of its current lane frame behind it
  function automatic bit past_fas_blocks();
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (source[q].lane_bit_of(source[q].delivered - 1) % LANE_FRAME_BITS < 128) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Runs until each of the given positions has withdrawn its number. The frame
  // tags are then checked against the far end again, and so are counted anew.
  task automatic run_to_withdrawal(bit [PHY_POSITIONS-1:0] positions);
    bit waiting = 1'b1;
    while (waiting) begin
      @(stepped);
      waiting = 1'b0;
      for (int q = 0; q < PHY_POSITIONS; q++) begin
        if (positions[q] && edge_count(q, "oor", 1'b1) == 0) waiting = 1'b1;
      end
    end
    truth_frame = 1'b1;
    for (int q = 0; q < PHY_POSITIONS; q++) truth_checked[q] = 0;
  endtask

  // TESTS
  task automatic test_offsets();
    for (int round = 0; round < 4; round++) begin
      int numbers[$];
      for (int n = 0; n < LANES; n++) numbers.push_back(n);
      numbers.shuffle();
      for (int q = 0; q < PHY_POSITIONS; q++) begin
        new_source(q, numbers[q], (PHY_POSITIONS * round + q) % 16);
      end
      gap_mode = GAP_RANDOM;
      clear_counts();
      acquire();
      run_to_frame(0, 4);
      for (int q = 0; q < PHY_POSITIONS; q++) begin
        expect_edges(q, "oof", 0, 1);
        expect_edges(q, "oor", 0, 1);
        expect_edge_frame(q, "oof", 1'b0, 0, 2);
        expect_edge_frame(q, "oor", 1'b0, 0, 2);
        expect_errors(q, 0, 0, 0);
        if (model[q].candidates.size() != 1)
          fail($sformatf("position %0d: %0d candidates", q, model[q].candidates.size()));
        $display("offset %0d: window bit %0d, %0d words checked against the far end",
                 (PHY_POSITIONS * round + q) % 16, model[q].candidates[0], truth_checked[q]);
      end
      expect_locked();
    end
  endtask

  task automatic test_gaps(gap_e mode);
    new_sources();
    new_source(0, source[0].number, $urandom_range(15, 0), 11);  // LLM wrap in lane frame 1
    gap_mode = mode;
    clear_counts();
    acquire();
    run_to_frame(0, 13);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      expect_edges(q, "oof", 0, 1);
      expect_edges(q, "oor", 0, 1);
      expect_errors(q, 0, 0, 0);
    end
    expect_locked();
    $display("%0d words out on position 0", words_out[0]);
  endtask

  // A fake search pattern 100 bytes before lane frame 1 is the first candidate.
  // The FAS of lane frame 1 passes while it waits, it fails 8,160 words later,
  // and lane frame 2 is the next candidate, confirmed by lane frame 3.
  task automatic test_false_fas();
    new_sources();
    source[0].start_bit = 16 * 100 + (16 - 5);
    source[0].fake_at = LANE_FRAME_BYTES - 100;
    gap_mode = GAP_RANDOM;
    clear_counts();
    apply_reset();
    run_to_frame(0, 4);
    if (model[0].candidates.size() != 2)
      fail($sformatf("%0d candidates", model[0].candidates.size()));
    expect_edges(0, "oof", 0, 1);
    expect_edge_frame(0, "oof", 1'b0, 0, 3);
    expect_edge_frame(0, "oor", 1'b0, 0, 3);
    expect_errors(0, 0, 0, 0);
    run_to_frame(0, 5);
    expect_locked();
  endtask

  // Bad check patterns in lane frames 4 on: four are counted, the fifth enters
  // OOF and withdraws the number, lane frame 9 is the candidate and 10 confirms.
  task automatic test_fas_corrupt(int frames);
    new_sources();
    for (int f = 4; f < 4 + frames; f++) source[2].fas_mask[f] = 8'h01 << $urandom_range(7, 0);
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_frame(2, 12);
    expect_errors(2, frames, 0, 0);
    if (frames < BAD_LIMIT) begin
      expect_edges(2, "oof", 0, 1);
      expect_edges(2, "oor", 0, 1);
    end else begin
      expect_edges(2, "oof", 1, 2);
      expect_edge_frame(2, "oof", 1'b1, 0, 8);
      expect_edge_frame(2, "oor", 1'b1, 0, 8);
      expect_edge_frame(2, "oof", 1'b0, 1, 10);
      expect_edge_frame(2, "oor", 1'b0, 1, 10);
    end
    for (int q = 0; q < PHY_POSITIONS; q++) if (q != 2) expect_errors(q, 0, 0, 0);
    expect_edges(2, "oollm", 0, 0);
    expect_locked();
  endtask

  // A search pattern byte error alone is not a FAS error in frame
  task automatic test_search_byte();
    new_sources();
    for (int f = 3; f < 10; f++) source[1].search_mask[f] = 8'h80;
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_frame(1, 11);
    expect_errors(1, 0, 0, 0);
    expect_edges(1, "oof", 0, 1);
    expect_locked();
  endtask

  // LLMs of another lane number, each off the sequence, in lane frames 4 to 8
  task automatic test_llm_errors();
    new_sources();
    for (int f = 4; f <= 8; f++) begin
      source[1].llm_value[f] = (source[1].clean_llm(f) + 1 + LANES * 2 * f) % LLM_COUNT;
    end
    source[1].llm_value[6] = 250;  // no lane number, and the next LLM is an error too
    gap_mode = GAP_CLUSTERED;
    clear_counts();
    acquire();
    run_to_frame(1, 12);
    // LLM errors in 4 to 9, OOLLM with the fifth, cleared by lane frame 10.
    // Five other numbers withdraw the number at 8, and 9 and 10 agree again.
    expect_errors(1, 0, 6, 0);
    expect_edges(1, "oollm", 1, 1);
    expect_edge_frame(1, "oollm", 1'b1, 0, 8);
    expect_edge_frame(1, "oollm", 1'b0, 0, 10);
    expect_edges(1, "oor", 1, 2);
    expect_edge_frame(1, "oor", 1'b1, 0, 8);
    expect_edge_frame(1, "oor", 1'b0, 1, 10);
    expect_edges(1, "oof", 0, 1);
    expect_locked();
  endtask

  // The far end moves to another lane number at lane frame 4: one LLM error,
  // OOR after five frames and the new number accepted with the next one.
  task automatic test_number_change();
    new_sources();
    source[3].llm_step_from = 4;
    // New LLMs 167 above the old ones: lane number plus 7, and off the sequence
    source[3].llm_step_base = (source[3].llm_base + 7 + 160) % LLM_COUNT;
    truth_frame = 1'b0;
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_frame(3, 11);
    expect_errors(3, 0, 1, 0);
    expect_edges(3, "oor", 1, 2);
    expect_edge_frame(3, "oor", 1'b1, 0, 8);
    expect_edge_frame(3, "oor", 1'b0, 1, 9);
    if (status[3].number != lane_t'((source[3].number + 7) % LANES)) begin
      fail($sformatf("new lane number %0d", status[3].number));
    end
    source[3].number = (source[3].number + 7) % LANES;
    expect_edges(3, "oollm", 0, 0);
    expect_locked();
  endtask

  task automatic test_mfas_errors();
    new_sources();
    for (int f = 4; f <= 8; f++)
      source[3].mfas_value[f] = (source[3].sent_mfas(f) + 1 + 3 * f) % 256;
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_frame(3, 12);
    expect_errors(3, 0, 0, 6);
    expect_edges(3, "oomfas", 1, 1);
    expect_edge_frame(3, "oomfas", 1'b1, 0, 8);
    expect_edge_frame(3, "oomfas", 1'b0, 0, 10);
    expect_edges(3, "oof", 0, 1);
    expect_edges(3, "oor", 0, 1);
    expect_locked();
  endtask

  // A pause of three lane frame periods: three errored periods and no defect,
  // and the lanes go on from where they stopped.
  task automatic test_stopped_pause();
    new_sources();
    gap_mode = GAP_NOMINAL;
    clear_counts();
    acquire();
    run_to_frame(0, 3);
    gap_mode = GAP_STOPPED;
    run(3 * LANE_FRAME_FRAMES * int'(frame_period) + 100);
    gap_mode = GAP_NOMINAL;
    run_to_frame(0, 6);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      expect_errors(q, 3, 3, 3);
      expect_edges(q, "oof", 0, 1);
      expect_edges(q, "oor", 0, 1);
      expect_edges(q, "oollm", 0, 0);
    end
    expect_locked();
  endtask

  // A stop of eight periods: OOF, OOR, OOLLM and OOMFAS with the fifth, LOF
  // and LOR after the short count, and all of them clear after the restart.
  // The short count is set after the lock, so the acquisition gives no LOF.
  task automatic test_stopped_long();
    longint stop_cycle;
    new_sources();
    gap_mode = GAP_NOMINAL;
    clear_counts();
    acquire();
    lof_periods = integration_t'(SHORT_PERIODS);
    lor_periods = integration_t'(SHORT_PERIODS);
    run_to_frame(0, 4);
    gap_mode = GAP_STOPPED;
    run(8 * LANE_FRAME_FRAMES * int'(frame_period) + 100);
    stop_cycle = last_word_cycle + 1;
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      longint fifth = nth_edge(q, "oof", 1'b1, 0).cycle;
      longint want = stop_cycle + 5 * LANE_FRAME_FRAMES * longint'(frame_period) - 1 + STOP_LATENCY;
      if (fifth != want)
        fail($sformatf("position %0d: OOF at cycle %0d, expected %0d", q, fifth, want));
      if (nth_edge(
              q, "oor", 1'b1, 0
          ).cycle != fifth || nth_edge(
              q, "oollm", 1'b1, 0
          ).cycle != fifth || nth_edge(
              q, "oomfas", 1'b1, 0
          ).cycle != fifth) begin
        fail($sformatf("position %0d: OOR, OOLLM and OOMFAS not with OOF", q));
      end
      void'(nth_edge(q, "lof", 1'b1, 0));
      void'(nth_edge(q, "lor", 1'b1, 0));
      expect_errors(q, 5, 5, 5);  // the periods after OOF are not counted
    end
    gap_mode = GAP_RANDOM;
    run_to_frame(0, source[0].current_frame() + 3 + SHORT_PERIODS / LANE_FRAME_FRAMES + 1);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      expect_edges(q, "oof", 1, 2);
      expect_edges(q, "oollm", 1, 1);
      expect_edges(q, "oomfas", 1, 1);
      expect_edges(q, "lof", 1, 1);
      expect_edges(q, "lor", 1, 1);
    end
    expect_locked();
  endtask

  // A dead lane from reset: LOF and LOR with the 2,570th period tick, then
  // traffic, and both clear 2,570 periods after the lock.
  task automatic test_lof_default();
    longint ticks;
    new_sources();
    gap_mode = GAP_STOPPED;
    clear_counts();
    watchdog = cycle + 3 * longint'(DEFAULT_PERIODS + 200) * longint'(frame_period);
    apply_reset();
    run(longint'(DEFAULT_PERIODS + 2) * longint'(frame_period));
    ticks = longint'(DEFAULT_PERIODS) * longint'(frame_period) - 1 + reset_cycle + 1;
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (nth_edge(
              q, "lof", 1'b1, 0
          ).cycle != ticks || nth_edge(
              q, "lor", 1'b1, 0
          ).cycle != ticks) begin
        fail($sformatf(
             "position %0d: LOF at %0d, LOR at %0d, expected %0d",
             q,
             nth_edge(
                 q, "lof", 1'b1, 0
             ).cycle,
             nth_edge(
                 q, "lor", 1'b1, 0
             ).cycle,
             ticks
             ));
      end
      expect_errors(q, 0, 0, 0);
    end
    gap_mode = GAP_BACK_TO_BACK;
    run(longint'(DEFAULT_PERIODS + 60) * longint'(frame_period));
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      expect_edges(q, "lof", 1, 1);
      expect_edges(q, "lor", 1, 1);
    end
    expect_locked();
  endtask

  // A one-bit slip in lane frame 4: the old position fails from lane frame 5,
  // OOF with lane frame 9, lane frame 10 is the candidate and 11 confirms.
  // With offset 7 the search pattern starts in the last bit of a lane word, so
  // an inserted bit moves the pattern of lane frame 9 into the next word, which
  // arrives before its MFAS word and must not become a candidate. With offset 0
  // the search resumes after OOF with the word that holds the LLM.
  task automatic test_slip(int slip, int offset = -1);
    new_sources();
    if (offset >= 0) new_source(4, source[4].number, offset);
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_frame(4, 4);
    source[4].slip_at = source[4].delivered + 40000;
    source[4].slip = slip;
    run_to_frame(4, 13);
    expect_edges(4, "oof", 1, 2);
    expect_edge_frame(4, "oof", 1'b1, 0, 9);
    expect_edge_frame(4, "oof", 1'b0, 1, 11);
    expect_edge_frame(4, "oor", 1'b0, 1, 11);
    expect_edge_frame(4, "oollm", 1'b1, 0, 9);
    expect_edge_frame(4, "oollm", 1'b0, 0, 12);
    expect_errors(4, 5, 5, 5);
    expect_locked();
  endtask

  // The physical lane holds while the far end sends whole lane frames at one
  // word a cycle, and those words are lost. Every position stays IF with its
  // number and a flywheel 20 x frames behind. One LLM and one MFAS error come
  // with the first lane frame after the resume, the fifth withdraws the number,
  // and the next accepts it with its own LLM.
  task automatic test_lost_frames(int frames);
    longint resume_frame[PHY_POSITIONS];
    new_sources();
    // A hold of two lane frames is longer than a stopped period of 20 x 467 cycles
    if (frames > 1) frame_period = period_t'(1000);
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_frame(0, 3);
    while (!past_fas_blocks()) @(stepped);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      resume_frame[q] = source[q].current_frame() + frames;
      source[q].slip_at = source[q].delivered;
      source[q].slip = frames * int'(LANE_FRAME_BITS);
    end
    truth_frame = 1'b0;
    gap_mode = GAP_STOPPED;
    run(longint'(frames) * LANE_FRAME_WORDS);
    gap_mode = GAP_RANDOM;
    run_to_withdrawal('1);
    for (int q = 0; q < PHY_POSITIONS; q++) run_to_frame(q, resume_frame[q] + BAD_LIMIT + 3);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      expect_edges(q, "oof", 0, 1);
      expect_edges(q, "oor", 1, 2);
      expect_edge_frame(q, "oor", 1'b1, 0, resume_frame[q] + BAD_LIMIT);
      expect_edge_frame(q, "oor", 1'b0, 1, resume_frame[q] + BAD_LIMIT + 1);
      expect_edges(q, "oollm", 0, 0);
      expect_errors(q, 0, 1, 1);
      $display("position %0d: OOR in lane frame %0d, %0d words checked after it", q,
               resume_frame[q] + BAD_LIMIT, truth_checked[q]);
    end
    expect_locked();
  endtask

  // The candidate and the confirming lane frame of position 2 carry LLMs 20 k
  // above the far end's, so the number is accepted with a flywheel 20 k ahead.
  // Lane frames 3 to 7 differ from it, 7 withdraws the number and 8 accepts it
  // with its own LLM. A lone LLM 20 j off in lane frame 10 then costs one count
  // and the LLM errors of 10 and 11, and moves no word.
  task automatic test_llm_offset_lock();
    int offset = LANES * $urandom_range(11, 1);
    new_sources();
    for (int f = 1; f <= 2; f++) begin
      source[2].llm_value[f] = (source[2].clean_llm(f) + offset) % LLM_COUNT;
    end
    source[2].llm_value[10] = (source[2].clean_llm(10) + LANES * $urandom_range(11, 1)) % LLM_COUNT;
    truth_frame = 1'b0;
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run_to_withdrawal(5'b00100);
    run_to_frame(2, 13);
    expect_edges(2, "oof", 0, 1);
    expect_edge_frame(2, "oof", 1'b0, 0, 2);
    expect_edges(2, "oor", 1, 2);
    expect_edge_frame(2, "oor", 1'b0, 0, 2);
    expect_edge_frame(2, "oor", 1'b1, 0, 7);
    expect_edge_frame(2, "oor", 1'b0, 1, 8);
    expect_edges(2, "oollm", 0, 0);
    expect_errors(2, 0, 3, 0);
    $display("LLM offset %0d: %0d words checked after the withdrawal", offset, truth_checked[2]);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (q == 2) continue;
      expect_edges(q, "oor", 0, 1);
      expect_errors(q, 0, 0, 0);
    end
    expect_locked();
  endtask

  // Position 1 carries lane number 3 with LLM 23 in the candidate lane frame 1.
  // The LLM 43 of the confirming lane frame is read as 63, two bits off and of
  // the same number. Lane frame 2 (63 after 23) and 3 (63 after 63) accept
  // nothing, and 4 (83) accepts the number with its own LLM. LLMs 20 j off in
  // lane frames 5 to 8 then count four bad lane frames from zero, so the number
  // stays.
  task automatic test_llm_confirm_error();
    int offset = LANES * $urandom_range(11, 1);
    int first_tag;
    longint first_frame;
    new_sources();
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (q != 1 && source[q].number == 3) new_source(q, source[1].number, $urandom_range(15, 0));
    end
    new_source(1, 3, $urandom_range(15, 0), 0);
    source[1].llm_value[2] = source[1].clean_llm(2) ^ 8'h14;
    for (int f = 5; f <= 8; f++) begin
      source[1].llm_value[f] = (source[1].clean_llm(f) + offset) % LLM_COUNT;
    end
    if (source[1].sent_llm(1) != 23 || source[1].sent_llm(2) != 63 || source[1].sent_llm(4) != 83)
      fail("position 1 does not carry LLMs 23, 63 and 83 in lane frames 1, 2 and 4");
    gap_mode = GAP_RANDOM;
    clear_counts();
    apply_reset();
    while (!word[1].valid) @(stepped);
    first_tag   = int'(word[1].frame);
    first_frame = source[1].current_frame();
    run_to_frame(1, 11);
    if (first_frame != 4 || first_tag != source[1].sent_llm(4)) begin
      fail($sformatf(
           "first word of position 1 in lane frame %0d with frame tag %0d", first_frame, first_tag
           ));
    end
    expect_edges(1, "oof", 0, 1);
    expect_edge_frame(1, "oof", 1'b0, 0, 2);
    expect_edges(1, "oor", 0, 1);
    expect_edge_frame(1, "oor", 1'b0, 0, 4);
    expect_edges(1, "oollm", 0, 0);
    expect_errors(1, 0, 3, 0);
    $display("LLM offset %0d in lane frames 5 to 8: %0d words checked", offset, truth_checked[1]);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (q == 1) continue;
      expect_edges(q, "oor", 0, 1);
      expect_edge_frame(q, "oor", 1'b0, 0, 2);
      expect_errors(q, 0, 0, 0);
    end
    expect_locked();
  endtask

  // Positions 0 and 1 carry lane frames at bit offset 0, so every aligned word
  // is one whole lane word. The physical lane holds for 30 cycles after some of
  // the words that end a chunk on position 0, and the next word must not wait
  // for the lane to resume.
  task automatic test_latency_hold();
    new_sources();
    new_source(0, source[0].number, 0);
    new_source(1, source[1].number, 0);
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    gap_mode = GAP_HOLD;
    run_to_frame(0, 4);
    if (holds < 100) fail($sformatf("only %0d holds", holds));
    $display("%0d holds of %0d cycles", holds, HOLD_CYCLES);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      expect_edges(q, "oof", 0, 1);
      expect_edges(q, "oor", 0, 1);
      expect_errors(q, 0, 0, 0);
      $display("position %0d at offset %0d: %0d words out, latency %0d cycles", q,
               (16 - int'(source[q].start_bit % 16)) % 16, words_out[q], latency_max[q]);
    end
    expect_locked();
  endtask

  task automatic test_reset_mid_traffic();
    new_sources();
    gap_mode = GAP_RANDOM;
    clear_counts();
    acquire();
    run($urandom_range(20000, 1));
    clear_counts();
    apply_reset();
    run_to_frame(0, source[0].current_frame() + 3);
    for (int q = 0; q < PHY_POSITIONS; q++) expect_edges(q, "oof", 0, 1);
    expect_locked();
  endtask

  task automatic test_random_mix();
    new_sources();
    truth_frame = 1'b0;
    for (int i = 0; i < 30; i++) begin
      int q = $urandom_range(PHY_POSITIONS - 1, 0);
      int f = $urandom_range(24, 3);
      case ($urandom_range(
          3, 0
      ))
        0: source[q].fas_mask[f] = 8'($urandom_range(255, 1));
        1: source[q].llm_value[f] = $urandom_range(255, 0);
        2: source[q].mfas_value[f] = $urandom_range(255, 0);
        default: source[q].search_mask[f] = 8'($urandom_range(255, 1));
      endcase
    end
    for (int f = 10; f < 16; f++) source[2].fas_mask[f] = 8'h10;
    lof_periods = 12'd50;
    lor_periods = 12'd40;
    gap_mode = GAP_RANDOM;
    clear_counts();
    apply_reset();
    run_to_frame(0, 8);
    gap_mode = GAP_CLUSTERED;
    run_to_frame(0, 14);
    gap_mode = GAP_STOPPED;
    run(6 * LANE_FRAME_FRAMES * int'(frame_period) + $urandom_range(9000, 0));
    gap_mode = GAP_BACK_TO_BACK;
    run_to_frame(0, source[0].current_frame() + 8);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      if (truth_checked[q] == 0) fail($sformatf("position %0d: no word checked", q));
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "offsets";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      model[q]  = new(q);
      source[q] = new(q, 0, 0, 0);
    end
    rst_n = 1'b0;
    lane_rx = '0;
    frame_period = period_t'(FRAME_PERIOD_DEFAULT);
    lof_periods = integration_t'(DEFAULT_PERIODS);
    lor_periods = integration_t'(DEFAULT_PERIODS);
    gap_mode = GAP_NOMINAL;
    credit = 0.0;
    burst_left = 0;
    burst_want = 1;
    hold_left = 0;
    holds = 0;
    cycle = 0;
    active = 1'b0;
    watchdog = 2_000_000;
    truth_frame = 1'b1;
    last_tick = -1;

    case (test_name)
      "offsets": test_offsets();
      "gaps_random": test_gaps(GAP_RANDOM);
      "gaps_clustered": test_gaps(GAP_CLUSTERED);
      "gaps_back_to_back": test_gaps(GAP_BACK_TO_BACK);
      "false_fas": test_false_fas();
      "fas_corrupt_4": test_fas_corrupt(4);
      "fas_corrupt_5": test_fas_corrupt(5);
      "search_byte": test_search_byte();
      "llm_errors": test_llm_errors();
      "number_change": test_number_change();
      "mfas_errors": test_mfas_errors();
      "stopped_pause": test_stopped_pause();
      "stopped_long": test_stopped_long();
      "lof_default": test_lof_default();
      "slip_delete": test_slip(1);
      "slip_insert": test_slip(-1);
      "slip_word_edge": test_slip(-1, 7);
      "slip_start_delete": test_slip(1, 0);
      "slip_start_insert": test_slip(-1, 0);
      "lost_frames_1": test_lost_frames(1);
      "lost_frames_2": test_lost_frames(2);
      "llm_offset_lock": test_llm_offset_lock();
      "llm_confirm_error": test_llm_confirm_error();
      "latency_hold": test_latency_hold();
      "reset_mid_traffic": test_reset_mid_traffic();
      "random_mix": test_random_mix();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

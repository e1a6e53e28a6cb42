// ENVIRONMENT
// Drives the transmit slots, the client responses, the lane skew model and
// the one-second strobe, and checks the chain at three points: line_tx against
// the slots, otu_rx against line_tx, and client_rx against the client payload.

// An OTL slot, with its lane_tx word once its otu_tx word is due
typedef struct {
  tx_slot_t   slot;
  bit         resolved;
  tx_expect_t expected;
} sys_lane_slot_t;

class bdo_sys_env;

  virtual bdo_tb_if     framer_if;
  virtual bdo_otl_tb_if otl_if;
  bdo_cfg_t             framer_cfg;
  bdo_apb_master        framer_apb;
  bdo_otl_apb_master    otl_apb;
  bdo_otl_far_end       lanes;  // skew model between lane_tx and lane_rx, in loopback
  bdo_otl_gap_pattern   slot_gap;
  bdo_otl_tx_model      striping;  // lane_tx expected from the words on otu_tx
  bdo_sys_payload       payload;
  bdo_sys_recorder      recorder;

  longint               cycle;
  longint               accept_from             = 64'h1 << 40;  // first cycle whose inputs count
  bit                   verbose;

  // Integration counts programmed in both blocks
  int unsigned          lof_frames              = 12;
  int unsigned          lom_frames              = 12;
  int unsigned          lane_periods            = 12;  // LOF and LOR of the lanes
  int unsigned          lol_periods             = 12;

  // Stimulus
  bit                   slots_enable;
  bit                   lanes_running;  // the skew model has taken its first lane_tx word
  int                   strobes_requested;
  longint               response_due            [$];
  word_t                response_data           [$];

  // Transmit side
  longint               tx_frame;  // frame of the latest client request
  int                   tx_index;
  longint               requests;
  tx_slot_t             framer_slots            [$];  // slots awaiting line_tx
  sys_lane_slot_t       otl_slots               [$];  // slots awaiting lane_tx
  longint               line_tx_words;
  longint               lane_tx_words;

  // Latencies. The framer and its client take CLIENT_LATENCY at the framer's
  // take point, the OTL transmitter takes TX_LATENCY at its own, and each
  // tracker drops the slots that its rule drops.
  int                   client_latency          = CLIENT_LATENCY_TB;  // programmed at bring-up
  bdo_otl_tx_take       framer_take;
  bdo_otl_tx_take       otl_take;
  longint               framer_write_cycle;  // PREADY of the last CLIENT_LATENCY write
  longint               otl_write_cycle;
  longint               framer_drops;
  longint               otl_drops;
  longint               sof_error_pulses;  // OTL misplaced sof events seen
  longint               slip_frame              = NEVER;  // first striped frame after the last lossy take
  int                   slip_words;  // lane words every logical lane lost there

  // line_tx words kept for the otu_rx check, sent_base is the index of sent_words[0]
  int                   keep_words              = 8 * FRAME_WORDS;
  word_t                sent_words              [$];
  bit                   sent_sof                [$];
  longint               sent_base;

  // otu_rx. After a lossy take the far end keeps its alignment on slipped
  // lanes, so from the first word that departs from line_tx nothing is
  // compared until it leaves alignment.
  longint               otu_next;  // line_tx index the next otu_rx word must carry
  longint               otu_words_checked;
  longint               otu_starts;
  bit                   otu_slip_expected;
  longint               otu_slip_cycle          = NEVER;  // first word that departed
  longint               otu_skipped;

  // client_rx. Held after a lossy take until the test has seen the recovery,
  // because the far-end framer may frame on the slipped stream.
  bit                   client_hold;
  longint               framer_clean_since;
  bit                   client_active;  // the frame on client_rx is checked
  longint               client_frame;
  int                   client_index;
  longint               client_words_checked;
  longint               client_frames_checked;

  // Last valid word of each physical lane and of the framer's line_rx
  longint               last_lane_valid         [PHY_LANES];
  longint               last_line_valid;

  // While set, every probe of both blocks must show a clean chain
  bit                   require_clean;
  longint               clean_cycles;  // cycles checked with require_clean set

  function new(input virtual bdo_tb_if framer_if, input virtual bdo_otl_tb_if otl_if,
               input bdo_cfg_t framer_cfg);
    this.framer_if = framer_if;
    this.otl_if = otl_if;
    this.framer_cfg = framer_cfg;
    framer_apb = new(framer_if);
    otl_apb = new(otl_if);
    lanes = new({$urandom, $urandom});
    lanes.loopback = 1;
    slot_gap = new();
    striping = new();
    framer_take = new();
    otl_take = new();
    lanes.arrivals.keep_words = 48 * FRAME_LANE_WORDS;
    payload = new({$urandom, $urandom});
    recorder = new();
  endfunction

  function void fail(input string message);
    $display("FAIL at cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endfunction

  // RESET
  // The two synchronizer cycles after release still ignore the inputs.
  task reset(input longint low_cycles);
    framer_if.rst_n = 1'b0;
    accept_from = cycle + low_cycles + 2;
    clear_for_reset();
    repeat (low_cycles) @(negedge framer_if.clk);
    framer_if.rst_n = 1'b1;
  endtask

  function void clear_for_reset();
    slots_enable = 0;
    response_due.delete();
    response_data.delete();
    framer_slots.delete();
    otl_slots.delete();
    striping.reset();
    framer_take.reset(CLIENT_LATENCY_RESET);
    framer_take.count_from_reset();
    otl_take.reset(0);
    framer_write_cycle = NEVER;
    otl_write_cycle = NEVER;
    framer_drops = 0;
    otl_drops = 0;
    sof_error_pulses = 0;
    slip_frame = NEVER;
    otu_slip_expected = 0;
    otu_slip_cycle = NEVER;
    client_hold = 0;
    sent_words.delete();
    sent_sof.delete();
    sent_base = 0;
    tx_frame = -1;
    tx_index = 0;
    otu_next = NEVER;
    framer_clean_since = NEVER;
    client_active = 0;
    require_clean = 0;
    for (int p = 0; p < PHY_LANES; p++) last_lane_valid[p] = NEVER;
    last_line_valid = NEVER;
    recorder.clear();
    lanes_running = 0;
  endfunction

  // CONFIGURATION
  // Every trail is terminated, and transmit PSI[0] carries the expected PT.
  task program_framer();
    framer_apb.write(REG_ALIGN_CTRL, {4'h0, 12'(lom_frames), 4'h0, 12'(lof_frames)});
    framer_apb.write(REG_TX_CTRL, 32'(client_latency));
    for (int t = 0; t < num_trails(framer_cfg); t++)
      framer_apb.write(REG_TRAIL_CTRL + reg_addr_t'(4 * t), {17'h0, STAT_NORMAL, 10'h0,
                                                              MODE_TERMINATE});
    framer_apb.write(REG_RAM_WINDOW + reg_addr_t'(RAM_PSI_TX), 32'(EXPECTED_PT_RESET));
  endtask

  // The response latency of the OTL transmitter covers the framer and the FEC model
  task program_otl();
    otl_apb.write(OTL_REG_LANE_CTRL, {4'h0, 12'(lane_periods), 4'h0, 12'(lane_periods)});
    otl_apb.write(OTL_REG_ALIGN_CTRL, {8'h0, 8'd63, 4'h0, 12'(lol_periods)});
    otl_apb.write(OTL_REG_TX_CTRL, 32'(otl_tx_latency()));
  endtask

  function int unsigned otl_tx_latency();
    return otl_latency_for(client_latency);
  endfunction

  static function int unsigned otl_latency_for(input int unsigned framer_latency);
    return framer_latency + FRAMER_TX_DEPTH + FEC_TX_DELAY;
  endfunction

  // MAIN LOOP
  task start();
    framer_if.client_tx_rsp = '0;
    framer_if.fec_sideband = '0;
    framer_if.gcc_rx_ready = '1;
    framer_if.gcc_tx = '0;
    framer_if.one_second = 1'b0;
    otl_if.lane_rx = '0;
    otl_if.lane_tx_slot = 1'b0;
    otl_if.one_second = 1'b0;
    framer_apb.idle();
    otl_apb.idle();
    fork
      forever begin
        @(posedge framer_if.clk);
        cycle++;
      end
      forever begin
        @(negedge framer_if.clk);
        check_outputs();
        drive_inputs();
        take_otu_tx();

        // client_tx_req follows the slot in the same cycle through both blocks
        #0.5ns;
        sample_requests();
      end
    join_none
  endtask

  // Waits whole cycles, ending at a negedge after the drivers have run
  task wait_cycles(input longint count);
    repeat (count) @(negedge framer_if.clk);
    #0;
  endtask

  task wait_frames(input int count);
    wait_cycles(longint'(count) * FRAME_PERIOD_DEFAULT);
  endtask

  // DRIVERS
  function void drive_inputs();
    bit accepted = cycle >= accept_from;
    bit slot;
    lane_rx_t [PHY_LANES-1:0] lane_words;

    // Lanes through the skew model
    if (accepted && lanes_running) begin
      lanes.drive(cycle, lane_words);
      for (int p = 0; p < PHY_LANES; p++) if (lane_words[p].valid) last_lane_valid[p] = cycle;
    end else lane_words = '0;
    otl_if.lane_rx = lane_words;

    // Gearbox slots at 408 words per 467 cycles on average
    slot = accepted && slots_enable && slot_gap.next();
    otl_if.lane_tx_slot = slot;
    if (accepted) launch_slot(slot);

    framer_if.client_tx_rsp = '0;
    if (response_due.size() > 0 && response_due[0] == cycle) begin
      void'(response_due.pop_front());
      framer_if.client_tx_rsp.valid = 1'b1;
      framer_if.client_tx_rsp.data  = response_data.pop_front();
    end

    // One strobe for both blocks
    framer_if.one_second = 1'b0;
    otl_if.one_second = 1'b0;
    if (accepted && strobes_requested > 0) begin
      strobes_requested--;
      framer_if.one_second = 1'b1;
      otl_if.one_second = 1'b1;
    end
  endfunction

  // TAKE POINTS AND SLOTS
  // The client answers the framer's request with the latency the framer
  // uses, and sends nothing for a request that a decrease drops.
  function void launch_slot(input bit slot);
    tx_slot_t launched;
    if (framer_take.take(cycle, slot, framer_take.next_is_word_zero())) begin
      tx_take_t taken = framer_take.takes[$];
      framer_drops += taken.drops;
      repeat (taken.drops) begin
        void'(framer_slots.pop_back());
        void'(response_due.pop_back());
        void'(response_data.pop_back());
      end
      if (verbose || taken.drops > 0)
        $display("cycle %0d: CLIENT_LATENCY %0d taken from %0d %s, %0d requests dropped", cycle,
                 taken.to, taken.from, taken.word_zero ? "at word 0" : "with no response due",
                 taken.drops);
    end
    if (otl_take.take(cycle, slot, otl_take.next_is_word_zero())) begin
      tx_take_t taken = otl_take.takes[$];
      otl_drops += taken.drops;
      repeat (taken.drops) void'(otl_slots.pop_back());
      if (taken.drops > 0) begin
        otu_slip_expected = 1;
        otu_slip_cycle = NEVER;
        client_hold = 1;
      end
      if (verbose || taken.drops > 0)
        $display("cycle %0d: TX_LATENCY %0d taken from %0d %s, %0d slots dropped", cycle, taken.to,
                 taken.from, taken.word_zero ? "at a word-0 slot" : "with no slot awaiting",
                 taken.drops);
    end
    if (!slot) begin
      void'(framer_take.due(cycle, launched));
      return;
    end

    launched = framer_take.launch(cycle);
    framer_slots.push_back(launched);
    tx_frame = launched.ordinal / FRAME_WORDS;
    tx_index = int'(launched.ordinal % FRAME_WORDS);
    response_due.push_back(launched.due);
    response_data.push_back(payload.word(tx_frame, tx_index));
    void'(framer_take.due(cycle, launched));
    otl_slots.push_back('{slot: otl_take.launch(cycle), resolved: 0, expected: '{default: 0}});
  endfunction

  // Each request carries the markers of the framer's word count from reset
  function void sample_requests();
    client_tx_req_t request = framer_if.client_tx_req;
    if (cycle < accept_from) return;
    if (otl_if.otu_tx_slot !== otl_if.lane_tx_slot)
      fail("otu_tx_slot differs from lane_tx_slot in the same cycle");
    if (request.valid !== otl_if.otu_tx_slot)
      fail("client_tx_req.valid differs from the framer's line_tx_slot in the same cycle");
    if (!request.valid) return;
    if (request.sof != (tx_index == 0) || int'(request.row) * ROW_WORDS + int'(request.word) !=
        tx_index || request.mfas != mfas_t'(tx_frame))
      fail($sformatf(
           "client request sof %0d row %0d word %0d MFAS %0d, expected word %0d of frame %0d",
           request.sof,
           request.row,
           request.word,
           request.mfas,
           tx_index,
           tx_frame
           ));
    requests++;
  endfunction

  // The OTL transmitter's view of otu_tx in this cycle, after the slot
  function void take_otu_tx();
    otu_word_t      word = otl_if.otu_tx;
    tx_slot_t       slot;
    sys_lane_slot_t entry;
    int             sof_errors;
    if (cycle < accept_from) return;
    if (otl_if.tx_events.missing || otl_if.tx_events.unexpected)
      fail($sformatf("OTL transmit event %b (missing, unexpected, sof)", otl_if.tx_events));
    if (otl_if.tx_events.sof_error) sof_error_pulses++;
    if (!otl_take.due(cycle, slot)) begin
      if (word.valid) fail("otu_tx word in a cycle in which no OTL slot awaits one");
      return;
    end
    if (!word.valid) fail($sformatf("no otu_tx word for the OTL slot of cycle %0d", slot.cycle));
    sof_errors = striping.sof_errors;
    entry.expected = striping.take(1, word.data, word.sof);
    if (word.sof && !otl_take.sof_taken(cycle, slot.ordinal))
      fail("a sof restarts the OTL word count in the cycle of a slot that decides a take");
    if (striping.sof_errors > sof_errors) begin
      slip_frame = striping.frame;
      slip_words = otl_take.takes[$].drops;
    end
    foreach (otl_slots[i])
    if (otl_slots[i].slot.ordinal == slot.ordinal) begin
      otl_slots[i].resolved = 1;
      otl_slots[i].expected = entry.expected;
      break;
    end
    if (sof_error_pulses > longint'(striping.sof_errors))
      fail($sformatf("%0d OTL misplaced-sof events, the lane model has %0d", sof_error_pulses,
                     striping.sof_errors));
  endfunction

  // Latency writes of both blocks, taken from the cycle of their PREADY
  function void watch_latency_writes();
    apb_req_t framer_request = framer_if.apb_req;
    apb_req_t otl_request = otl_if.apb_req;
    if (framer_request.psel && framer_request.penable && framer_request.pwrite &&
        framer_if.apb_rsp.pready && !framer_if.apb_rsp.pslverr && framer_request.pstrb[0] &&
        framer_request.paddr[APB_ADDR_W-1:2] == REG_TX_CTRL[APB_ADDR_W-1:2]) begin
      framer_take.written = int'(framer_request.pwdata[3:0]);
      framer_write_cycle = cycle;
    end
    if (otl_request.psel && otl_request.penable && otl_request.pwrite && otl_if.apb_rsp.pready &&
        !otl_if.apb_rsp.pslverr && otl_request.pstrb[0] &&
        otl_request.paddr[APB_ADDR_W-1:2] == OTL_REG_TX_CTRL[APB_ADDR_W-1:2]) begin
      otl_take.written = int'(otl_request.pwdata[5:0]);
      otl_write_cycle = cycle;
    end
  endfunction

  // CHECKS
  function void check_outputs();
    if (cycle < accept_from) return;
    recorder.sample(cycle, framer_if.align, otl_if.block_status, otl_if.lane_status,
                    otl_if.lane_errors, otl_if.period_tick, otl_if.stop_tick);
    watch_latency_writes();
    check_line_tx();
    check_lane_tx();
    check_otu_rx();
    if (framer_if.line_rx.valid) last_line_valid = cycle;
    if (framer_if.client_rx.valid && framer_if.client_rx.sof) recorder.client_sofs.push_back(cycle);
    check_client_rx();
    if (require_clean) check_clean();
  endfunction

  function void check_line_tx();
    line_tx_t word = framer_if.line_tx;
    tx_slot_t slot;
    if (framer_slots.size() > 0 &&
        cycle > framer_slots[0].cycle + longint'(framer_slots[0].latency + FRAMER_TX_DEPTH))
      fail($sformatf("no line_tx word L + 3 = %0d cycles after the slot of cycle %0d",
                     framer_slots[0].latency + FRAMER_TX_DEPTH, framer_slots[0].cycle));
    if (!word.valid) return;
    if (framer_slots.size() == 0) fail("line_tx valid with no slot behind it");
    slot = framer_slots.pop_front();
    if (cycle - slot.cycle != longint'(slot.latency + FRAMER_TX_DEPTH))
      fail($sformatf("line_tx %0d cycles after the slot of cycle %0d, expected L + 3 = %0d",
                     cycle - slot.cycle, slot.cycle, slot.latency + FRAMER_TX_DEPTH));
    if (word.sof != (slot.ordinal % FRAME_WORDS == 0))
      fail($sformatf("line_tx word %0d of frame %0d has sof %0d", slot.ordinal % FRAME_WORDS,
                     slot.ordinal / FRAME_WORDS, word.sof));
    line_tx_words++;
    sent_words.push_back(word.data);
    sent_sof.push_back(word.sof);
    if (sent_words.size() > keep_words) begin
      void'(sent_words.pop_front());
      void'(sent_sof.pop_front());
      sent_base++;
    end
  endfunction

  function void check_lane_tx();
    longint         latency;
    sys_lane_slot_t entry;
    if (otl_slots.size() > 0 &&
        cycle > otl_slots[0].slot.cycle + longint'(otl_slots[0].slot.latency + OTL_TX_DEPTH))
      fail($sformatf("no lane_tx word TX_LATENCY + %0d = %0d cycles after the slot of cycle %0d",
                     OTL_TX_DEPTH, otl_slots[0].slot.latency + OTL_TX_DEPTH,
                     otl_slots[0].slot.cycle));
    if (!otl_if.lane_tx.valid) return;
    if (otl_slots.size() == 0) fail("lane_tx valid with no slot behind it");
    entry = otl_slots.pop_front();
    latency = cycle - entry.slot.cycle;
    if (latency != longint'(entry.slot.latency + OTL_TX_DEPTH))
      fail($sformatf("lane_tx %0d cycles after the slot of cycle %0d, expected TX_LATENCY + %0d = %0d",
                     latency, entry.slot.cycle, OTL_TX_DEPTH, entry.slot.latency + OTL_TX_DEPTH));
    if (!entry.resolved) fail("lane_tx valid before the otu_tx word of its slot");
    if (otl_if.lane_tx.data !== entry.expected.data)
      fail($sformatf({"lane_tx word %0d differs from the striping of otu_tx\n",
                      "  seen     %h\n  expected %h"}, lane_tx_words, otl_if.lane_tx.data,
                     entry.expected.data));
    lane_tx_words++;

    // The skew model starts with the first word, so that its fill bits delay
    // each lane against the others rather than run out before any data
    if (!lanes_running) begin
      lanes.start(0);
      lanes_running = 1;
    end
    lanes.loop_push(otl_if.lane_tx.data, entry.expected.tag);
  endfunction

  // Each alignment starts at a frame that line_tx sent, and from there every
  // word follows in order
  function void check_otu_rx();
    otu_word_t word = otl_if.otu_rx;
    if (!otl_if.block_status.aligned) begin
      otu_next = NEVER;
      otu_slip_expected = 0;
    end
    if (!word.valid) return;
    if (!otl_if.block_status.aligned) fail("otu_rx word while the OTL block is not aligned");
    if (otu_slip_cycle != NEVER && otu_slip_expected) begin
      otu_skipped++;
      return;
    end
    if (otu_next == NEVER) begin
      if (!word.sof) fail("first otu_rx word after alignment has no sof");
      foreach (sent_words[i])
      if (sent_sof[i] && sent_words[i] == word.data) otu_next = sent_base + longint'(i);
      if (otu_next == NEVER) fail("first otu_rx word after alignment is no frame start of line_tx");
      otu_starts++;
      if (verbose)
        $display("cycle %0d: otu_rx starts at line_tx word %0d (frame %0d)", cycle, otu_next,
                 otu_next / FRAME_WORDS);
    end
    if (otu_next < sent_base || otu_next >= sent_base + longint'(sent_words.size()))
      fail($sformatf("otu_rx word for line_tx word %0d, which is not kept", otu_next));
    if (otu_slip_expected &&
        (word.data !== sent_words[otu_next-sent_base] || word.sof !== sent_sof[otu_next-sent_base]))
    begin
      otu_slip_cycle = cycle;
      otu_skipped++;
      $display("cycle %0d: otu_rx departs from line_tx at word %0d of frame %0d", cycle,
               otu_next % FRAME_WORDS, otu_next / FRAME_WORDS);
      return;
    end
    if (word.data !== sent_words[otu_next-sent_base] || word.sof !== sent_sof[otu_next-sent_base])
      fail($sformatf(
           {"otu_rx differs from line_tx word %0d (word %0d of its frame)\n",
            "  seen     %0d %h\n  expected %0d %h"},
           otu_next,
           otu_next % FRAME_WORDS,
           word.sof,
           word.data,
           sent_sof[otu_next-sent_base],
           sent_words[otu_next-sent_base]
           ));
    otu_next++;
    otu_words_checked++;
  endfunction

  // Frames that start on client_rx while the framer has been clean for the
  // edge guard are checked whole, against the payload of the transmit frame
  // that their MFAS names. Frames checked one after another must be
  // consecutive and complete.
  function void check_client_rx();
    client_rx_t word = framer_if.client_rx;
    bit clean = framer_if.align == '0 && !framer_if.status.action.ais && !word.signal_fail &&
        !client_hold;
    if (!clean) begin
      framer_clean_since = NEVER;
      client_active = 0;
    end else if (framer_clean_since == NEVER) framer_clean_since = cycle;
    if (!word.valid) return;
    if (word.sof) begin
      bit    was_active = client_active;
      mfas_t mfas = word.data[WORD_BITS-1-8*(COL_MFAS-1)-:8];
      longint frame = tx_frame - longint'(mfas_t'(mfas_t'(tx_frame) - mfas));
      client_active = framer_clean_since != NEVER &&
                      cycle - framer_clean_since >= CLIENT_GUARD_CYCLES;
      if (client_active && was_active) begin
        if (client_index != FRAME_WORDS - 1)
          fail($sformatf("client frame %0d ended after %0d words", client_frame, client_index + 1));
        if (frame != client_frame + 1)
          fail($sformatf("client frame %0d follows frame %0d", frame, client_frame));
      end
      client_frame = frame;
      client_index = 0;
    end else if (client_active) begin
      client_index++;
      if (client_index >= FRAME_WORDS) fail($sformatf("client frame %0d runs past word 407",
                                                       client_frame));
    end
    if (!client_active) return;
    if (int'(word.row) * ROW_WORDS + int'(word.word) != client_index)
      fail($sformatf("client_rx markers row %0d word %0d, expected word %0d of the frame", word.row,
                     word.word, client_index));
    check_client_data(word.data);
    client_words_checked++;
    if (client_index == 0) client_frames_checked++;
  endfunction

  function void check_client_data(input word_t data);
    word_t sent = payload.word(client_frame, client_index);
    int    row = client_index / ROW_WORDS;
    int    first_column = WORD_BYTES * (client_index % ROW_WORDS) + 1;
    for (int b = 0; b < WORD_BYTES; b++) begin
      logic [7:0] expected;
      logic [7:0] seen = data[WORD_BITS-1-8*b-:8];
      if (!bdo_sys_payload::expected_byte(client_frame, row, first_column + b,
                                           sent[WORD_BITS-1-8*b-:8], expected))
        continue;
      if (seen !== expected)
        fail($sformatf("client_rx frame %0d row %0d column %0d is %02h, expected %02h",
                       client_frame, row + 1, first_column + b, seen, expected));
    end
  endfunction

  // Clean chain: no alarm, defect, action or error pulse in either block
  function string clean_problem();
    bdo_status_t       status = framer_if.status;
    otl_block_status_t aligned_only = '{aligned: 1'b1, default: 1'b0};
    if (framer_if.align != '0) return $sformatf("framer alignment %b", framer_if.align);
    for (int t = 0; t < num_trails(framer_cfg); t++)
    if (status.raw[t] != '0) return $sformatf("framer trail %0d raw defects %b", t, status.raw[t]);
    if (status.action.ais || status.action.signal_fail || framer_if.client_rx.signal_fail)
      return "framer consequent action";
    if (otl_if.block_status != aligned_only)
      return $sformatf("OTL block status %b", otl_if.block_status);
    for (int s = 0; s < OTL_LANES; s++) begin
      lane_status_t lane = otl_if.lane_status[s];
      if (lane.oof || lane.lof || lane.oor || lane.lor || lane.oollm || lane.oomfas)
        return $sformatf("OTL position %0d alarm", s);
      if (lane.number != lane_t'(lanes.source[s]))
        return $sformatf("OTL position %0d carries lane %0d, the skew model sends lane %0d", s,
                         lane.number, lanes.source[s]);
      if (otl_if.lane_errors[s] != '0)
        return $sformatf("OTL position %0d error pulse %b", s, otl_if.lane_errors[s]);
    end
    return "";
  endfunction

  function void check_clean();
    string problem = clean_problem();
    clean_cycles++;
    if (problem != "") fail({problem, " in the clean chain"});
  endfunction

  function string status_text();
    string text = $sformatf({"framer oof %0d lof %0d oom %0d lom %0d ais %0d, ",
                             "OTL aligned %0d lol %0d, positions"}, framer_if.align.oof,
                            framer_if.align.lof, framer_if.align.oom, framer_if.align.lom,
                            framer_if.status.action.ais, otl_if.block_status.aligned,
                            otl_if.block_status.lol);
    for (int s = 0; s < OTL_LANES; s++) begin
      lane_status_t lane = otl_if.lane_status[s];
      text = {text, lane.oof ? " -" : lane.oor ? " ?" : $sformatf(" %0d", lane.number)};
    end
    return text;
  endfunction

  // REGISTER CHECKS
  task expect_framer_register(input reg_addr_t address, input logic [31:0] mask,
                              input logic [31:0] expected, input string name);
    logic [31:0] value;
    framer_apb.read(address, value);
    if ((value & mask) != expected)
      fail($sformatf("framer %s reads %08h, expected %08h under mask %08h", name, value, expected,
                     mask));
  endtask

  task expect_otl_register(input otl_reg_addr_t address, input logic [31:0] mask,
                           input logic [31:0] expected, input string name);
    logic [31:0] value;
    otl_apb.read(address, value);
    if ((value & mask) != expected)
      fail($sformatf("OTL %s reads %08h, expected %08h under mask %08h", name, value, expected,
                     mask));
  endtask

  // Alarm and defect sticky bits of both blocks. The transmit event bits are
  // left set, so the end of the test sees every event since reset.
  task clear_sticky();
    framer_apb.write(FRAMER_REG_ALIGN_STICKY, 32'hFFFF_FFFF);
    framer_apb.write(FRAMER_REG_ACTION_STICKY, 32'hFFFF_FFFF);
    for (int t = 0; t < num_trails(framer_cfg); t++)
      framer_apb.write(REG_DEFECT_STICKY + reg_addr_t'(4 * t), 32'h0000_00FF);
    otl_apb.write(OTL_REG_BLOCK_STICKY, 32'h0001_000F);
    for (int s = 0; s < OTL_LANES; s++)
      otl_apb.write(otl_position_reg(OTL_REG_LANE_STICKY, s), 32'h0000_003F);
  endtask

  task check_status_clean();
    logic [31:0] tcm_remove = '0;
    for (int level = 1; level <= int'(framer_cfg.tcm_levels); level++) tcm_remove[7+level] = 1'b1;
    expect_framer_register(REG_ALIGN_STATUS, '1, '0, "ALIGN_STATUS");
    expect_framer_register(REG_ACTION_STATUS, '1, tcm_remove, "ACTION_STATUS");
    expect_framer_register(FRAMER_REG_PT_STATUS, 32'h0000_01FF, 32'(EXPECTED_PT_RESET),
                           "PT_STATUS");
    for (int t = 0; t < num_trails(framer_cfg); t++)
      expect_framer_register(FRAMER_REG_DEFECT_STATUS + reg_addr_t'(4 * t), '1, '0,
                             $sformatf("DEFECT_STATUS of trail %0d", t));
    expect_otl_register(OTL_REG_BLOCK_STATUS, '1, 32'h1, "BLOCK_STATUS");
    for (int s = 0; s < OTL_LANES; s++)
      expect_otl_register(otl_position_reg(OTL_REG_LANE_STATUS, s), '1,
                          32'h0000_8080 | (32'(lanes.source[s]) << OTL_LANE_NUMBER_LSB),
                          $sformatf("LANE_STATUS of position %0d", s));
  endtask

  task check_sticky_clean();
    expect_framer_register(FRAMER_REG_ALIGN_STICKY, '1, '0, "ALIGN_STICKY");
    expect_framer_register(FRAMER_REG_ACTION_STICKY, '1, '0, "ACTION_STICKY");
    for (int t = 0; t < num_trails(framer_cfg); t++)
      expect_framer_register(REG_DEFECT_STICKY + reg_addr_t'(4 * t), '1, '0,
                             $sformatf("DEFECT_STICKY of trail %0d", t));
    expect_otl_register(OTL_REG_BLOCK_STICKY, 32'h0000_000F, '0, "BLOCK_STICKY alarms");
    for (int s = 0; s < OTL_LANES; s++)
      expect_otl_register(otl_position_reg(OTL_REG_LANE_STICKY, s), '1, '0,
                          $sformatf("LANE_STICKY of position %0d", s));
  endtask

  // Events that must never have happened since reset. The latency drop and
  // misplaced-sof bits are cleared before each latency change and checked
  // after it, so here they must hold what the models saw since.
  task check_events_since_reset();
    expect_framer_register(REG_EVENT_STICKY, 32'h3, '0, "EVENT_STICKY missing and unexpected");
    expect_framer_register(FRAMER_REG_CHAN_STICKY, 32'h1, '0, "CHAN_STICKY PLM");
    expect_otl_register(OTL_REG_BLOCK_STICKY, 32'h0000_0300, '0,
                        "BLOCK_STICKY missing and unexpected words");
    if (sof_error_pulses != longint'(striping.sof_errors))
      fail($sformatf("%0d OTL misplaced-sof events, the lane model has %0d", sof_error_pulses,
                     striping.sof_errors));
  endtask

  // ONE-SECOND LATCH
  // One strobe for both blocks. The framer latches at its next row-1 capture,
  // and the OTL counters latch in the cycle after the strobe.
  task strobe_and_wait();
    longint start = cycle;
    strobes_requested++;
    wait_cycles(2);
    while (!framer_if.counters_latched) begin
      wait_cycles(1);
      if (cycle > start + 3 * FRAME_PERIOD_DEFAULT) fail("the framer did not latch its counters");
    end
    wait_cycles(80);
  endtask

  // Latched counts of both blocks. With expect_zero clear they are only shown.
  task check_counts(input bit expect_zero, input string what);
    logic [31:0] value;
    int          nonzero = 0;
    string       text = "";
    for (int t = 0; t < num_trails(framer_cfg); t++)
    for (int far_end = 0; far_end < 2; far_end++) begin
      framer_apb.read(REG_NEAR_END_COUNT + reg_addr_t'(8 * t + 4 * far_end), value);
      if (value != 0) begin
        nonzero++;
        text = {text, $sformatf(" trail %0d %s %0d,", t, far_end != 0 ? "BEI" : "BIP", value)};
      end
    end
    for (int s = 0; s < OTL_LANES; s++)
    for (int kind = 0; kind < 3; kind++) begin
      otl_apb.read(otl_position_reg(OTL_REG_FAS_COUNT + otl_reg_addr_t'(128 * kind), s), value);
      if (value != 0) begin
        nonzero++;
        text = {text, $sformatf(" position %0d %s %0d,", s, kind == 0 ? "FAS" : kind == 1 ?
                                "LLM" : "MFAS", value)};
      end
    end
    $display("cycle %0d: latched counts %s:%s", cycle, what, nonzero == 0 ? " all zero" : text);
    if (expect_zero && nonzero != 0) fail($sformatf("latched counts %s are not zero:%s", what,
                                                    text));
  endtask

endclass

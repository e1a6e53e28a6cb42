// Counter reads in a stream across latching frames: never a half-latched set
class trail_read_in_latch extends trail_test_base;
  localparam int ROUNDS = 8;
  localparam longint CAPTURE_MARGIN = 80;  // row-1 capture to the SM slot, at most 64
  localparam longint SLOT_MARGIN = 4;

  typedef struct {
    int     trail;
    bit     far_end;
    longint start;
    longint ready;
    int     waited;
    longint value;
  } counter_read_t;

  counter_read_t reads[$];
  longint        latch_slot = -1;  // start of the SM slot of the last latching frame
  int            latch_pulses;
  int            strict_old;
  int            strict_new;
  int            held_reads;
  int            wait_max;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  task watch_latch();
    forever begin
      env.wait_cycles(1);
      if (vif.slot.start && vif.slot.latch && vif.slot.id == SLOT_SM) latch_slot = env.cycle;
      latch_pulses += vif.counters_latched;
    end
  endtask

  task read_counter(input int t, input bit far_end);
    counter_read_t item;
    logic [31:0]   data;
    bit            slave_error;
    item.trail = t;
    item.far_end = far_end;
    item.start = env.cycle;
    env.apb.transfer(1'b0, (far_end ? REG_FAR_END_COUNT : REG_NEAR_END_COUNT) + reg_addr_t'(8 * t),
                     '0, data, slave_error);
    if (slave_error) env.fail($sformatf("counter read of %s returned PSLVERR", trail_name(t)));
    item.waited = env.apb.last_wait_cycles;
    item.ready = item.start + 1 + item.waited;
    item.value = longint'(data);
    reads.push_back(item);
  endtask

  task read_three();
    read_counter(0, $urandom_range(1));
    read_counter(1, $urandom_range(1));
    read_counter(trails() - 1, $urandom_range(1));
  endtask

  function longint latched(input trail_latch_t record, input counter_read_t item);
    return item.far_end ? record.far_end[item.trail] : record.near_end[item.trail];
  endfunction

  // Reads that end well before the latching frame give the old set, reads
  // that arrive after its SM slot started wait and give the new set, and no
  // read after one that gave the new set gives the old one.
  function void check_round(input int round, input trail_latch_t old_set,
                            input trail_latch_t new_set, input longint slot);
    bit seen_new = 0;
    foreach (reads[i]) begin
      counter_read_t item = reads[i];
      longint        old_value = latched(old_set, item);
      longint        new_value = latched(new_set, item);
      bit            is_new = item.value == new_value;
      string         what = $sformatf("round %0d: %s %s count read from cycle %0d to %0d (SM latch slot %0d)",
                                      round, trail_name(item.trail), item.far_end ? "far-end" : "near-end",
                                      item.start, item.ready, slot);
      if (item.value != old_value && item.value != new_value)
        env.fail($sformatf("%s reads %0d, latched sets hold %0d and %0d", what, item.value,
                           old_value, new_value));
      if (old_value == new_value) continue;
      if (item.ready < slot - CAPTURE_MARGIN) begin
        strict_old++;
        if (is_new) env.fail($sformatf("%s gave the new value before the latch", what));
      end else if (item.start > slot + SLOT_MARGIN) begin
        strict_new++;
        if (!is_new) env.fail($sformatf("%s gave the old value during or after the latch", what));
        if (item.waited > COUNTER_WAIT_MAX) held_reads++;
      end
      if (seen_new && !is_new)
        env.fail($sformatf("%s gave the old value after an earlier read gave the new set", what));
      seen_new |= is_new;
    end
  endfunction

  virtual task body();
    for (int t = 0; t < MAX_TRAILS; t++) env.ctrl.trail[t].mode = MODE_MONITOR;
    env.ctrl.persist.lof_frames = 12'd16;
    env.ctrl.persist.lom_frames = 12'd16;
    env.far_end.random_bei = 1;
    configure_all();
    start_checks();
    fork
      watch_latch();
      forever begin
        next_far_frame();
        random_bip_errors(90);
      end
    join_none
    wait_in_frame(6);
    env.wait_frames(3);
    env.strobes_requested++;
    while (model.latches.size() == 0) begin
      env.wait_cycles(1);
      model.sync_latches();
    end

    for (int round = 0; round < ROUNDS; round++) begin
      int     latches;
      int     pulses;
      longint slot;
      env.wait_frames($urandom_range(3, 2));
      latches = model.latches.size();
      pulses = latch_pulses;
      reads.delete();
      latch_slot = -1;
      env.strobes_requested++;

      // Reads of SM, PM and the last trail up to the end of the frame before
      // the latching one, then reads at a random point of the latch
      while (env.strobes_requested > 0 || (model.second_pending && model.fword < 380))
        read_three();
      while (latch_slot < 0) env.wait_cycles(1);
      slot = latch_slot;
      env.wait_cycles($urandom_range(240, SLOT_MARGIN + 1));
      while (latch_pulses == pulses) read_three();
      repeat (40) read_counter($urandom_range(trails() - 1), $urandom_range(1));
      while (model.latches.size() == latches) begin
        env.wait_cycles(1);
        model.sync_latches();
      end
      if (slot < 0) env.fail("no latching SM slot was seen");
      foreach (reads[i])
        if ((reads[i].ready < slot - CAPTURE_MARGIN || reads[i].start > latch_slot + 500) &&
            reads[i].waited > COUNTER_WAIT_MAX)
          env.fail($sformatf("counter read outside a latch waited %0d cycles", reads[i].waited));
      if (model.latches[latches].valid && model.latches[latches-1].valid)
        check_round(round, model.latches[latches-1], model.latches[latches], slot);
      foreach (reads[i]) if (reads[i].waited > wait_max) wait_max = reads[i].waited;
    end
    $display("%0d reads before a latch, %0d during or after it (%0d of them held), longest wait %0d",
             strict_old, strict_new, held_reads, wait_max);
    expect_model(strict_old > 0 && strict_new > 0, "reads fell on both sides of the latches");
    expect_model(held_reads > 0, "some reads arrived during a latch and were held");
    finish_checks(0);
  endtask
endclass

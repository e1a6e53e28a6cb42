// Random trail stimulus, with every raw defect change placed inside its own trail's slot
class trail_state_in_slot extends trail_random;
  localparam longint NO_SLOT = -1_000_000;

  longint         slot_start[MAX_TRAILS];
  trail_defects_t state_seen[MAX_TRAILS];
  longint         state_changes;
  longint         change_delay_min = 1 << 30;
  longint         change_delay_max = -1;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    foreach (slot_start[t]) slot_start[t] = NO_SLOT;
  endfunction


  // A change of the raw defect flops is a state change of the trail. It must
  // show within the cycles of the trail's last slot, counted from its start.
  task watch_state();
    foreach (state_seen[t]) state_seen[t] = vif.status.raw[t];
    forever begin
      env.wait_cycles(1);
      if (vif.slot.start && trail_of_slot(vif.slot.id) >= 0)
        slot_start[trail_of_slot(vif.slot.id)] = env.cycle;
      for (int t = 0; t < trails(); t++) begin
        trail_defects_t now_state = vif.status.raw[t];
        longint         delay = env.cycle - slot_start[t];
        if (now_state === state_seen[t]) continue;
        if (delay < 1 || delay > longint'(TRAIL_SLOT_CYCLES))
          env.fail($sformatf("%s raw defects went from %08b to %08b %0d cycles after the start of its last slot",
                             trail_name(t), state_seen[t], now_state, delay));
        if (delay < change_delay_min) change_delay_min = delay;
        if (delay > change_delay_max) change_delay_max = delay;
        state_changes++;
        state_seen[t] = now_state;
      end
    end
  endtask

  virtual task body();
    fork
      watch_state();
    join_none
    super.body();
    $display("%0d raw defect changes, %0d to %0d cycles after their slot start", state_changes,
             change_delay_min, change_delay_max);
    expect_model(state_changes >= 20, "raw defects changed in the slots");
  endtask
endclass

// BIAE sent while BIP errors leave counts unsent, against the backward rule
class tx_biae_take extends tx_test_base;
  localparam int ROUNDS = 3;
  localparam int ERROR_PERCENT = 50;

  int iae_level = -1;  // TCM trail that also declares dIAE, -1 without TCM

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    min_frames_checked = 40;
    defect_model = new(cfg);
    env.model = defect_model;
  endfunction

  // Errors in about half of the frames, on every trail
  task drive_errors();
    forever begin
      int sent = env.far_end.frames_sent;
      while (env.far_end.frames_sent == sent) env.wait_cycles(1);
      for (int t = 0; t < MAX_TRAILS; t++)
        env.far_end.bip_error[t] = ($urandom_range(99) < ERROR_PERCENT) ?
            8'($urandom_range(255, 1)) : 8'h00;
    end
  endtask

  task set_iae(input bit value);
    env.far_end.sm_iae = value;
    if (iae_level >= 0) env.far_end.stat[iae_level] = value ? STAT_IAE : STAT_NORMAL;
  endtask

  task expect_iae(input bit value, input string what);
    expect_model(defect_model.raw[TRAIL_SM].iae == value, $sformatf("SM dIAE %s", what));
    if (iae_level >= 0)
      expect_model(defect_model.raw[iae_level].iae == value,
                   $sformatf("%s dIAE %s", trail_name(iae_level), what));
  endtask

  virtual task tx_body();
    if (env.cfg.tcm_levels > 0) iae_level = 2 + $urandom_range(int'(env.cfg.tcm_levels) - 1);
    terminate_all();
    short_integration();
    defect_model.reset_trails();
    restart_configured();
    mapper.slot_mode = TX_SLOTS_RANDOM;
    fill_tx_ram(EXPECTED_PT_RESET, 8'($urandom));
    wait_in_frame(8);
    env.wait_frames(4);
    check_from_next_frame();
    start_bwd_checks();
    fork
      drive_errors();
    join_none

    // dIAE declared and cleared with counts waiting in the mailboxes
    for (int round = 0; round < ROUNDS; round++) begin
      env.wait_frames($urandom_range(3, 8));
      set_iae(1'b1);
      env.wait_frames($urandom_range(9, 14));
      expect_iae(1'b1, "declared");
      set_iae(1'b0);
      env.wait_frames($urandom_range(9, 12));
      expect_iae(1'b0, "cleared");
    end
    env.wait_frames(4);

    report_bwd_checks(min_frames_checked);
    for (int t = 0; t < num_trails(env.cfg); t++) begin
      if (t != TRAIL_SM && t != iae_level) continue;
      $display("%s: %0d bytes sent with BIAE, %0d of them took a nonzero count", trail_name(t),
               bwd_model.biae_sent[t], bwd_model.counts_lost[t]);
      expect_model(bwd_model.biae_sent[t] >= ROUNDS,
                   $sformatf("%s sent BIAE in every round", trail_name(t)));
      expect_model(bwd_model.counts_lost[t] > 0,
                   $sformatf("%s sent BIAE over an unsent count", trail_name(t)));
    end
  endtask
endclass

// Common setup of the transmit tests: mapper, model and register helpers.

class tx_test_base extends bdo_test_base;
  bdo_tx_model tx_model;
  tx_mapper    mapper;
  bit          allow_missing_rsp;
  bit          allow_unexpected_rsp;
  int          min_frames_checked    = 4;
  bdo_bwd_model bwd_model;
  bdo_frame_record recent_frames[$];
  bdo_trail_model defect_model;  // set by a test that checks BIAE and BDI against the trail defects

  // REGISTER OFFSETS
  localparam reg_addr_t TX_CTRL = 16'h0108;
  localparam reg_addr_t PT_CTRL = 16'h010C;
  localparam reg_addr_t FTFL_CTRL = 16'h0110;
  localparam reg_addr_t APS_CTRL = 16'h0114;
  localparam reg_addr_t APS_TX_VALUE = 16'h0118;
  localparam reg_addr_t GCC_CTRL = 16'h011C;
  localparam reg_addr_t PT_STATUS = 16'h0308;
  localparam reg_addr_t DEFECT_STATUS = 16'h0400;
  localparam reg_addr_t ALIGN_STICKY = 16'h0500;
  localparam reg_addr_t ACTION_STICKY = 16'h0504;
  localparam reg_addr_t CHAN_STICKY = 16'h0508;
  localparam reg_addr_t EVENT_STICKY = 16'h050C;
  localparam reg_addr_t DEFECT_STICKY = 16'h0540;
  localparam int RAM_WINDOW = 16'h1000;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    tx_model = new(cfg);
    mapper = new(vif, env, tx_model);
    env.tx_slots_allowed = 0;
    env.drive_latency_probe = 0;
    watchdog_cycles = 600000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  virtual task tx_body();
  endtask

  virtual task body();
    tx_model.load_ctrl(env.ctrl);
    mapper.start_latency(env.ctrl.tx.client_latency);
    fork
      mapper.run();
    join_none
    tx_body();
    check_tx_events();
    $display("TX SUMMARY: %0d slots, %0d line words, %0d frames compared, %0d skipped, depth %0d",
             mapper.slots_seen, mapper.line_words_seen, mapper.frames_checked,
             mapper.frames_skipped, mapper.depth);
    if (mapper.frames_checked < min_frames_checked)
      env.fail($sformatf(
               "only %0d transmit frames were compared, at least %0d needed",
               mapper.frames_checked,
               min_frames_checked
               ));
  endtask

  // REGISTER HELPERS
  task write_reg(input reg_addr_t address, input logic [31:0] data);
    mapper.begin_config();
    env.apb.write(address, data);
    tx_model.reg_write(address, data);
    mapper.end_config();
  endtask

  task read_reg(input reg_addr_t address, output logic [31:0] data);
    env.apb.read(address, data);
  endtask

  task configure();
    mapper.begin_config();
    env.apply_ctrl();
    tx_model.load_ctrl(env.ctrl);
    mapper.end_config();
  endtask

  task write_tx_ctrl();
    write_reg(TX_CTRL, {
              19'h0,
              env.ctrl.tx.sm_iae,
              3'h0,
              env.ctrl.tx.fec_pass,
              2'h0,
              env.ctrl.tx.maint,
              env.ctrl.tx.client_latency
              });
    // The mapper takes the new latency for its answers and for the latency
    // probe of the testbench top
    env.client_latency = env.ctrl.tx.client_latency;
    env.wait_cycles(2);
  endtask

  // Word-aligned RAM byte address, little-endian bytes
  task write_ram(input int address, input logic [31:0] data);
    env.apb.write(reg_addr_t'(RAM_WINDOW + address), data);
    for (int i = 0; i < 4; i++) tx_model.ram_write(address + i, data[8*i+:8], env.cycle);
  endtask

  // TTI bytes carry the trail index in their top bits, so every level differs
  function automatic logic [7:0] tti_byte(input int trail, input int index, input logic [7:0] salt);
    return {3'(trail), 5'(index) ^ salt[4:0]};
  endfunction

  task fill_tx_ram(input logic [7:0] pt, input logic [7:0] psi1);
    logic [7:0] salt = 8'($urandom);
    for (int t = 0; t < num_trails(env.cfg); t++)
      for (int i = 0; i < TTI_BYTES; i += 4)
        write_ram(t * 256 + RAM_TTI_TX + i, {
                  tti_byte(t, i + 3, salt),
                  tti_byte(t, i + 2, salt),
                  tti_byte(t, i + 1, salt),
                  tti_byte(t, i, salt)
                  });
    for (int i = 0; i < MF_FRAMES; i += 4) begin
      logic [31:0] value = $urandom;
      if (i == 0) value[15:0] = {psi1, pt};
      write_ram(RAM_PSI_TX + i, value);
    end
    if (env.cfg.ftfl) for (int i = 0; i < MF_FRAMES; i += 4) write_ram(RAM_FTFL_TX + i, $urandom);
  endtask

  // Expected TTI of every level equals its transmit TTI
  task copy_tti_to_expected();
    for (int t = 0; t < num_trails(env.cfg); t++)
      for (int i = 0; i < TTI_BYTES; i += 4) begin
        logic [31:0] value;
        for (int b = 0; b < 4; b++) value[8*b+:8] = tx_model.ram[t*256+RAM_TTI_TX+i+b].value;
        write_ram(t * 256 + RAM_TTI_EXPECTED + i, value);
      end
  endtask

  function void terminate_all();
    for (int t = 0; t < num_trails(env.cfg); t++) begin
      env.ctrl.trail[t].mode = MODE_TERMINATE;
      if (t > 0) env.ctrl.trail[t].tx_stat = STAT_NORMAL;
    end
  endfunction

  // TCM levels in terminate mode have their bytes removed toward the client
  function void model_tcm_removal();
    for (int level = 1; level <= int'(env.cfg.tcm_levels); level++)
    env.model.tcm_remove[level-1] = env.ctrl.trail[level+1].mode == MODE_TERMINATE;
  endfunction

  // Reset and configure while the line still carries noise, so the receiver
  // is out of frame until every register holds its test value.
  task restart_configured(input int lead_words = 150);
    env.reset($urandom_range(6, 1));
    env.far_end.start($urandom_range(WORD_BYTES - 1) + WORD_BYTES * lead_words);
    env.wait_cycles(2);
    model_tcm_removal();
    env.model.lof_frames = env.ctrl.persist.lof_frames;
    env.model.lom_frames = env.ctrl.persist.lom_frames;
    configure();
  endtask

  // Loopback: the slots follow the line gaps and line_tx feeds the line.
  // The lead-in bytes of noise set the receive phase against the transmit frame.
  task restart_loopback(input int lead_bytes);
    mapper.loopback  = 1;
    mapper.slot_mode = TX_SLOTS_OFF;
    env.reset($urandom_range(6, 1));
    env.far_end.start(lead_bytes + WORD_BYTES * 200);
    env.wait_cycles(2);
    model_tcm_removal();
    env.model.lof_frames = env.ctrl.persist.lof_frames;
    env.model.lom_frames = env.ctrl.persist.lom_frames;
    configure();

    // The slots start after the configuration, so no word is in flight at the
    // latency write and none is dropped from the looped line
    while (env.far_end.stream.size() > lead_bytes) env.wait_cycles(1);
    mapper.slot_mode = TX_SLOTS_FOLLOW_RX;
  endtask

  function void short_integration();
    env.ctrl.persist.lof_frames = 12'd16;
    env.ctrl.persist.lom_frames = 12'd16;
  endfunction

  task wait_tx_frames(input int count);
    int target = mapper.line_frame + count;
    longint limit = env.cycle + longint'(count + 2) * 2 * FRAME_CYCLES;
    while (mapper.line_frame < target) begin
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("no %0d transmit frames by cycle %0d", count, limit));
    end
  endtask

  // Frames requested from now on are compared
  function void check_from_next_frame(input int extra = 0);
    mapper.check_from_frame = mapper.request_frame + 1 + extra;
  endfunction

  // BACKWARD REPORTS
  // Every transmit frame requested from now on has the BEI of each sourced
  // level checked against the report rule, fed with the model's near-end
  // count of every trail slot with overhead of a terminated level. With a
  // defect model, each such slot also hands over the level's dIAE and trail
  // signal fail as the model has them after that frame.
  task start_bwd_checks();
    bwd_model = new();
    if (defect_model != null)
      for (int t = 0; t < num_trails(env.cfg); t++)
        bwd_model.follow_defects(t, defect_model.raw[t].iae, defect_model.trail_signal_fail(t));
    mapper.bwd = bwd_model;
    mapper.bwd_from_frame = mapper.request_frame + 1;
    fork
      forever begin
        env.wait_cycles(1);
        watch_reports();
      end
    join_none
  endtask

  function void watch_reports();
    slot_t slot = vif.slot;
    int    t;
    int    value = -2;
    int    found = -1;
    if (env.model.current_open &&
        (recent_frames.size() == 0 || recent_frames[$] != env.model.current)) begin
      recent_frames.push_back(env.model.current);
      if (recent_frames.size() > 4) void'(recent_frames.pop_front());
    end
    if (!slot.start || !slot.overhead) return;
    t = trail_of_slot(slot.id);
    if (t < 0 || env.model.trail_mode[t] != MODE_TERMINATE) return;
    for (int i = recent_frames.size() - 1; i >= 0 && value == -2; i--)
      if (recent_frames[i].mfas == slot.mfas) begin
        value = recent_frames[i].bip_valid ? recent_frames[i].near_end[t] : -1;
        found = i;
      end
    if (value == -2)
      env.fail($sformatf("%s slot with MFAS %0d matches no recent model frame", trail_name(t),
                         slot.mfas));
    bwd_model.report(t, value, env.cycle, env.cycle + REPORT_LATE_CYCLES, slot.mfas);
    if (defect_model == null) return;

    // The model's defects describe its latest frame only
    if (found != recent_frames.size() - 1)
      env.fail($sformatf("%s slot with MFAS %0d runs after the model's next frame", trail_name(t),
                         slot.mfas));
    bwd_model.defects(t, defect_model.raw[t].iae, defect_model.trail_signal_fail(t), env.cycle,
                      env.cycle + REPORT_LATE_CYCLES, slot.mfas);
  endfunction

  function void report_bwd_checks(input int min_takes);
    for (int t = 0; t < num_trails(env.cfg); t++) begin
      $display("%s: %0d BEI bytes checked against the report rule, %0d nonzero",
               trail_name(t), bwd_model.takes_checked[t], bwd_model.nonzero_sent[t]);
      if (bwd_model.takes_checked[t] < min_takes)
        env.fail($sformatf("%s: only %0d BEI bytes checked, %0d wanted", trail_name(t),
                           bwd_model.takes_checked[t], min_takes));
    end
    $display("BEI RULE: %0d reports, %0d takes with a report in their window",
             bwd_model.reports_seen, bwd_model.ambiguous_takes);
  endfunction

  // STICKY HELPERS
  task clear_stickies();
    write_sticky(ALIGN_STICKY);
    write_sticky(ACTION_STICKY);
    write_sticky(CHAN_STICKY);
    write_sticky(EVENT_STICKY);
    for (int t = 0; t < num_trails(env.cfg); t++) write_sticky(DEFECT_STICKY + reg_addr_t'(4 * t));
  endtask

  task write_sticky(input reg_addr_t address);
    env.apb.write(address, 32'hFFFF_FFFF);
  endtask

  task check_tx_events();
    logic [31:0] value;
    read_reg(EVENT_STICKY, value);
    if (value[0] && !allow_missing_rsp)
      env.fail("EVENT_STICKY MISSING_RSP is set, but every request got its response");
    if (value[1] && !allow_unexpected_rsp)
      env.fail("EVENT_STICKY UNEXPECTED_RSP is set, but no response came without a request");
  endtask
endclass

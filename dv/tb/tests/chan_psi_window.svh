// Receive PSI region against the model, with bytes captured only in frame and in multiframe
class chan_psi_window extends chan_test_base;
  bit unknown_accept[MF_FRAMES];  // MFAS of frames whose accept flag the model leaves open
  int bytes_compared;
  int words_skipped;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 900_000;
  endfunction

  task watch_accept();
    forever begin
      env.wait_cycles(1);
      if (model.current_open && !model.current.accept_known)
        unknown_accept[model.current.mfas] = 1'b1;
    end
  endtask

  function bit near_capture(input int index);
    int distance = (index - int'(model.mfas_counter) + MF_FRAMES) % MF_FRAMES;
    return distance <= 2 || distance >= MF_FRAMES - 2;
  endfunction

  // Every word of the region, except the one the PSI slot may be writing
  task compare_region(input string what);
    for (int word = 0; word < MF_FRAMES / 4; word++) begin
      logic [31:0] data;
      bit          skip = 0;
      for (int i = 0; i < 4; i++) skip |= near_capture(4 * word + i);
      if (skip) begin
        words_skipped++;
        continue;
      end
      env.apb.read(CHAN_RAM_PSI_RX + reg_addr_t'(4 * word), data);
      for (int i = 0; i < 4; i++) begin
        int index = 4 * word + i;
        if (unknown_accept[index]) continue;
        bytes_compared++;
        if (data[8*i+:8] != model.psi_ram[index])
          env.fail($sformatf("%s: receive PSI byte %0d reads %02h, expected %02h", what, index,
                             data[8*i+:8], model.psi_ram[index]));
      end
    end
  endtask

  task wait_oom(input int max_frames);
    longint limit = env.cycle + longint'(max_frames) * FRAME_CYCLES;
    while (!model.oom) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("model not OOM after %0d frames", max_frames));
    end
  endtask

  function void new_far_psi(input int count);
    for (int n = 0; n < count; n++) env.far_end.psi[$urandom_range(MF_FRAMES - 1, 1)] = 8'($urandom);
  endfunction

  virtual task body();
    start_monitors();
    fork
      watch_accept();
    join_none
    configure_channels(3, 3, 3);
    wait_in_frame(6);
    wait_multiframes(1);
    env.wait_frames(2);
    compare_region("first multiframe");

    // Bytes changed by the far end are written at their next index
    new_far_psi(16);
    wait_multiframes(1);
    env.wait_frames(2);
    compare_region("after a change");

    // Bytes of frames received out of multiframe are not written
    for (int round = 0; round < 3; round++) begin
      wait_mid_frame();
      for (int i = 0; i < MF_FRAMES; i++) if (i != 0) env.far_end.psi[i] = 8'($urandom);
      env.far_end.mfas_noise_frames = 12;
      wait_oom(10);
      wait_in_frame(20);
      env.wait_frames(1);
      compare_region($sformatf("out-of-multiframe period %0d", round));
    end
    expect_model(env.edges_seen[SIG_OOM] >= 7, "multiframe lost and regained three times");
    $display("%0d PSI bytes compared, %0d words skipped near the capture", bytes_compared,
             words_skipped);
    finish_checks();
  endtask
endclass

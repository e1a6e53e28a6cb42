// Bit errors on both sides of the BIP-8 scope: OPU edges count, overhead and FEC area do not
class rx_bip_scope extends bdo_test_base;
  localparam int FIRST_OPU_COLUMN = 15;
  localparam int LAST_OPU_COLUMN = 3824;

  int outside_errors;
  int edge_errors;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  function void line_error(input int row, input int column);
    env.far_end.line_errors.push_back('{index: row * ROW_BYTES + column - 1,
                                        mask: 8'(1 << $urandom_range(7))});
  endfunction

  // Overhead bytes the block never reads (row 1 columns 13 and 14, row 3
  // columns 13 and 14, row 4 columns 9 to 14) and the FEC area
  function void errors_outside();
    int count = $urandom_range(6, 2);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(4))
        0: line_error(0, $urandom_range(14, 13));
        1: line_error(2, $urandom_range(14, 13));
        2: line_error(3, $urandom_range(14, 9));
        3: line_error($urandom_range(ROWS - 1), LAST_OPU_COLUMN + 1);
        default:
        line_error($urandom_range(ROWS - 1), $urandom_range(ROW_BYTES, LAST_OPU_COLUMN + 1));
      endcase
      outside_errors++;
    end
  endfunction

  // The first and last OPU columns. Row 4 column 15 is PSI, so column 15
  // errors go to rows 1 to 3.
  function void errors_at_edges();
    int count = $urandom_range(4, 1);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(2))
        0: line_error($urandom_range(2), FIRST_OPU_COLUMN);
        1: line_error($urandom_range(ROWS - 1), FIRST_OPU_COLUMN + 1);
        default: line_error($urandom_range(ROWS - 1), LAST_OPU_COLUMN);
      endcase
      edge_errors++;
    end
  endfunction

  task next_far_frame();
    int sent = env.far_end.frames_sent;
    while (env.far_end.frames_sent == sent) env.wait_cycles(1);
  endtask

  task compare_counts(input count_latch_t expected, input string what);
    for (int t = 0; t < num_trails(env.cfg); t++) begin
      logic [APB_DATA_W-1:0] near_end;
      logic [APB_DATA_W-1:0] far_end;
      env.apb.read(REG_NEAR_END_COUNT + reg_addr_t'(8 * t), near_end);
      env.apb.read(REG_FAR_END_COUNT + reg_addr_t'(8 * t), far_end);
      if (longint'(near_end) != expected.near_end[t] || longint'(far_end) != expected.far_end[t])
        env.fail($sformatf("%s: trail %0d latched near-end %0d far-end %0d, expected %0d %0d", what,
                           t, near_end, far_end, expected.near_end[t], expected.far_end[t]));
    end
  endtask

  // One period of errors, then a strobe and the latched counts
  task period(input bit edges, output bit compared);
    int frames = $urandom_range(4, 2);
    for (int frame = 0; frame < frames; frame++) begin
      next_far_frame();
      errors_outside();
      if (edges) errors_at_edges();
    end
    // Two clean frames, so the BIP of the last errored frame is compared before the latch
    next_far_frame();
    next_far_frame();
    env.wait_frames(2);
    env.model.count_latches.delete();
    env.strobes_requested++;
    while (env.model.count_latches.size() == 0) env.wait_cycles(1);
    env.wait_frames(1);
    compared = env.model.count_latches[0].valid;
    if (!compared) return;
    if (!edges)
      for (int t = 0; t < num_trails(env.cfg); t++)
        expect_model(env.model.count_latches[0].near_end[t] == 0,
                     "errors outside the OPU give no near-end count in the model");
    compare_counts(env.model.count_latches[0], edges ? "OPU edges" : "outside the OPU");
  endtask

  virtual task body();
    int compared;
    int nonzero;
    for (int t = 0; t < MAX_TRAILS; t++) env.ctrl.trail[t].mode = MODE_MONITOR;
    env.far_end.random_bei = 1;
    env.set_integration(16, 16);
    wait_in_frame(6);
    env.wait_frames(3);
    for (int second = 0; second < 10; second++) begin
      bit done;
      period(second % 2 == 1, done);
      compared += done;
      if (done && second % 2 == 1 && env.model.count_latches[0].near_end[TRAIL_SM] != 0) nonzero++;
    end
    $display("%0d errors outside the OPU, %0d at its edges, %0d periods compared", outside_errors,
             edge_errors, compared);
    expect_model(compared >= 8, "latched counts were compared");
    expect_model(nonzero >= 3, "errors at the OPU edges gave near-end counts");
    expect_model(env.edges_seen[SIG_OOF] == 1 && env.pending_edges[SIG_OOF].size() == 0,
                 "no alignment lost to the errors");
  endtask
endclass

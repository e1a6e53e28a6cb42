// Trail model with the pass and tail cases of the slot sequencer.

// Rows whose word 0 arrives while the receiver is OOF are not served. The
// idle-line rule can enter OOF in the middle of a frame, and the flywheel
// still marks the later rows when the line returns, so the case is caught
// here. Every other captured row is served with overhead, also after a pass
// or a tail, because neither starts a frame.
//
// A pass or tail changes no prediction of its own. Its latch splits the
// counts at the model's run-out, which the base model already does. The pass
// slots are followed only to count the rows that meet a pass: pass slot j
// starts 1 + 8j cycles after the run-out unless a group came first, a group
// starts the cycle after its capture, and a pass slot that starts in the
// capture cycle is the pass's.
class bdo_review_trail_model extends bdo_trail_model;
  localparam int TRAIL_ORDER[MAX_TRAILS] = '{0, 7, 6, 5, 4, 3, 2, 1};  // SM, TCM6 to TCM1, PM

  int     rows_in_oof;
  int     rows_after_tail;  // rows of a latching frame captured after its tail
  int     trails_run_twice;  // trails a pass ran before their row's group
  int     rows_after_pass;  // rows captured in a frame after its pass
  longint row1_cycle;
  longint pass_seen;  // last pass whose progress is followed
  longint pass_next;  // start of the pass's next slot
  bit     pass_started[MAX_TRAILS];
  bit     pass_owes[MAX_TRAILS];

  function new(input bdo_cfg_t cfg);
    super.new(cfg);
    row1_cycle = -1;
    pass_seen  = -1;
  endfunction

  virtual function void row_started(input int row, input lanes_t aligned);
    if (row == 0 && current_open) begin
      row1_cycle = now;
      foreach (pass_started[t]) pass_started[t] = 1'b0;
    end
    if (row != 0 && current_open && oof) begin
      rows_in_oof++;
      return;
    end
    if (row != 0 && current_open) begin
      if (current.latch && last_tail_cycle > row1_cycle) rows_after_tail++;
      follow_pass(row);
    end
    super.row_started(row, aligned);
  endfunction

  // Pass slots up to this capture, then the row's group, which takes over
  // the row's trails that the pass still owes
  function void follow_pass(input int row);
    longint group_start;
    longint group_cycles = 0;
    if (last_pass_cycle > row1_cycle && last_pass_cycle != pass_seen) begin
      pass_seen = last_pass_cycle;
      pass_next = last_pass_cycle + 1;
      foreach (pass_owes[t]) pass_owes[t] = trail_present(cfg, t);
    end
    if (pass_seen <= row1_cycle) return;
    rows_after_pass++;
    foreach (TRAIL_ORDER[i]) begin
      int t = TRAIL_ORDER[i];
      if (!pass_owes[t]) continue;
      if (pass_next > now) break;
      pass_owes[t] = 1'b0;
      pass_started[t] = 1'b1;
      pass_next += longint'(PASS_SLOT_CYCLES);
    end

    // The group starts after the running pass slot and delays the rest
    group_start = (pass_next - longint'(PASS_SLOT_CYCLES) <= now && now < pass_next) ?
        pass_next : now + 1;
    for (int t = 0; t < num_trails(cfg); t++) begin
      if (trail_row(t) != row) continue;
      if (pass_started[t]) trails_run_twice++;
      pass_owes[t] = 1'b0;
      group_cycles += longint'(TRAIL_SLOT_CYCLES);
    end
    if (row == ROW_FTFL && cfg.ftfl) group_cycles += longint'(SLOT_CYCLES);
    if (row == ROW_PSI) group_cycles += longint'(SLOT_CYCLES) * (1 + cfg.aps + cfg.gcc);
    if (group_start + group_cycles > pass_next) pass_next = group_start + group_cycles;
  endfunction
endclass

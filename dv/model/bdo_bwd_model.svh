// Backward-report rule of the consequent actions: the BEI sent for each level.

// Each terminated level holds at most one unsent nonzero report. A nonzero
// report replaces it, a zero report never does, and a take sends it (or 0 when
// there is none) and clears it. While the level's raw dIAE is declared a take
// sends BIAE instead, and the count it clears is lost. A report comes from a
// trail slot and a take from the insertion of the level's byte. The
// specification fixes neither cycle exactly, only the slot and the transmit
// word, so each event carries a window of cycles. Where a report window
// overlaps a take window both orders are followed, and the byte seen on the
// line keeps the orders that give it.
//
// A state packs the unsent count with the level's dIAE and trail signal fail,
// which the slot's write-back changes after its report. A test that follows
// the trail defects feeds them as events of their own, and only then are BIAE
// and BDI checked.
localparam longint TX_PIPELINE_DEPTH = 3;  // D of the interface
localparam longint REPORT_LATE_CYCLES = TRAIL_SLOT_CYCLES + 2;  // slot start to the report
localparam int BWD_COUNT_MASK = 'hF;
localparam int BWD_IAE = 'h10;
localparam int BWD_BDI = 'h20;

function automatic int trail_of_slot(input slot_id_e id);
  case (id)
    SLOT_SM:   return 0;
    SLOT_PM:   return 1;
    SLOT_TCM1: return 2;
    SLOT_TCM2: return 3;
    SLOT_TCM3: return 4;
    SLOT_TCM4: return 5;
    SLOT_TCM5: return 6;
    SLOT_TCM6: return 7;
    default:   return -1;
  endcase
endfunction

class bdo_bwd_model;

  typedef struct {
    bit     defects;  // a change of the trail defects rather than a report
    int     value;  // 0 to 8, or -1 when the frame had no usable BIP-8
    int     flags;  // BWD_IAE and BWD_BDI after the slot
    longint first;
    longint last;
    mfas_t  mfas;
  } report_t;

  int      states[MAX_TRAILS][$];  // possible unsent report, 0 when none, with the defect flags
  report_t reports[MAX_TRAILS][$];  // not yet ordered against a take
  bit      defects_known[MAX_TRAILS];
  int      defect_flags[MAX_TRAILS];  // of the last defect event
  longint  takes_checked[MAX_TRAILS];
  longint  nonzero_sent[MAX_TRAILS];
  longint  biae_sent[MAX_TRAILS];
  longint  counts_lost[MAX_TRAILS];  // BIAE takes that can only have emptied a nonzero count
  longint  ambiguous_takes;
  longint  reports_seen;

  function new();
    for (int t = 0; t < MAX_TRAILS; t++) begin
      defects_known[t] = 0;
      defect_flags[t]  = 0;
      forget(t);
    end
  endfunction

  // Nothing is known about the unsent count, for example before the checks start
  function void forget(input int t);
    states[t].delete();
    for (int value = 0; value <= 8; value++) states[t].push_back(value | defect_flags[t]);
    reports[t].delete();
  endfunction

  // From now on the level's dIAE and signal fail come from defect events
  function void follow_defects(input int t, input bit iae, input bit signal_fail);
    defects_known[t] = 1;
    defect_flags[t]  = (iae ? BWD_IAE : 0) | (signal_fail ? BWD_BDI : 0);
    forget(t);
  endfunction

  function void report(input int t, input int value, input longint first, input longint last,
                       input mfas_t mfas);
    reports[t].push_back('{defects: 0, value: value, flags: 0, first: first, last: last,
                           mfas: mfas});
    reports_seen++;
  endfunction

  // The trail defects that the slot of frame mfas writes back
  function void defects(input int t, input bit iae, input bit signal_fail, input longint first,
                        input longint last, input mfas_t mfas);
    int flags = (iae ? BWD_IAE : 0) | (signal_fail ? BWD_BDI : 0);
    if (!defects_known[t]) return;
    reports[t].push_back('{defects: 1, value: 0, flags: flags, first: first, last: last,
                           mfas: mfas});
    defect_flags[t] = flags;
  endfunction

  // Every state that an event can leave behind
  static function void apply(input int state, input report_t event_item, ref int next[$]);
    int flags = state & ~BWD_COUNT_MASK;
    if (event_item.defects) next.push_back((state & BWD_COUNT_MASK) | event_item.flags);
    else if (event_item.value < 0) begin
      next.push_back(state);
      for (int v = 1; v <= 8; v++) next.push_back(flags | v);
    end else next.push_back(event_item.value != 0 ? flags | event_item.value : state);
  endfunction

  static function void apply_all(input int from[$], input report_t list[$], output int to[$]);
    int current[$] = from;
    foreach (list[i]) begin
      int next[$];
      foreach (current[s]) apply(current[s], list[i], next);
      current = next.unique();
    end
    to = current;
  endfunction

  // BEI/BIAE nibble of a take from a state
  static function int nibble(input int state);
    return (state & BWD_IAE) != 0 ? int'(BEI_BIAE) : state & BWD_COUNT_MASK;
  endfunction

  // A take in cycles first to last that sent bei and bdi, or unknown values
  // when they are negative. Returns 0, with the values the rule allows, when no
  // order of the events gives them. BDI is compared only for a level whose
  // defects are followed.
  function bit take(input int t, input longint first, input longint last, input int bei,
                    input int bdi, output string allowed);
    report_t earlier[$];
    report_t around[$];
    int      kept[$];
    int      possible[$];
    int      start[$];
    bit      biae_matched = 0;
    bit      empty_biae = 0;
    while (reports[t].size() > 0 && reports[t][0].first <= last) begin
      if (reports[t][0].last < first) earlier.push_back(reports[t].pop_front());
      else around.push_back(reports[t].pop_front());
    end
    if (around.size() > 0) ambiguous_takes++;
    apply_all(states[t], earlier, start);

    // The take falls after the first i reports of the window
    for (int i = 0; i <= around.size(); i++) begin
      report_t head[$];
      report_t tail[$];
      int      sent[$];
      int      cleared[$];
      foreach (around[r]) begin
        if (r < i) head.push_back(around[r]);
        else tail.push_back(around[r]);
      end
      apply_all(start, head, sent);
      foreach (sent[s]) begin
        bit sent_bdi = (sent[s] & BWD_BDI) != 0;
        possible.push_back(nibble(sent[s]) | (sent[s] & BWD_BDI));
        if ((bei < 0 || nibble(sent[s]) == bei) &&
            (bdi < 0 || !defects_known[t] || int'(sent_bdi) == bdi)) begin
          int after[$];

          // The take empties the mailbox whether it sent the count or BIAE
          cleared.delete();
          cleared.push_back(sent[s] & ~BWD_COUNT_MASK);
          apply_all(cleared, tail, after);
          foreach (after[a]) kept.push_back(after[a]);
          if ((sent[s] & BWD_IAE) != 0) begin
            biae_matched = 1;
            if ((sent[s] & BWD_COUNT_MASK) == 0) empty_biae = 1;
          end
        end
      end
    end
    possible = possible.unique();
    possible.sort();
    allowed = "";
    foreach (possible[i])
      if (defects_known[t])
        allowed = {allowed, $sformatf(" %0d/BDI %0d", possible[i] & BWD_COUNT_MASK,
                                      (possible[i] & BWD_BDI) != 0)};
      else allowed = {allowed, $sformatf(" %0d", possible[i] & BWD_COUNT_MASK)};
    takes_checked[t]++;
    if (bei > 0 && bei != int'(BEI_BIAE)) nonzero_sent[t]++;
    if (biae_matched) biae_sent[t]++;
    if (biae_matched && !empty_biae) counts_lost[t]++;
    if (kept.size() == 0) begin
      forget(t);
      return 0;
    end
    states[t] = kept.unique();
    return 1;
  endfunction

endclass

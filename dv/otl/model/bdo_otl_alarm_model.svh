// Reference model of the OTL4.4 lane errors, lane alarms and block alarms.

// SIGNAL IDS
typedef enum int {
  ALARM_OOF       = 0,
  ALARM_LOF       = 1,
  ALARM_OOR       = 2,
  ALARM_LOR       = 3,
  ALARM_OOLLM     = 4,
  ALARM_OOMFAS    = 5,
  ALARM_OOL       = 6,
  ALARM_LOL       = 7,
  ALARM_HIGH_SKEW = 8,
  ALARM_MAP_VALID = 9,
  ALARM_DUPLICATE = 10
} alarm_sig_e;

localparam int ALARM_LANE_SIGNALS = 6;
localparam int ALARM_SIGNALS = 11;
localparam int ALARM_BLOCK = OTL_LANES;  // lane index of the block signals
localparam int ALARM_SLOTS = ALARM_SIGNALS * (OTL_LANES + 1);

typedef enum int {
  LANE_ERROR_FAS  = 0,
  LANE_ERROR_LLM  = 1,
  LANE_ERROR_MFAS = 2
} lane_error_e;

localparam int LANE_ERROR_KINDS = 3;

// LANE FRAME LAYOUT
localparam longint LANE_FRAME_BITS = longint'(LANE_FRAME_WORDS) * LANE_WORD_BITS;
localparam int FAS_CHECK_FIRST_BIT = 16;  // OA1 OA2 OA2, FAS bytes 2 to 4 (0-based)
localparam int FAS_SEARCH_FIRST_BIT = 8;  // OA1 OA1 OA2 OA2, FAS bytes 1 to 4
localparam int LLM_FIRST_BIT = 8 * FAS_LLM_BYTE;
localparam int MFAS_FIRST_BIT = 8 * FAS_MFAS_BYTE;
localparam int DECISION_BIT = MFAS_FIRST_BIT + 7;  // the lane frame is decided with its MFAS
localparam longint BLOCK_WORD_COUNT = longint'(BLOCK_INDEX_COUNT) * BLOCK_WORDS;  // 97,920
localparam longint FRAME_ROW_WORDS = longint'(FRAME_BLOCK_ROWS) * BLOCK_WORDS;  // 408
localparam int TIMER_LIMIT = 4095;
localparam longint COUNTER_WALK_CYCLES = 64;
localparam int unsigned HIGH_SKEW_RESET = 63;  // lane words
localparam longint OFFSET_UNKNOWN = -1000000;

function automatic string alarm_sig_name(input int sig);
  case (sig)
    ALARM_OOF: return "OOF";
    ALARM_LOF: return "LOF";
    ALARM_OOR: return "OOR";
    ALARM_LOR: return "LOR";
    ALARM_OOLLM: return "OOLLM";
    ALARM_OOMFAS: return "OOMFAS";
    ALARM_OOL: return "OOL";
    ALARM_LOL: return "LOL";
    ALARM_HIGH_SKEW: return "HIGH_SKEW";
    ALARM_MAP_VALID: return "map_valid";
    default: return "duplicate";
  endcase
endfunction

function automatic string lane_error_name(input int kind);
  case (kind)
    LANE_ERROR_FAS: return "FAS";
    LANE_ERROR_LLM: return "LLM";
    default: return "MFAS";
  endcase
endfunction

function automatic string alarm_where(input int lane);
  return lane == ALARM_BLOCK ? "block" : $sformatf("position %0d", lane);
endfunction

// Lane word of receive position q in an 80-bit physical lane word, MSB first
function automatic lane_data_t position_word(input phy_data_t data, input int q);
  lane_data_t word;
  for (int k = 0; k < LANE_WORD_BITS; k++) word[LANE_WORD_BITS-1-k] = data[PHY_WORD_BITS-1-5*k-q];
  return word;
endfunction

// Signed distance a - b of two lane word indices on the block index circle
function automatic longint word_distance(input longint a, input longint b);
  longint difference = (a - b) % BLOCK_WORD_COUNT;
  if (difference < 0) difference += BLOCK_WORD_COUNT;
  if (difference >= BLOCK_WORD_COUNT / 2) difference -= BLOCK_WORD_COUNT;
  return difference;
endfunction

// PREDICTIONS
// An edge may show on its port from cycle lo to cycle hi. The early view of
// the model sets lo and the late view sets hi, so hi is unknown until the
// late view has moved. An optional edge is one that only some of the
// allowed timings produce.
class bdo_otl_alarm_edge;
  int     sig;
  int     lane;
  bit     value;
  longint cycle;
  longint lo;
  longint hi;
  bit     hi_known;
  bit     optional;
  longint seen      = -1;
endclass

typedef struct {
  int     lane;
  int     kind;
  longint cycle;
  bit     stopped;  // from a stopped period, which pulses at one fixed offset
} lane_error_event_t;

typedef struct {
  longint cycle;
  bit settled;  // every error that may pulse up to the latch cycle is decided
  bit exact;  // no error pulse may fall on either side of this latch or the one before
  int count[OTL_LANES][LANE_ERROR_KINDS];  // as latched, saturated at all ones
  int errors[OTL_LANES][LANE_ERROR_KINDS];  // errors of the interval, not saturated
} lane_count_latch_t;

// Integrating timer on frame periods, the framer's dLOF rule
typedef struct {
  int bad;
  int good;
  bit declared;
} alarm_timer_t;

// A level and the cycle of its last change, to read it as it was a few cycles ago
typedef struct {
  bit     value;
  bit     previous;
  longint changed;
} alarm_level_t;

// Alignment search of one view: idle, waiting for the common start row, aligned
typedef enum int {
  ALIGN_IDLE    = 0,
  ALIGN_WAITING = 1,
  ALIGN_DONE    = 2
} align_stage_e;

// HIGH SKEW TIMING
// The design's skews follow the chunk writes, each in the slot of its lane
// group. Neither the slot phase against the model's cycles nor the delay from
// lane_rx to the design's compares is specified, so a tick is decided on
// every phase and on every window of collected cycles in the ranges below.
localparam int SKEW_PHASES = 4;
localparam int SKEW_END_FIRST = -20;  // last collected reading against the model's tick
localparam int SKEW_END_LAST = 2;
localparam int SKEW_LENGTH_SLACK = 2;  // collected cycles against the period, either way
localparam int SKEW_HISTORY = 2048;  // cycles of readings, above the longest period and margins
localparam longint SKEW_THRESHOLD_BEFORE = 8;  // compare of a reading against the model's cycle
localparam longint SKEW_THRESHOLD_AFTER = 28;
localparam longint SKEW_STATUS_CYCLES = 4;  // design tick to the status bit
localparam longint SKEW_DECIDE_CYCLES = 9;  // model tick to the model's decision

class bdo_otl_alarm_model;

  // CONFIGURATION, as programmed
  int unsigned frame_period = FRAME_PERIOD_DEFAULT;
  int unsigned lof_periods = INTEGRATION_DEFAULT;
  int unsigned lor_periods = INTEGRATION_DEFAULT;
  int unsigned lol_periods = INTEGRATION_DEFAULT;
  int unsigned high_skew_words = HIGH_SKEW_RESET;
  int unsigned count_bits = 16;

  // Allowances against the design's pipeline. The design may decide a lane
  // frame up to two lane words before the model, which uses the word that
  // completes the MFAS byte.
  longint early_cycles = 16;
  longint late_cycles = 48;
  longint tick_cycles = 4;  // phase of the design's period tick
  longint start_cycles = 48;  // map valid to the first routed chunk
  // Bank capacity in lane words of lead over the least advanced lane. A lead
  // above capacity_low may already overwrite, one above capacity_high must.
  longint capacity_low = 80;
  longint capacity_high = 128;

  // OUTPUTS
  bdo_otl_alarm_edge edges[$];
  lane_error_event_t errors[$];
  lane_count_latch_t latches[$];

  // Errors that may still pulse after the last settled latch, and the pulse
  // offset of a stopped period once the checker has seen one
  lane_error_event_t error_log[$];
  longint stop_pulse_offset = OFFSET_UNKNOWN;
  int late_only;  // optional edges of the late view alone

  // PER RECEIVE POSITION
  logic [127:0] history[OTL_LANES];
  longint bits[OTL_LANES];
  bit oof[OTL_LANES];
  bit candidate[OTL_LANES];
  bit candidate_read[OTL_LANES];  // the candidate's LLM and MFAS are taken
  longint frame_start[OTL_LANES];  // lane frame checked next, bit index
  int fas_run[OTL_LANES];
  int previous_llm[OTL_LANES];  // -1 until a lane frame gave one
  int previous_mfas[OTL_LANES];
  bit oor[OTL_LANES];
  int accepted[OTL_LANES];
  int mismatch_run[OTL_LANES];
  int llm_run[OTL_LANES];
  int mfas_run[OTL_LANES];
  bit oollm[OTL_LANES];
  bit oomfas[OTL_LANES];
  longint anchor_start[OTL_LANES];  // lane frame that accepted the number
  int anchor_llm[OTL_LANES];
  int counted_frames[OTL_LANES];  // counted lane frames read, stopped periods not included
  alarm_timer_t lof_early[OTL_LANES];
  alarm_timer_t lof_late[OTL_LANES];
  alarm_timer_t lor_early[OTL_LANES];
  alarm_timer_t lor_late[OTL_LANES];
  alarm_level_t oof_level[OTL_LANES];
  alarm_level_t oor_level[OTL_LANES];
  longint last_decision[OTL_LANES];
  int candidates_taken[OTL_LANES];
  int reacquire_notes[OTL_LANES];  // shifted FAS right at the OOF decision

  // PER PHYSICAL LANE
  longint idle[PHY_LANES];
  int stopped_periods[PHY_LANES];

  // BLOCK
  bit map_valid;
  bit duplicate;
  longint written[OTL_LANES];  // per logical lane, -1 before the first word
  longint chunk_first_cycle[OTL_LANES];
  longint lead;  // lane words, most against least advanced lane
  align_stage_e stage[2];  // [0] early view, [1] late view
  longint view_start[2];
  longint first_chunk[2][OTL_LANES];
  longint last_chunk[2][OTL_LANES];
  longint target[2];
  bit aligned[2];
  longint aligned_cycle[2];
  alarm_timer_t lol_early;
  alarm_timer_t lol_late;
  alarm_level_t ool_late_level;
  bit lol_cause_event;
  longint ticks_due[$];  // integration ticks still to take, one per period tick

  // HIGH SKEW
  // Per slot phase: the chunk each lane has written, the chunk waiting for
  // its slot, and the largest lane skew in lane words of every cycle
  longint slot_written[SKEW_PHASES][OTL_LANES];
  longint slot_held[SKEW_PHASES][OTL_LANES];
  longint slot_due[SKEW_PHASES][OTL_LANES];  // -1 while none waits
  int reading[SKEW_PHASES][SKEW_HISTORY];  // -1 while a lane has written none
  int views_aligned[SKEW_HISTORY];
  int unsigned threshold_at[SKEW_HISTORY];
  bit high_skew_value;  // as the design shows it, once no edge is open
  bdo_otl_alarm_edge high_skew_open;
  bit high_skew_open_tick;
  bit aligned_before[2];
  bit loss_due;  // a view left alignment and the clear is not given yet
  longint loss_cycle;
  longint skew_tick;
  longint skew_tick_before;
  longint skew_origins[$];  // ticks waiting for their decision, and the tick before each
  longint skew_previous[$];
  // Readings of the last decided period, in the cycles collected in every case
  int period_most;  // largest of every phase
  int period_least;  // smallest of every phase
  int period_most_low;  // largest of the phase whose largest is lowest
  int high_skew_ticks;  // ticks decided while aligned
  int high_skew_unsure;  // of them, with both outcomes possible
  int high_skew_certain;  // edges the design must show
  int high_skew_optional;
  int high_skew_taken;  // optional edges the design showed

  // SIGNAL VIEWS
  bit early_view[ALARM_SLOTS];
  bit late_view[ALARM_SLOTS];
  bdo_otl_alarm_edge waiting[ALARM_SLOTS][$];

  longint now;
  longint period_count;
  int second_events;
  bit started;  // a step has been taken since reset
  longint walk_end;  // last cycle of the counter walk
  longint latch_due;

  function new();
    reset();
  endfunction

  // Register reset values
  function void reset_config();
    frame_period = FRAME_PERIOD_DEFAULT;
    lof_periods = INTEGRATION_DEFAULT;
    lor_periods = INTEGRATION_DEFAULT;
    lol_periods = INTEGRATION_DEFAULT;
    high_skew_words = HIGH_SKEW_RESET;
  endfunction

  // RESET
  // OOF and OOR are declared by reset and every other alarm is clear. The
  // design's sticky logic sees them as edges at the end of cycle 0, so the
  // model keeps them as levels and reports no edge.
  function void reset();
    for (int p = 0; p < OTL_LANES; p++) begin
      history[p] = '0;
      bits[p] = 0;
      oof[p] = 1;
      candidate[p] = 0;
      candidate_read[p] = 0;
      frame_start[p] = 0;
      fas_run[p] = 0;
      previous_llm[p] = -1;
      previous_mfas[p] = -1;
      oor[p] = 1;
      accepted[p] = -1;
      mismatch_run[p] = 0;
      llm_run[p] = 0;
      mfas_run[p] = 0;
      oollm[p] = 0;
      oomfas[p] = 0;
      anchor_start[p] = 0;
      anchor_llm[p] = 0;
      counted_frames[p] = 0;
      lof_early[p] = '{default: 0};
      lof_late[p] = '{default: 0};
      lor_early[p] = '{default: 0};
      lor_late[p] = '{default: 0};
      oof_level[p] = '{value: 1, previous: 1, changed: 0};
      oor_level[p] = '{value: 1, previous: 1, changed: 0};
      last_decision[p] = -1000000;
      candidates_taken[p] = 0;
      reacquire_notes[p] = 0;
    end
    for (int phy = 0; phy < PHY_LANES; phy++) begin
      idle[phy] = 0;
      stopped_periods[phy] = 0;
    end
    map_valid = 0;
    duplicate = 0;
    lead = 0;
    clear_alignment(0);
    clear_alignment(1);
    for (int view = 0; view < 2; view++) aligned[view] = 0;
    lol_early = '{default: 0};
    lol_late = '{default: 0};
    ool_late_level = '{value: 1, previous: 1, changed: 0};
    ticks_due.delete();
    reset_high_skew();
    period_count = 0;
    second_events = 0;
    started = 0;
    walk_end = 0;
    latch_due = -1;
    for (int slot = 0; slot < ALARM_SLOTS; slot++) begin
      early_view[slot] = 0;
      late_view[slot]  = 0;
      waiting[slot].delete();
    end
    for (int p = 0; p < OTL_LANES; p++) begin
      early_view[slot_of(ALARM_OOF, p)] = 1;
      late_view[slot_of(ALARM_OOF, p)]  = 1;
      early_view[slot_of(ALARM_OOR, p)] = 1;
      late_view[slot_of(ALARM_OOR, p)]  = 1;
    end
    early_view[slot_of(ALARM_OOL, ALARM_BLOCK)] = 1;
    late_view[slot_of(ALARM_OOL, ALARM_BLOCK)]  = 1;
    edges.delete();
    errors.delete();
    latches.delete();
    error_log.delete();
    stop_pulse_offset = OFFSET_UNKNOWN;
  endfunction

  function void clear_alignment(input int view);
    stage[view] = ALIGN_IDLE;
    view_start[view] = 0;
    target[view] = -1;
    for (int l = 0; l < OTL_LANES; l++) begin
      first_chunk[view][l] = -1;
      last_chunk[view][l]  = -1;
    end
  endfunction

  // SIGNAL VIEWS
  function int slot_of(input int sig, input int lane);
    return sig * (OTL_LANES + 1) + lane;
  endfunction

  function bit value_of(input int sig, input int lane);
    return early_view[slot_of(sig, lane)];
  endfunction

  function bit settled(input int sig, input int lane);
    return early_view[slot_of(sig, lane)] == late_view[slot_of(sig, lane)];
  endfunction

  function void set_early(input int sig, input int lane, input bit value, input longint lo);
    int slot = slot_of(sig, lane);
    bdo_otl_alarm_edge item;
    if (early_view[slot] == value) return;
    early_view[slot] = value;

    // The early view returns before the late view left: both edges are optional
    if (late_view[slot] == value && waiting[slot].size() > 0) begin
      bdo_otl_alarm_edge first = waiting[slot].pop_back();
      first.optional = 1;
      first.hi = now + late_cycles;
      first.hi_known = 1;
      item = new();
      item.sig = sig;
      item.lane = lane;
      item.value = value;
      item.cycle = now;
      item.lo = lo;
      item.hi = now + late_cycles;
      item.hi_known = 1;
      item.optional = 1;
      edges.push_back(item);
      return;
    end
    item = new();
    item.sig = sig;
    item.lane = lane;
    item.value = value;
    item.cycle = now;
    item.lo = lo;
    item.hi = 0;
    item.hi_known = 0;
    edges.push_back(item);
    waiting[slot].push_back(item);
  endfunction

  function void set_late(input int sig, input int lane, input bit value, input longint hi);
    int slot = slot_of(sig, lane);
    bdo_otl_alarm_edge item;
    if (late_view[slot] == value) return;
    late_view[slot] = value;
    // The late view alone moves when an input changed right at a tick that
    // the design may or may not have counted. Its edges are then optional.
    if (waiting[slot].size() == 0) begin
      late_only++;
      item = new();
      item.sig = sig;
      item.lane = lane;
      item.value = value;
      item.cycle = now;
      item.lo = now - 2 * tick_cycles - early_cycles;
      item.hi = hi;
      item.hi_known = 1;
      item.optional = 1;
      edges.push_back(item);
      return;
    end
    item = waiting[slot].pop_front();
    item.hi = hi;
    item.hi_known = 1;
  endfunction

  // A decision of the model's own cycle: both views move now
  function void set_signal(input int sig, input int lane, input bit value);
    set_early(sig, lane, value, now - early_cycles);
    set_late(sig, lane, value, now + late_cycles);
  endfunction

  function void set_level(inout alarm_level_t level, input bit value);
    if (level.value == value) return;
    level.previous = level.value;
    level.value = value;
    level.changed = now;
  endfunction

  function bit level_at(input alarm_level_t level, input longint cycle);
    return cycle >= level.changed ? level.value : level.previous;
  endfunction

  // INPUTS
  function void step(input longint cycle, input lane_rx_t [PHY_LANES-1:0] lanes,
                     input bit one_second);
    bit took[OTL_LANES];
    now = cycle;
    if (!started) begin
      started  = 1;
      walk_end = now + COUNTER_WALK_CYCLES - 1;
    end

    // Period tick. Both views tick a few cycles after the model's tick, the
    // early one on the inputs of that cycle and the late one on the inputs as
    // they were before the design's tick could have seen them change. Every
    // period tick is queued, because at a PERIOD of tick_cycles or less the
    // next one comes before the integrations of the last have ticked.
    period_count++;
    if (period_count >= frame_period) begin
      period_count = 0;
      ticks_due.push_back(now + tick_cycles);
    end

    // Lanes
    for (int p = 0; p < OTL_LANES; p++) took[p] = 0;
    for (int phy = 0; phy < PHY_LANES; phy++) begin
      if (lanes[phy].valid) begin
        idle[phy] = 0;
        for (int q = 0; q < PHY_POSITIONS; q++) begin
          take_word(PHY_POSITIONS * phy + q, position_word(lanes[phy].data, q));
          took[PHY_POSITIONS*phy+q] = 1;
        end
      end else begin
        idle[phy]++;
        if (idle[phy] >= longint'(LANE_FRAME_FRAMES) * frame_period) begin
          idle[phy] = 0;
          stopped_periods[phy]++;
          for (int q = 0; q < PHY_POSITIONS; q++) stopped_period(PHY_POSITIONS * phy + q);
        end
      end
    end

    update_block(took);
    while (ticks_due.size() > 0 && ticks_due[0] <= now) begin
      void'(ticks_due.pop_front());
      early_tick();
      late_tick();
    end

    // One-second latch, in the cycle after the strobe or after a running walk
    settle_latches();
    if (latch_due == now) begin
      latch_counts();
      latch_due = -1;
      walk_end  = now + COUNTER_WALK_CYCLES;
    end
    if (one_second && latch_due < 0) latch_due = (now + 1 > walk_end + 1) ? now + 1 : walk_end + 1;
  endfunction

  // LANE BITS
  function logic [31:0] bits_at(input int p, input longint first, input int width);
    longint shift = bits[p] - first - width;
    logic [127:0] shifted = history[p] >> shift;
    return 32'(shifted) & ((33'd1 << width) - 1);
  endfunction

  function void take_word(input int p, input lane_data_t word);
    history[p] = {history[p][127-LANE_WORD_BITS:0], word};
    bits[p] += LANE_WORD_BITS;

    // The candidate lane frame is the previous one of the confirming lane frame
    if (candidate[p] && !candidate_read[p] &&
        frame_start[p] - LANE_FRAME_BITS + DECISION_BIT < bits[p]) begin
      candidate_read[p] = 1;
      previous_llm[p]   = llm_at(p, frame_start[p] - LANE_FRAME_BITS);
      previous_mfas[p]  = mfas_at(p, frame_start[p] - LANE_FRAME_BITS);
    end

    if (!oof[p] || candidate[p]) begin
      if (frame_start[p] + DECISION_BIT < bits[p]) begin
        if (oof[p]) confirm(p);
        else check_frame(p);
      end
      return;
    end
    search(p);
  endfunction

  // Earliest OA1 OA1 OA2 OA2 that ends in this lane word
  function void search(input int p);
    for (longint last = bits[p] - LANE_WORD_BITS; last < bits[p]; last++) begin
      longint first = last - 31;
      if (first < 0) continue;
      if (bits_at(p, first, 32) == LANE_SEARCH_PATTERN) begin
        candidate[p] = 1;
        candidate_read[p] = 0;
        candidates_taken[p]++;
        frame_start[p] = first - FAS_SEARCH_FIRST_BIT + LANE_FRAME_BITS;
        return;
      end
    end
  endfunction

  function bit check_ok(input int p, input longint start);
    return bits_at(p, start + FAS_CHECK_FIRST_BIT, 24) == 32'(LANE_CHECK_PATTERN);
  endfunction

  function int llm_at(input int p, input longint start);
    return int'(bits_at(p, start + LLM_FIRST_BIT, 8));
  endfunction

  function int mfas_at(input int p, input longint start);
    return int'(bits_at(p, start + MFAS_FIRST_BIT, 8) ^ 32'(MFAS_KEY));
  endfunction

  function int number_of(input int llm);
    return (llm >= 0 && llm < int'(LLM_COUNT)) ? llm % OTL_LANES : -1;
  endfunction

  // The previous LLM plus 20, both below 240
  function bit llm_in_sequence(input int previous, input int llm);
    if (previous < 0 || previous >= int'(LLM_COUNT)) return 0;
    if (llm < 0 || llm >= int'(LLM_COUNT)) return 0;
    return llm == (previous + OTL_LANES) % int'(LLM_COUNT);
  endfunction

  // LANE FRAMES
  function void confirm(input int p);
    longint start = frame_start[p];
    int     llm;
    last_decision[p] = now;
    candidate[p] = 0;
    if (!check_ok(p, start)) return;
    llm = llm_at(p, start);
    oof[p] = 0;
    fas_run[p] = 0;
    set_signal(ALARM_OOF, p, 0);
    set_level(oof_level[p], 0);
    recover_number(p, llm, start);
    previous_llm[p]  = llm;
    previous_mfas[p] = mfas_at(p, start);
    frame_start[p]   = start + LANE_FRAME_BITS;
  endfunction

  // In OOR, a lane frame whose LLM follows the previous one accepts its number
  function void recover_number(input int p, input int llm, input longint start);
    int number = number_of(llm);
    if (!oor[p] || !llm_in_sequence(previous_llm[p], llm)) return;
    oor[p] = 0;
    accepted[p] = number;
    mismatch_run[p] = 0;
    anchor_start[p] = start;
    anchor_llm[p] = llm;
    set_signal(ALARM_OOR, p, 0);
    set_level(oor_level[p], 0);
  endfunction

  // The flywheel steps 20 for every lane frame of words received since the
  // accepting lane frame, and a stopped period adds no words
  function int flywheel_llm(input int p, input longint start);
    longint frames = (start - anchor_start[p]) / LANE_FRAME_BITS;
    return int'((longint'(anchor_llm[p]) + longint'(OTL_LANES) * frames) % LLM_COUNT);
  endfunction

  function void check_frame(input int p);
    longint start = frame_start[p];
    bit     fas_error;
    bit     llm_error;
    bit     mfas_error;
    int     llm;
    int     mfas;
    bit     was_oor = oor[p];
    last_decision[p] = now;
    llm = llm_at(p, start);
    mfas = mfas_at(p, start);
    fas_error = !check_ok(p, start);
    llm_error = !llm_in_sequence(previous_llm[p], llm);
    mfas_error = previous_mfas[p] < 0 || mfas != (previous_mfas[p] + OTL_LANES) % 256;
    counted_frames[p]++;
    counted_frame(p, fas_error, llm_error, mfas_error, llm != flywheel_llm(p, start), 0);

    // The lane frame that withdraws a number does not accept one
    if (!oof[p] && was_oor) recover_number(p, llm, start);
    previous_llm[p]  = llm;
    previous_mfas[p] = mfas;
    frame_start[p]   = start + LANE_FRAME_BITS;
    if (oof[p]) note_shifted_fas(p);
  endfunction

  // A stopped period keeps the flywheel and the previous LLM and MFAS
  function void stopped_period(input int p);
    last_decision[p] = now;
    if (!oof[p]) counted_frame(p, 1, 1, 1, 1, 1);
    else candidate[p] = 0;
  endfunction

  // A counted lane frame (the lane was IF before its check)
  function void counted_frame(input int p, input bit fas_error, input bit llm_error,
                              input bit mfas_error, input bit off_flywheel, input bit stopped);
    if (fas_error) add_error(p, LANE_ERROR_FAS, stopped);
    if (llm_error) add_error(p, LANE_ERROR_LLM, stopped);
    if (mfas_error) add_error(p, LANE_ERROR_MFAS, stopped);

    // OOLLM and OOMFAS
    if (llm_error) begin
      llm_run[p]++;
      if (llm_run[p] >= int'(BAD_LANE_FRAMES)) oollm[p] = 1;
    end else begin
      llm_run[p] = 0;
      oollm[p]   = 0;
    end
    if (mfas_error) begin
      mfas_run[p]++;
      if (mfas_run[p] >= int'(BAD_LANE_FRAMES)) oomfas[p] = 1;
    end else begin
      mfas_run[p] = 0;
      oomfas[p]   = 0;
    end
    set_signal(ALARM_OOLLM, p, oollm[p]);
    set_signal(ALARM_OOMFAS, p, oomfas[p]);

    // LLM against the flywheel in IR
    if (!oor[p]) begin
      if (off_flywheel) begin
        mismatch_run[p]++;
        if (mismatch_run[p] >= int'(BAD_LANE_FRAMES)) withdraw_number(p);
      end else mismatch_run[p] = 0;
    end

    // Frame alignment
    if (fas_error) begin
      fas_run[p]++;
      if (fas_run[p] >= int'(BAD_LANE_FRAMES)) begin
        oof[p] = 1;
        candidate[p] = 0;
        set_signal(ALARM_OOF, p, 1);
        set_level(oof_level[p], 1);
        withdraw_number(p);
      end
    end else fas_run[p] = 0;
  endfunction

  function void withdraw_number(input int p);
    mismatch_run[p] = 0;
    if (oor[p]) return;
    oor[p] = 1;
    accepted[p] = -1;
    set_signal(ALARM_OOR, p, 1);
    set_level(oor_level[p], 1);
  endfunction

  // The search resumes with the next lane word, so a FAS pattern that ends
  // before it (a slip by one bit) is missed. A design that decides the FAS
  // with the word of its last check bit, before the MFAS, would still take a
  // pattern that ends after that word.
  function void note_shifted_fas(input int p);
    longint check_last = frame_start[p] - LANE_FRAME_BITS + FAS_CHECK_FIRST_BIT + 23;
    longint next_word = (check_last / LANE_WORD_BITS + 1) * LANE_WORD_BITS;
    for (longint last = next_word; last < bits[p]; last++) begin
      longint first = last - 31;
      if (bits_at(p, first, 32) == LANE_SEARCH_PATTERN) reacquire_notes[p]++;
    end
  endfunction

  function void add_error(input int p, input int kind, input bit stopped);
    errors.push_back('{lane: p, kind: kind, cycle: now, stopped: stopped});
    error_log.push_back('{lane: p, kind: kind, cycle: now, stopped: stopped});
    second_events++;
  endfunction

  // COUNTERS
  // A latch takes the error pulses after the latch cycle before it, up to and
  // including its own. The cycle of a pulse is known to the window that the
  // checker allows, or exactly for a stopped period once its offset is known.
  // A latch is settled once every error that may pulse by its cycle is decided.
  function void latch_counts();
    lane_count_latch_t item;
    item.cycle   = now;
    item.settled = 0;
    item.exact   = 0;
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
      item.count[p][k]  = 0;
      item.errors[p][k] = 0;
    end
    latches.push_back(item);
  endfunction

  function void pulse_window(input lane_error_event_t item, output longint lo, output longint hi,
                             output longint nominal);
    if (item.stopped && stop_pulse_offset != OFFSET_UNKNOWN) begin
      nominal = item.cycle + stop_pulse_offset;
      lo = nominal;
      hi = nominal;
    end else begin
      nominal = item.cycle;
      lo = item.cycle - early_cycles;
      hi = item.cycle + late_cycles;
    end
  endfunction

  function void settle_latches();
    int unsigned limit = (32'd1 << count_bits) - 1;
    for (int i = 0; i < latches.size(); i++) begin
      longint from;
      if (latches[i].settled || now <= latches[i].cycle + early_cycles) continue;
      from = i > 0 ? latches[i-1].cycle : -64'sh7FFF_FFFF;
      latches[i].exact = 1;
      foreach (error_log[e]) begin
        longint lo;
        longint hi;
        longint nominal;
        pulse_window(error_log[e], lo, hi, nominal);
        if ((lo <= from && hi > from) || (lo <= latches[i].cycle && hi > latches[i].cycle))
          latches[i].exact = 0;
        if (nominal > from && nominal <= latches[i].cycle) begin
          int p = error_log[e].lane;
          int k = error_log[e].kind;
          latches[i].errors[p][k]++;
          if (latches[i].count[p][k] < int'(limit)) latches[i].count[p][k]++;
        end
      end
      latches[i].settled = 1;
    end

    // Keep the errors that may still pulse after the last settled latch
    if (latches.size() > 0 && latches[$].settled)
      while (error_log.size() > 0 && error_log[0].cycle + late_cycles < latches[$].cycle)
      void'(error_log.pop_front());
  endfunction

  // Cycles until the next lane frame decision or stopped period, at least
  function longint quiet_ahead();
    longint nearest = 64'h7FFF_FFFF;
    for (int p = 0; p < OTL_LANES; p++) begin
      if (!oof[p] || candidate[p]) begin
        longint words = (frame_start[p] + DECISION_BIT - bits[p]) / LANE_WORD_BITS;
        if (words < nearest) nearest = words;
      end
    end
    for (int phy = 0; phy < PHY_LANES; phy++)
    if (idle[phy] > 0) begin
      longint left = longint'(LANE_FRAME_FRAMES) * frame_period - idle[phy];
      if (left < nearest) nearest = left;
    end
    return nearest;
  endfunction

  // A strobe now latches the same counts in the design and the model
  function bit strobe_safe();
    for (int p = 0; p < OTL_LANES; p++) if (now - last_decision[p] < late_cycles) return 0;
    return quiet_ahead() > early_cycles + 4;
  endfunction

  // TIMERS
  function void timer_tick(inout alarm_timer_t timer, input bit defect, input int unsigned limit);
    if (defect) begin
      if (timer.bad < TIMER_LIMIT) timer.bad++;
      timer.good = 0;
      if (timer.bad >= int'(limit)) timer.declared = 1;
    end else begin
      if (timer.good < TIMER_LIMIT) timer.good++;
      if (timer.good >= int'(limit)) begin
        timer.bad = 0;
        timer.declared = 0;
      end
    end
  endfunction

  // Edge as early as the design's tick may come
  function void early_tick();
    longint lo = now - 2 * tick_cycles - early_cycles;
    for (int p = 0; p < OTL_LANES; p++) begin
      timer_tick(lof_early[p], oof[p], lof_periods);
      timer_tick(lor_early[p], oor[p], lor_periods);
      set_early(ALARM_LOF, p, lof_early[p].declared, lo);
      set_early(ALARM_LOR, p, lor_early[p].declared, lo);
    end
    timer_tick(lol_early, early_view[slot_of(ALARM_OOL, ALARM_BLOCK)], lol_periods);
    update_lol(lo, now + late_cycles);
  endfunction

  // Inputs as they were before the design could have seen them change
  function void late_tick();
    longint seen = now - 2 * tick_cycles - late_cycles;
    longint hi = now + late_cycles;
    for (int p = 0; p < OTL_LANES; p++) begin
      timer_tick(lof_late[p], level_at(oof_level[p], seen), lof_periods);
      timer_tick(lor_late[p], level_at(oor_level[p], seen), lor_periods);
      set_late(ALARM_LOF, p, lof_late[p].declared, hi);
      set_late(ALARM_LOR, p, lor_late[p].declared, hi);
    end
    timer_tick(lol_late, level_at(ool_late_level, seen), lol_periods);
    update_lol(now - early_cycles, hi);
  endfunction

  function void update_lol(input longint lo, input longint hi);
    bit any_oollm = 0;
    for (int p = 0; p < OTL_LANES; p++) any_oollm |= oollm[p];
    set_early(ALARM_LOL, ALARM_BLOCK, duplicate || any_oollm || lol_early.declared, lo);
    set_late(ALARM_LOL, ALARM_BLOCK, duplicate || any_oollm || lol_late.declared, hi);
  endfunction

  // BLOCK
  function void update_block(input bit took[OTL_LANES]);
    bit valid = 1;
    bit dup = 0;
    bit used[OTL_LANES];
    for (int l = 0; l < OTL_LANES; l++) used[l] = 0;
    for (int p = 0; p < OTL_LANES; p++) begin
      if (oof[p] || oor[p]) valid = 0;
      else if (used[accepted[p]]) dup = 1;
      else used[accepted[p]] = 1;
    end
    valid = valid && !dup;
    duplicate = dup;
    set_signal(ALARM_DUPLICATE, ALARM_BLOCK, dup);
    set_signal(ALARM_MAP_VALID, ALARM_BLOCK, valid);

    // Map changes
    if (map_valid && !valid) lose_alignment(0, 1);
    if (!map_valid && valid) begin
      for (int l = 0; l < OTL_LANES; l++) begin
        written[l] = -1;
        chunk_first_cycle[l] = -1;
      end
      start_alignment(0, now);
      start_alignment(1, now + start_cycles);
    end
    map_valid = valid;

    // Routing
    if (map_valid) for (int p = 0; p < OTL_LANES; p++) if (took[p]) route(p);
    update_lead();

    // Overwrite of an unread chunk
    if (map_valid) begin
      if (aligned[0] && lead > capacity_low) lose_alignment(0, 0);
      if (aligned[1] && lead > capacity_high) lose_alignment(1, 0);
    end
    for (int view = 0; view < 2; view++) restart_if_passed(view);

    update_lol(now - early_cycles, now + late_cycles);
    update_high_skew();
  endfunction

  function void start_alignment(input int view, input longint from);
    clear_alignment(view);
    stage[view] = ALIGN_WAITING;
    view_start[view] = from;
  endfunction

  // A lost map ends both views now. An overwrite ends one view and starts it again.
  function void lose_alignment(input int view, input bit map_lost);
    for (int v = 0; v < 2; v++) begin
      if (!map_lost && v != view) continue;
      if (aligned[v]) begin
        aligned[v] = 0;
        if (v == 0) set_early(ALARM_OOL, ALARM_BLOCK, 1, now - early_cycles);
        else set_late(ALARM_OOL, ALARM_BLOCK, 1, now + late_cycles);
        if (v == 1) set_level(ool_late_level, 1);
      end
      if (map_lost) clear_alignment(v);
      else start_alignment(v, now);
    end
  endfunction

  function void route(input int p);
    longint index = (bits[p] - anchor_start[p]) / LANE_WORD_BITS - 1;
    longint word;
    int     lane = accepted[p];
    if (index < 0) return;
    word = (longint'(anchor_llm[p]) * FRAME_ROW_WORDS + index) % BLOCK_WORD_COUNT;
    written[lane] = word;
    if (index % CHUNK_WORDS == 0) chunk_first_cycle[lane] = now;
    if (index % CHUNK_WORDS == CHUNK_WORDS - 1 && chunk_first_cycle[lane] >= 0) begin
      note_chunk(lane, word - (CHUNK_WORDS - 1));
      for (int view = 0; view < 2; view++)
      chunk_written(view, lane, word - (CHUNK_WORDS - 1), chunk_first_cycle[lane]);
    end
  endfunction

  // The early view takes every chunk finished from its start, the late view
  // only chunks begun after its start.
  function void chunk_written(input int view, input int lane, input longint chunk,
                              input longint begun);
    int have = 0;
    bit done = 1;
    if (stage[view] != ALIGN_WAITING) return;
    if (view == 0 ? now < view_start[view] : begun < view_start[view]) return;
    if (chunk < 0) chunk += BLOCK_WORD_COUNT;
    if (first_chunk[view][lane] < 0) first_chunk[view][lane] = chunk;
    last_chunk[view][lane] = chunk;

    // Common start row: the first frame boundary at or after the most advanced first chunk
    if (target[view] < 0) begin
      longint leading = -1;
      for (int l = 0; l < OTL_LANES; l++) begin
        if (first_chunk[view][l] < 0) return;
        if (leading < 0 || word_distance(first_chunk[view][l], leading) > 0)
          leading = first_chunk[view][l];
      end
      target[view] = ((leading + FRAME_ROW_WORDS - 1) / FRAME_ROW_WORDS) * FRAME_ROW_WORDS;
      target[view] = target[view] % BLOCK_WORD_COUNT;
    end

    for (int l = 0; l < OTL_LANES; l++) begin
      if (last_chunk[view][l] < 0 || word_distance(last_chunk[view][l], target[view]) < 0) begin
        done = 0;
        break;
      end
    end
    if (!done) return;
    stage[view] = ALIGN_DONE;
    aligned[view] = 1;
    aligned_cycle[view] = now;
    if (view == 0) set_early(ALARM_OOL, ALARM_BLOCK, 0, now - early_cycles);
    else begin
      set_late(ALARM_OOL, ALARM_BLOCK, 0, now + late_cycles);
      set_level(ool_late_level, 0);
    end
  endfunction

  // A lane that passed the start row by more than the capacity restarts the
  // search. The early view restarts as late as the design may.
  function void restart_if_passed(input int view);
    longint limit = view == 0 ? capacity_high : capacity_low;
    if (stage[view] != ALIGN_WAITING || target[view] < 0) return;
    for (int l = 0; l < OTL_LANES; l++)
    if (written[l] >= 0 && word_distance(written[l], target[view]) > limit) begin
      start_alignment(view, now);
      return;
    end
  endfunction

  function void update_lead();
    longint least = -1;
    longint most = -1;
    lead = 0;
    if (!map_valid) return;
    for (int l = 0; l < OTL_LANES; l++) if (written[l] < 0) return;
    for (int l = 0; l < OTL_LANES; l++) begin
      if (least < 0 || word_distance(written[l], least) < 0) least = written[l];
      if (most < 0 || word_distance(written[l], most) > 0) most = written[l];
    end
    lead = word_distance(most, least);
  endfunction

  // Skew of a logical lane against the least advanced lane, in lane words
  function longint skew_of(input int lane);
    longint least = -1;
    if (!map_valid || written[lane] < 0) return -1;
    for (int l = 0; l < OTL_LANES; l++) begin
      if (written[l] < 0) return -1;
      if (least < 0 || word_distance(written[l], least) < 0) least = written[l];
    end
    return word_distance(written[lane], least);
  endfunction

  // HIGH SKEW
  // At a tick while aligned, high skew is set when some reading since the
  // tick before was above HIGH_SKEW, cleared when every reading was at most
  // one chunk below it (zero for a threshold below one chunk), and held
  // otherwise. Cycles out of alignment are not collected, and leaving
  // alignment clears at once. The readings are kept for every slot phase and
  // the outcome is taken over every phase and window, so a tick whose cases
  // disagree gives an optional edge. Such ticks are rare, because a reading
  // swings through its chunk step many times a period in every phase. They
  // come from readings near the window ends, compares near a threshold write
  // and the odd reading of one chunk more that only some phases give.
  // The status bit may change from the earliest design tick the checker
  // allows to a few register stages after the latest.

  function void reset_high_skew();
    for (int phase = 0; phase < SKEW_PHASES; phase++) begin
      for (int l = 0; l < OTL_LANES; l++) begin
        slot_written[phase][l] = -1;
        slot_held[phase][l] = -1;
        slot_due[phase][l] = -1;
      end
      for (int i = 0; i < SKEW_HISTORY; i++) reading[phase][i] = -1;
    end
    for (int i = 0; i < SKEW_HISTORY; i++) begin
      views_aligned[i] = 0;
      threshold_at[i]  = high_skew_words;
    end
    high_skew_value = 0;
    high_skew_open = null;
    high_skew_open_tick = 0;
    aligned_before = '{0, 0};
    loss_due = 0;
    loss_cycle = 0;
    skew_tick = -1;
    skew_tick_before = -1;
    skew_origins.delete();
    skew_previous.delete();
    period_most = -1;
    period_least = -1;
    period_most_low = -1;
    high_skew_ticks = 0;
    high_skew_unsure = 0;
    high_skew_certain = 0;
    high_skew_optional = 0;
    high_skew_taken = 0;
  endfunction

  // A chunk finished now waits for the slot of its group in every phase
  function void note_chunk(input int lane, input longint chunk);
    if (chunk < 0) chunk += BLOCK_WORD_COUNT;
    for (int phase = 0; phase < SKEW_PHASES; phase++) begin
      if (slot_due[phase][lane] >= 0) slot_written[phase][lane] = slot_held[phase][lane];
      slot_held[phase][lane] = chunk;
      slot_due[phase][lane]  = slot_cycle(now, lane, phase);
    end
  endfunction

  // First cycle from `cycle` on in which the group of `lane` owns the write ports
  function longint slot_cycle(input longint cycle, input int lane, input int phase);
    longint wait_cycles = (longint'(lane / PHY_POSITIONS + phase) - cycle) % SKEW_PHASES;
    if (wait_cycles < 0) wait_cycles += SKEW_PHASES;
    return cycle + wait_cycles;
  endfunction

  function int history_index(input longint cycle);
    longint index = cycle % SKEW_HISTORY;
    return int'(index < 0 ? index + SKEW_HISTORY : index);
  endfunction

  // Chunk writes due now, and the largest lane skew of this cycle in every phase
  function void record_readings();
    int index = history_index(now);
    views_aligned[index] = int'(aligned[0]) + int'(aligned[1]);
    threshold_at[index]  = high_skew_words;
    for (int phase = 0; phase < SKEW_PHASES; phase++) begin
      longint least = 0;
      longint most = 0;
      bit known = map_valid;
      for (int l = 0; l < OTL_LANES; l++) begin
        if (!map_valid) begin
          slot_written[phase][l] = -1;
          slot_due[phase][l] = -1;
        end
        if (slot_due[phase][l] >= 0 && slot_due[phase][l] <= now) begin
          slot_written[phase][l] = slot_held[phase][l];
          slot_due[phase][l] = -1;
        end
        if (slot_written[phase][l] < 0) known = 0;
      end
      reading[phase][index] = -1;
      if (!known) continue;
      for (int l = 1; l < OTL_LANES; l++) begin
        longint distance = word_distance(slot_written[phase][l], slot_written[phase][0]);
        if (distance < least) least = distance;
        if (distance > most) most = distance;
      end
      reading[phase][index] = int'(most - least);
    end
  endfunction

  function int views_at(input longint cycle);
    if (cycle < 0 || cycle <= now - SKEW_HISTORY) return 0;
    return views_aligned[history_index(cycle)];
  endfunction

  function int unsigned clear_level(input int unsigned threshold);
    return threshold >= CHUNK_WORDS ? threshold - CHUNK_WORDS : 0;
  endfunction

  function void high_skew_edge(input bit value, input longint lo, input longint hi,
                               input bit optional, input bit from_tick);
    int slot = slot_of(ALARM_HIGH_SKEW, ALARM_BLOCK);
    bdo_otl_alarm_edge item = new();
    item.sig = ALARM_HIGH_SKEW;
    item.lane = ALARM_BLOCK;
    item.value = value;
    item.cycle = now;
    item.lo = lo;
    item.hi = hi;
    item.hi_known = 1;
    item.optional = optional;
    edges.push_back(item);
    high_skew_open = item;
    high_skew_open_tick = from_tick;
    early_view[slot] = value;
    late_view[slot] = high_skew_value;
    if (optional) high_skew_optional++;
    else high_skew_certain++;
  endfunction

  // The open edge is settled once the design has shown it or its window has passed
  function void settle_high_skew();
    int slot = slot_of(ALARM_HIGH_SKEW, ALARM_BLOCK);
    bit taken;
    if (high_skew_open == null) return;
    taken = high_skew_open.seen >= 0;
    if (!taken && now <= high_skew_open.hi) return;
    if (taken) high_skew_value = high_skew_open.value;
    if (taken && high_skew_open.optional) high_skew_taken++;
    early_view[slot] = high_skew_value;
    late_view[slot]  = high_skew_value;
    high_skew_open   = null;
  endfunction

  function void update_high_skew();
    record_readings();
    for (int view = 0; view < 2; view++) begin
      if (aligned_before[view] && !aligned[view]) begin
        if (!loss_due) loss_cycle = now;
        loss_due = 1;
      end
      aligned_before[view] = aligned[view];
    end

    // The decision waits until a threshold written up to the latest design tick is known
    settle_high_skew();
    if (period_count == 0) begin
      skew_tick_before = skew_tick >= 0 ? skew_tick : now - frame_period;
      skew_tick = now;
      skew_origins.push_back(skew_tick);
      skew_previous.push_back(skew_tick_before);
    end
    while (skew_origins.size() > 0 && now >= skew_origins[0] + SKEW_DECIDE_CYCLES)
      high_skew_tick(skew_origins.pop_front(), skew_previous.pop_front());

    // Leaving alignment clears, optional while the other view is still aligned
    if (high_skew_open != null && !high_skew_open_tick && high_skew_open.optional &&
        !aligned[0] && !aligned[1]) begin
      high_skew_open.optional = 0;
      high_skew_open.hi = now + late_cycles;
      high_skew_optional--;
      high_skew_certain++;
    end
    if (loss_due && high_skew_open == null) begin
      loss_due = 0;
      if (high_skew_value)
        high_skew_edge(0, loss_cycle - early_cycles, now + late_cycles, aligned[0] || aligned[1],
                       0);
    end
  endfunction

  // Decision of the tick at `origin` on the cycles since the tick at `previous`
  function void high_skew_tick(input longint origin, input longint previous);
    longint first = previous + SKEW_END_FIRST + 1 - SKEW_LENGTH_SLACK;
    longint last = origin + SKEW_END_LAST;
    longint margin = late_cycles + tick_cycles;
    longint threshold_last = now;
    int count = int'(last - first + 1);
    int both_before[];  // cycles aligned in both views, and in either, before each cycle
    int either_before[];
    longint span_first = first - margin;
    longint span_last = last + margin > now ? now : last + margin;
    bit counted_certain[];
    bit counted_possible[];
    int unsigned threshold_high[];
    int unsigned threshold_low[];
    bit fixed_threshold = 1;
    bit possible[2] = '{0, 0};
    longint since = aligned_cycle[0] > aligned_cycle[1] ? aligned_cycle[0] : aligned_cycle[1];
    if (!aligned[0] && !aligned[1]) return;
    if (high_skew_open != null) return;
    high_skew_ticks++;

    // A cycle counts for certain when both views were aligned around it
    both_before = new[span_last - span_first + 2];
    either_before = new[span_last - span_first + 2];
    both_before[0] = 0;
    either_before[0] = 0;
    for (longint c = span_first; c <= span_last; c++) begin
      int i = int'(c - span_first);
      both_before[i+1]   = both_before[i] + (views_at(c) == 2);
      either_before[i+1] = either_before[i] + (views_at(c) > 0);
    end
    counted_certain  = new[count];
    counted_possible = new[count];
    for (int i = 0; i < count; i++) begin
      longint c = first + i;
      int lo = int'((c - margin < span_first ? span_first : c - margin) - span_first);
      int hi = int'((c + margin > span_last ? span_last : c + margin) - span_first);
      counted_certain[i]  = both_before[hi+1] - both_before[lo] == hi - lo + 1;
      counted_possible[i] = either_before[hi+1] > either_before[lo];
    end

    // A compare close to a threshold write may use either value
    for (longint c = first - SKEW_THRESHOLD_BEFORE; c <= threshold_last; c++)
    if (threshold_at[history_index(c)] != threshold_at[history_index(first)]) fixed_threshold = 0;
    threshold_high = new[count];
    threshold_low  = new[count];
    for (int i = 0; i < count; i++) begin
      longint c = first + i;
      longint to = c + SKEW_THRESHOLD_AFTER;
      if (to > threshold_last) to = threshold_last;
      threshold_high[i] = threshold_at[history_index(c)];
      threshold_low[i]  = threshold_high[i];
      if (fixed_threshold) continue;
      for (longint t = c - SKEW_THRESHOLD_BEFORE; t <= to; t++) begin
        int unsigned value = threshold_at[history_index(t)];
        if (value > threshold_high[i]) threshold_high[i] = value;
        if (value < threshold_low[i]) threshold_low[i] = value;
      end
    end

    period_most = -1;
    period_least = -1;
    period_most_low = -1;
    for (int phase = 0; phase < SKEW_PHASES; phase++) begin
      int phase_most = -1;
      int above_certain[];  // flagged cycles before each collected cycle
      int above_possible[];
      int over_certain[];
      int over_possible[];
      above_certain = new[count + 1];
      above_possible = new[count + 1];
      over_certain = new[count + 1];
      over_possible = new[count + 1];
      above_certain[0] = 0;
      above_possible[0] = 0;
      over_certain[0] = 0;
      over_possible[0] = 0;
      for (int i = 0; i < count; i++) begin
        longint c = first + i;
        int value = c < 0 ? -1 : reading[phase][history_index(c)];
        bit certain = counted_certain[i] && value >= 0;
        bit maybe = counted_possible[i] && value >= 0;
        above_certain[i+1] = above_certain[i] + (certain && value > int'(threshold_high[i]));
        above_possible[i+1] = above_possible[i] + (maybe && value > int'(threshold_low[i]));
        over_certain[i+1] = over_certain[i] +
            (certain && value > int'(clear_level(threshold_high[i])));
        over_possible[i+1] = over_possible[i] +
            (maybe && value > int'(clear_level(threshold_low[i])));
        if (certain && c >= previous + SKEW_END_LAST + 1 + SKEW_LENGTH_SLACK &&
            c <= origin + SKEW_END_FIRST) begin
          if (value > phase_most) phase_most = value;
          if (period_least < 0 || value < period_least) period_least = value;
        end
      end
      if (phase_most > period_most) period_most = phase_most;
      if (period_most_low < 0 || phase_most < period_most_low) period_most_low = phase_most;

      // Every window: its end against the tick and its length against the period
      for (int ending = SKEW_END_FIRST; ending <= SKEW_END_LAST; ending++)
      for (int slack = -SKEW_LENGTH_SLACK; slack <= SKEW_LENGTH_SLACK; slack++) begin
        int lo = int'(previous + ending + 1 + slack - first);
        int hi = int'(origin + ending - first);
        bit above = above_certain[hi+1] > above_certain[lo];
        bit over_clear = over_certain[hi+1] > over_certain[lo];
        if (above_possible[hi+1] > above_possible[lo]) possible[1] = 1;
        if (!over_clear) possible[0] = 1;
        if (!above && over_possible[hi+1] > over_possible[lo]) possible[high_skew_value] = 1;
      end
    end

    // The design may not have been aligned at its tick yet
    if (!high_skew_value && !(aligned[0] && aligned[1] && origin - since > margin)) possible[0] = 1;
    if (possible[0] && possible[1]) high_skew_unsure++;
    if (!possible[!high_skew_value]) return;
    high_skew_edge(!high_skew_value, origin - tick_cycles,
                   origin + tick_cycles + 1 + SKEW_STATUS_CYCLES, possible[high_skew_value], 1);
  endfunction

  // QUERIES FOR THE TESTS
  function bit all_in_recovery();
    for (int p = 0; p < OTL_LANES; p++) if (oof[p] || oor[p]) return 0;
    return 1;
  endfunction

  function bit block_aligned();
    return aligned[0] && aligned[1];
  endfunction

  function bit lol();
    return early_view[slot_of(ALARM_LOL, ALARM_BLOCK)];
  endfunction

  function bit high_skew();
    return early_view[slot_of(ALARM_HIGH_SKEW, ALARM_BLOCK)];
  endfunction

  function bit lane_alarm(input int sig, input int p);
    return early_view[slot_of(sig, p)];
  endfunction

  // Every view of every signal agrees: no edge is still on its way
  function bit quiet();
    for (int slot = 0; slot < ALARM_SLOTS; slot++)
    if (early_view[slot] != late_view[slot]) return 0;
    return 1;
  endfunction

  function int position_of_lane(input int lane);
    for (int p = 0; p < OTL_LANES; p++) if (!oor[p] && accepted[p] == lane) return p;
    return -1;
  endfunction

endclass

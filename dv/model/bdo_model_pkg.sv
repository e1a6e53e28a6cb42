// Frame-level reference model of the receive path, written from the specification.
//
// The model is fed once per clock cycle with what the line, the FEC neighbour
// and the strobe present in that cycle, and it appends its predictions to
// queues that the scoreboard drains:
//
//   model.reset()                      reset state, as after rst_n
//   model.fec_event(corrected, unc)    a FEC sideband event in this cycle
//   model.strobe()                     one_second in this cycle
//   model.step(cycle, valid, word)     the line word of this cycle, last call
//
//   edges        defect edges (OOF, dLOF, OOM, dLOM), stamped with the cycle of
//                the line word that decides them
//   client_words one expected client word per accepted line word
//   frames       one record per frame boundary (MFAS, BIP of frame N-2, flags)
//   fec_latches  latched FEC values at each latching frame or pass
//   count_latches latched near-end and far-end counts of every trail, taken
//                from frames whose trail mode (trail_mode[]) is not off
//
// Trail defects, counters, channels and the transmit direction are added by
// extending bdo_rx_model (the frame hook frame_started() and the per-row hook
// row_started() are the extension points).

package bdo_model_pkg;

  import bdo_pkg::*;

  localparam int unsigned FRAME_BYTES = FRAME_WORDS * WORD_BYTES;
  localparam int unsigned ROW_BYTES = ROW_WORDS * WORD_BYTES;
  localparam int unsigned IDLE_FRAME_CYCLES = 467;
  localparam longint PASS_CYCLES = 1024;
  localparam longint SERVICE_BOUND_CYCLES = 69;  // latest slot start after its row's capture
  localparam int unsigned FAS_CHECK_FAILS = 5;
  localparam int unsigned MFAS_CHECK_FAILS = 5;
  localparam longint EDGE_GUARD_CYCLES = 64;

  typedef logic [7:0] frame_t[FRAME_BYTES];
  typedef logic [7:0] lanes_t[WORD_BYTES];

  // SIGNAL IDS
  typedef enum int {
    SIG_OOF = 0,
    SIG_LOF = 1,
    SIG_OOM = 2,
    SIG_LOM = 3
  } align_sig_e;

  function automatic string align_sig_name(input int sig);
    case (sig)
      SIG_OOF: return "OOF";
      SIG_LOF: return "dLOF";
      SIG_OOM: return "OOM";
      default: return "dLOM";
    endcase
  endfunction

  // KEYSTREAM
  // Byte i of the frame is XORed with keystream[i]. The sequence follows
  // a(n) = a(n-1) ^ a(n-3) ^ a(n-12) ^ a(n-16) from sixteen ones, first bit at
  // the MSB of MFAS.
  class bdo_keystream;
    static logic [7:0] table_bytes[FRAME_BYTES];
    static bit built = 0;

    static function void build();
      bit history[$];
      if (built) return;
      for (int i = 0; i < FAS_BYTES; i++) table_bytes[i] = 8'h00;
      for (int n = 0; n < 16; n++) history.push_back(1'b1);
      for (int i = FAS_BYTES; i < FRAME_BYTES; i++) begin
        logic [7:0] value;
        for (int b = 0; b < 8; b++) begin
          int n = (i - FAS_BYTES) * 8 + b;
          bit next_bit;
          if (n >= 16) begin
            next_bit = history[n-1] ^ history[n-3] ^ history[n-12] ^ history[n-16];
            history.push_back(next_bit);
          end
          value[7-b] = history[n];
        end
        table_bytes[i] = value;
      end
      built = 1;
    endfunction

    static function logic [7:0] at(input int unsigned index);
      build();
      return table_bytes[index];
    endfunction
  endclass

  // WORD HELPERS
  function automatic logic [7:0] lane_of(input word_t word, input int unsigned lane);
    return word[WORD_BITS-1-8*lane-:8];
  endfunction

  function automatic word_t word_of(input lanes_t lanes);
    word_t word;
    for (int b = 0; b < WORD_BYTES; b++) word[WORD_BITS-1-8*b-:8] = lanes[b];
    return word;
  endfunction

  // Column (1-based) of frame byte index within its row
  function automatic bit in_opu(input int unsigned byte_index);
    int unsigned column = (byte_index % ROW_BYTES) + 1;
    return column >= 15 && column <= 3824;
  endfunction

  function automatic bit in_odu_ais_area(input int unsigned byte_index);
    int unsigned row = byte_index / ROW_BYTES;
    int unsigned column = (byte_index % ROW_BYTES) + 1;
    if (in_opu(byte_index)) return 1'b1;
    return row >= 1 && column <= 14 && !(row == ROW_FTFL && column == COL_FTFL);
  endfunction

  function automatic int unsigned popcount8(input logic [7:0] value);
    int unsigned count = 0;
    for (int b = 0; b < 8; b++) count += int'(value[b]);
    return count;
  endfunction

  // PREDICTION RECORDS
  typedef struct {
    int     sig;
    bit     value;
    longint cycle;
  } edge_t;

  typedef struct {
    longint cycle;              // edge that samples the line word
    word_t  data;
    bit     sof;
    int     row;
    int     word;
    bit     check_markers;
    bit     check_data;
    bit     ais;                // data carries ODU-AIS
    bit     signal_fail;
    bit     check_signal_fail;
    bit     oof;
    bit     candidate_word;
    int     position;
  } client_word_t;

  class bdo_frame_record;
    longint       cycle;
    mfas_t        mfas;
    bit           overhead;
    bit           accept;
    bit           accept_known;
    bit           mfas_known;  // the flywheel follows the line only in IM
    bit           latch;
    logic   [7:0] bip;  // computed over frame N-2
    bit           bip_valid;
    logic   [7:0] rx_bip                                                  [MAX_TRAILS];
    int           near_end                                                [MAX_TRAILS];
  endclass

  typedef struct {
    longint cycle;
    longint near_end[MAX_TRAILS];
    longint far_end[MAX_TRAILS];
    bit     valid;                 // every frame of the period had a usable BIP
  } count_latch_t;

  typedef struct {
    longint      cycle;
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    bit          pass;           // latched by a pass without a frame
  } fec_latch_t;

  // RECEIVE MODEL
  class bdo_rx_model;

    bdo_cfg_t cfg;
    int unsigned lof_frames = LOF_FRAMES_3MS;
    int unsigned lom_frames = LOF_FRAMES_3MS;
    logic [MAX_TCM-1:0] tcm_remove = '0;
    bit check_signal_fail_clear = 1;

    // outputs
    edge_t edges[$];
    client_word_t client_words[$];
    bdo_frame_record frames[$];
    fec_latch_t fec_latches[$];
    count_latch_t count_latches[$];
    trail_mode_e trail_mode[MAX_TRAILS];

    // defects
    bit oof;
    bit lof;
    bit oom;
    bit lom;

    // frame alignment
    lanes_t previous_word;
    bit have_previous;
    int position;  // frame start in the 80-byte window, 1 to 40
    bit aligned_once;
    bit candidate;
    int fword;
    bit fword_running;
    int fas_fails;
    int idle_cycles;
    int idle_frames;
    int oof_frames;
    int if_frames;
    bit candidate_word;
    int candidates;
    int candidate_failures;

    // multiframe alignment
    mfas_t mfas_counter;
    int mfas_fails;
    int previous_mfas;  // -1 when the previous frame gave no value
    int oom_frames;
    int im_frames;
    bit im_changed;

    // BIP
    logic [7:0] bip_running;
    bit running_complete;
    logic [7:0] bip_history[2];  // [0] frame N-1, [1] frame N-2
    bit bip_history_valid[2];

    // frame record under construction
    bdo_frame_record current;
    bit current_open;

    // consequent actions seen by the client stage
    bit frame_ais;
    bit frame_ais_known;
    bit signal_fail;
    bit frame_signal_fail_known;
    longint last_ais_change;
    bit ais_previous;

    // one second and FEC
    bit second_pending;
    bit latch_open;  // a latching frame whose PM slot has not run
    longint latch_pm_row_cycle;  // row capture of that PM slot
    longint last_pass_cycle;
    longint last_tail_cycle;  // run-out that abandoned an open latch
    longint pass_cycles[$];  // every latching pass, at its timer run-out
    int latch_timing_unknown;  // run-outs too close to a closing PM slot to order
    logic [31:0] fec_corrected;
    logic [31:0] fec_uncorrectable;
    longint last_group_cycle;
    longint last_edge_cycle;
    longint near_end_sum[MAX_TRAILS];
    longint far_end_sum[MAX_TRAILS];
    bit counts_valid;
    longint now;

    function new(input bdo_cfg_t cfg);
      this.cfg = cfg;
      for (int t = 0; t < MAX_TRAILS; t++) trail_mode[t] = MODE_OFF;
      bdo_keystream::build();
      reset();
    endfunction

    function void reset();
      oof = 1;
      lof = 0;
      oom = 1;
      lom = 0;
      have_previous = 0;
      position = 40;
      aligned_once = 0;
      candidate = 0;
      // The frame word counter runs from reset, and the first accepted word is word 0
      fword = FRAME_WORDS - 1;
      fword_running = 1;
      fas_fails = 0;
      idle_cycles = 0;
      idle_frames = 0;
      oof_frames = 0;
      if_frames = 0;
      mfas_counter = '0;
      mfas_fails = 0;
      previous_mfas = -1;
      oom_frames = 0;
      im_frames = 0;
      bip_running = '0;
      running_complete = 0;
      bip_history_valid[0] = 0;
      bip_history_valid[1] = 0;
      current_open = 0;
      frame_ais = 0;
      frame_ais_known = 0;
      signal_fail = 0;
      frame_signal_fail_known = 0;
      last_ais_change = -1000;
      ais_previous = 0;
      second_pending = 0;
      latch_open = 0;
      latch_pm_row_cycle = -1;
      last_pass_cycle = -1;
      last_tail_cycle = -1;
      pass_cycles.delete();
      latch_timing_unknown = 0;
      fec_corrected = '0;
      fec_uncorrectable = '0;
      for (int t = 0; t < MAX_TRAILS; t++) begin
        near_end_sum[t] = 0;
        far_end_sum[t]  = 0;
      end
      counts_valid = 0;
      last_group_cycle = now;
      edges.delete();
      client_words.delete();
      frames.delete();
      fec_latches.delete();
    endfunction

    // INPUT EVENTS
    function void fec_event(input logic [FEC_CORR_W-1:0] corrected, input bit uncorrectable);
      fec_corrected = saturate_add(fec_corrected, 32'(corrected));
      if (uncorrectable) fec_uncorrectable = saturate_add(fec_uncorrectable, 32'd1);
    endfunction

    function void strobe();
      second_pending = 1;
    endfunction

    function automatic logic [31:0] saturate_add(input logic [31:0] a, input logic [31:0] b);
      logic [32:0] sum = {1'b0, a} + {1'b0, b};
      return sum[32] ? '1 : sum[31:0];
    endfunction

    // CONSEQUENT ACTIONS
    virtual function bit ais_condition();
      return lof || lom;
    endfunction

    virtual function bit signal_fail_condition();
      return ais_condition();
    endfunction

    function void set_defect(input int sig, input bit value);
      bit old_value;
      case (sig)
        SIG_OOF: old_value = oof;
        SIG_LOF: old_value = lof;
        SIG_OOM: old_value = oom;
        default: old_value = lom;
      endcase
      if (old_value == value) return;
      if (sig == SIG_OOF && value) latch_open = 0;
      case (sig)
        SIG_OOF: oof = value;
        SIG_LOF: lof = value;
        SIG_OOM: oom = value;
        default: lom = value;
      endcase
      edges.push_back('{sig: sig, value: value, cycle: now});
      last_edge_cycle = now;
      if (ais_condition() != ais_previous) begin
        ais_previous = ais_condition();
        last_ais_change = now;
      end
    endfunction

    // CYCLE
    function void step(input longint cycle, input bit valid, input word_t word);
      now = cycle;
      if (!valid) begin
        idle_cycles++;
        if (idle_cycles == IDLE_FRAME_CYCLES) begin
          idle_cycles = 0;
          idle_frame();
        end
      end else begin
        idle_cycles = 0;
        take_word(word);
      end
      if (signal_fail_condition()) signal_fail = 1;
      if (now - last_group_cycle >= PASS_CYCLES) begin
        last_group_cycle = now;
        timer_run_out();
      end
    endfunction

    // The 1,024-cycle timer abandons an open latch to its tail, and otherwise
    // starts a pass only for a pending strobe. A latching frame's latch stays
    // open until its PM slot has written, which the model does not time, so a
    // run-out close after that row's capture is counted as unknown.
    function void timer_run_out();
      if (latch_pm_row_cycle >= 0 && second_pending &&
          now - latch_pm_row_cycle <= SERVICE_BOUND_CYCLES + longint'(TRAIL_SLOT_CYCLES))
        latch_timing_unknown++;
      if (latch_open) begin
        latch_open = 0;
        last_tail_cycle = now;
        return;
      end
      if (second_pending) begin
        second_pending = 0;
        last_pass_cycle = now;
        pass_cycles.push_back(now);
        latch_fec(1);
      end
    endfunction

    function void latch_fec(input bit pass);
      count_latch_t counts;
      fec_latches.push_back('{cycle: now, corrected: fec_corrected,
                            uncorrectable: fec_uncorrectable, pass: pass});
      fec_corrected = '0;
      fec_uncorrectable = '0;
      counts.cycle = now;
      counts.valid = counts_valid;
      for (int t = 0; t < MAX_TRAILS; t++) begin
        counts.near_end[t] = near_end_sum[t];
        counts.far_end[t] = far_end_sum[t];
        near_end_sum[t] = 0;
        far_end_sum[t] = 0;
      end
      count_latches.push_back(counts);
      counts_valid = 1;
    endfunction

    // Seen as a frame in which FAS and MFAS are both wrong
    function void idle_frame();
      lanes_t no_lanes;
      for (int b = 0; b < WORD_BYTES; b++) no_lanes[b] = 8'h00;
      idle_frames++;
      if (!oof) begin
        fas_fails++;
        if (fas_fails >= FAS_CHECK_FAILS) set_defect(SIG_OOF, 1);
      end else if (candidate) begin
        candidate = 0;
        candidate_failures++;
      end
      frame_boundary(1, 1, no_lanes);
    endfunction

    // SEARCH
    function automatic bit pattern_at(input logic [7:0] window[80], input int start,
                                      input bit search);
      if (search)
        return window[start+1] == FAS_OA1 && window[start+2] == FAS_OA1 &&
               window[start+3] == FAS_OA2 && window[start+4] == FAS_OA2;
      return window[start+2] == FAS_OA1 && window[start+3] == FAS_OA2 && window[start+4] == FAS_OA2;
    endfunction

    function void take_word(input word_t word);
      logic   [7:0] window   [80];
      lanes_t       aligned;
      bit           boundary;
      int           found;

      for (int b = 0; b < WORD_BYTES; b++) begin
        window[b] = have_previous ? previous_word[b] : 8'h00;
        window[WORD_BYTES+b] = lane_of(word, b);
      end

      // Flywheel
      boundary = 0;
      candidate_word = 0;
      if (fword_running) begin
        fword = (fword + 1) % FRAME_WORDS;
        boundary = fword == 0;
      end

      // Alignment
      if (!oof) begin
        if (boundary) begin
          if (pattern_at(window, position, 0)) fas_fails = 0;
          else begin
            fas_fails++;
            if (fas_fails >= FAS_CHECK_FAILS) set_defect(SIG_OOF, 1);
          end
        end
      end else if (candidate) begin
        if (boundary) begin
          candidate = 0;
          if (pattern_at(window, position, 0)) begin
            fas_fails = 0;
            set_defect(SIG_OOF, 0);
          end else candidate_failures++;
        end
      end else if (have_previous) begin
        found = 0;
        for (int start = 1; start <= 40 && found == 0; start++)
        if (pattern_at(window, start, 1)) found = start;
        if (found != 0) begin
          // The frame cut short by the restart gives no usable BIP
          if (!boundary) running_complete = 0;
          position = found;
          candidates++;
          candidate = 1;
          candidate_word = 1;
          aligned_once = 1;
          fword = 0;
          fword_running = 1;
          boundary = 1;
        end
      end

      for (int b = 0; b < WORD_BYTES; b++) aligned[b] = window[position+b];
      for (int b = 0; b < WORD_BYTES; b++) previous_word[b] = lane_of(word, b);
      have_previous = 1;

      // Descramble
      if (fword_running)
        for (int b = 0; b < WORD_BYTES; b++)
        aligned[b] ^= bdo_keystream::at(fword * WORD_BYTES + b);

      if (boundary) frame_boundary(0, candidate_word, aligned);
      if (fword_running && fword % ROW_WORDS == 0 && fword != 0) row_boundary(aligned);
      if (fword_running) accumulate_bip(aligned);
      emit_client_word(aligned);
    endfunction

    // FRAME BOUNDARY
    function void frame_boundary(input bit idle, input bit restart, input lanes_t aligned);
      bit oof_frame = oof;
      int received;

      // LOF integration
      if (oof_frame) begin
        if (oof_frames < 4095) oof_frames++;
        if_frames = 0;
        if (oof_frames >= int'(lof_frames)) set_defect(SIG_LOF, 1);
      end else begin
        if (if_frames < 4095) if_frames++;
        if (if_frames >= int'(lof_frames)) begin
          oof_frames = 0;
          set_defect(SIG_LOF, 0);
        end
      end

      // Multiframe
      // An idle period holds the flywheel and carries no MFAS, so it counts as
      // a mismatch and breaks the pair that OOM looks for.
      if (!idle) mfas_counter = mfas_counter + 8'd1;
      received = (oof_frame || idle) ? -1 : int'(aligned[COL_MFAS-1]);
      im_changed = 0;
      if (!oom) begin
        if (received != int'(mfas_counter)) begin
          mfas_fails++;
          if (mfas_fails >= MFAS_CHECK_FAILS) begin
            set_defect(SIG_OOM, 1);
            im_changed = 1;
          end
        end else mfas_fails = 0;
      end else if (received >= 0 && previous_mfas >= 0 &&
                   received == ((previous_mfas + 1) % MF_FRAMES)) begin
        mfas_counter = mfas_t'(received);
        mfas_fails   = 0;
        set_defect(SIG_OOM, 0);
        im_changed = 1;
      end
      previous_mfas = received;

      // LOM integration
      if (oom) begin
        if (oom_frames < 4095) oom_frames++;
        im_frames = 0;
        if (oom_frames >= int'(lom_frames)) set_defect(SIG_LOM, 1);
      end else begin
        if (im_frames < 4095) im_frames++;
        if (im_frames >= int'(lom_frames)) begin
          oom_frames = 0;
          set_defect(SIG_LOM, 0);
        end
      end

      if (idle) return;

      // BIP history
      bip_history[1] = bip_history[0];
      bip_history_valid[1] = bip_history_valid[0];
      bip_history[0] = bip_running;
      bip_history_valid[0] = running_complete;
      bip_running = '0;
      running_complete = aligned_once;

      // Record for this frame
      current = new();
      current.cycle = now;
      current.mfas = mfas_counter;
      current.overhead = !oof;
      current.accept = !oof && !oom;
      current.accept_known = !im_changed;
      current.mfas_known = !oom;
      current.bip = bip_history[1];
      current.bip_valid = bip_history_valid[1];
      current_open = 1;
      frames.push_back(current);
      // The next frame abandons a latch that is still open
      latch_open = 0;
      latch_pm_row_cycle = -1;
      if (!oof) begin
        current.latch = second_pending;
        if (second_pending) begin
          second_pending = 0;
          latch_open = 1;
          latch_fec(0);
        end
        last_group_cycle = now;
      end
      row_started(0, aligned);
      frame_started();

      // Client frame start samples the actions
      frame_ais = ais_condition();
      frame_ais_known = now - last_ais_change >= EDGE_GUARD_CYCLES;
      if (!signal_fail_condition()) signal_fail = 0;
      frame_signal_fail_known = now - last_ais_change >= EDGE_GUARD_CYCLES;
    endfunction

    // PM's group closes the latch of a latching frame
    function void row_boundary(input lanes_t aligned);
      int row = fword / ROW_WORDS;
      if (row == trail_row(TRAIL_PM) && latch_open && !oof) begin
        latch_open = 0;
        latch_pm_row_cycle = now;
      end
      row_started(row, aligned);
    endfunction

    // Received BIP bytes and near-end counts per trail
    virtual function void row_started(input int row, input lanes_t aligned);
      if (!current_open) return;
      for (int t = 0; t < num_trails(cfg); t++) begin
        if (trail_row(t) == row) begin
          current.rx_bip[t]   = aligned[trail_col(t)];
          current.near_end[t] = popcount8(aligned[trail_col(t)] ^ current.bip);
          if (current.overhead && trail_mode[t] != MODE_OFF) begin
            logic [3:0] bei = aligned[trail_col(t)+1][7:4];
            near_end_sum[t] += current.near_end[t];
            if (bei <= 4'd8) far_end_sum[t] += bei;
            if (!current.bip_valid) counts_valid = 0;
          end
        end
      end
    endfunction

    virtual function void frame_started();
    endfunction

    function void accumulate_bip(input lanes_t aligned);
      for (int b = 0; b < WORD_BYTES; b++)
      if (in_opu(fword * WORD_BYTES + b)) bip_running ^= aligned[b];
    endfunction

    // CLIENT OUTPUT
    function void emit_client_word(input lanes_t aligned);
      client_word_t out;
      lanes_t       data = aligned;
      out = '{default: 0};
      out.cycle = now;
      out.sof = fword == 0;
      out.row = fword / ROW_WORDS;
      out.word = fword % ROW_WORDS;
      out.check_markers = aligned_once;
      out.oof = oof;
      out.candidate_word = candidate_word;
      out.position = position;
      out.ais = frame_ais;
      out.check_data = aligned_once && frame_ais_known;
      if (frame_ais)
        for (int b = 0; b < WORD_BYTES; b++)
        if (in_odu_ais_area(fword * WORD_BYTES + b)) data[b] = PATTERN_AIS;
      if (!frame_ais)
        for (int level = 1; level <= int'(cfg.tcm_levels); level++)
        if (tcm_remove[level-1])
          for (int b = 0; b < WORD_BYTES; b++) begin
            int unsigned index = fword * WORD_BYTES + b;
            int unsigned column = index % ROW_BYTES + 1;
            int unsigned trail = level + 1;
            if (index / ROW_BYTES == trail_row(
                    trail
                ) && column > trail_col(
                    trail
                ) - 1 && column <= trail_col(
                    trail
                ) + 2)
              data[b] = 8'h00;
          end
      out.data = word_of(data);
      out.signal_fail = signal_fail;
      out.check_signal_fail = aligned_once && frame_signal_fail_known &&
                              now - last_ais_change >= EDGE_GUARD_CYCLES &&
                              (signal_fail || check_signal_fail_clear);
      client_words.push_back(out);
    endfunction

  endclass

endpackage

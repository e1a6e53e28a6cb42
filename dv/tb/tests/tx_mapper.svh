// Client mapper, slot source and line_tx monitor of the transmit tests.

typedef enum int {
  TX_SLOTS_OFF,
  TX_SLOTS_RANDOM,
  TX_SLOTS_CLUSTERED,
  TX_SLOTS_BACK_TO_BACK,
  TX_SLOTS_EVERY_CYCLE,
  TX_SLOTS_FOLLOW_RX
} tx_slot_mode_e;

typedef logic [MAX_TRAILS-1:0][7:0] tx_trail_bytes_t;

typedef struct {
  int frame;
  int word;
} tx_position_t;

class tx_mapper;
  virtual bdo_tb_if vif;
  bdo_env env;
  bdo_tx_model model;

  // SLOT SOURCE
  tx_slot_mode_e slot_mode = TX_SLOTS_OFF;
  int unsigned slot_percent = 87;
  int burst_left;
  int gap_left;
  bit first_cycle_slot;

  // MAPPER FAULTS
  int drop_requests;  // responses to leave out
  bit drop_any_word;  // also overhead and FEC words
  int unexpected_requests;  // responses to give in cycles without a request
  int dropped;
  int unexpected_sent;

  // GCC SOURCES
  bit gcc_source[3];
  bit gcc_taken[3];
  logic [7:0] gcc_next[3];
  logic [7:0] gcc_sent[3][$];

  // LOOPBACK
  bit loopback;
  bit check_client_opu;
  int client_check_from = 1 << 30;
  tx_frame_record client_frame;
  longint client_words_compared;

  // CLIENT LATENCY
  // A written latency is taken in the first cycle from the write's PREADY
  // in which no earlier word awaits its response, or a slot requests word 0
  // of row 1. A lower value drops the words requested before the take whose
  // responses would be due from the take cycle plus the new latency on.
  int unsigned latency_in_use;
  int latency_next = -1;  // written and not yet taken
  longint write_cycle = -1;  // PREADY of the last TX_CTRL write
  longint take_cycle = -1;
  int unsigned latency_before;  // in use before the last take
  int last_drops;  // words dropped at the last take
  longint drop_event_cycle = -1;  // first response due under the new value
  int takes;
  int takes_at_sof;
  int words_dropped;
  bit answer_dropped;  // the client answers dropped words anyway
  longint stray_due[$];
  word_t stray_data[$];
  int stray_sent;
  int stray_skipped;
  longint irq_rise = -1;
  longint irq_fall = -1;
  longint write_ready = -1;  // PREADY of the last APB write
  bit irq_last;

  // REQUEST SIDE
  bit in_reset;
  int fword;
  mfas_t mfas;
  int request_frame = -1;
  tx_frame_record frames[int];
  longint due_cycle[$];
  word_t due_data[$];
  bit due_drop[$];
  longint slot_cycle[$];
  int slot_latency[$];
  tx_position_t slot_position[$];
  longint slots_seen;
  longint first_request_cycle = -1;

  // LINE SIDE
  int depth = -1;
  int line_frame = -1;
  int line_words;
  bit line_open;
  bit line_sent[FRAME_WORDS];
  logic [7:0] line_bytes[FRAME_BYTES];
  logic [7:0] observed[FRAME_BYTES];
  logic [7:0] line_bip[int];
  int dirty_from;
  int dirty_to = -1;
  int check_from_frame = 0;
  int frames_checked;
  int frames_skipped;
  longint line_words_seen;
  tx_trail_bytes_t trail_third[$];  // third trail byte of every frame seen
  int trail_third_frame[$];

  // BACKWARD INFORMATION
  bdo_bwd_model bwd;
  int bwd_from_frame = 1 << 30;
  longint bwd_checked;

  function new(input virtual bdo_tb_if vif, input bdo_env env, input bdo_tx_model model);
    this.vif   = vif;
    this.env   = env;
    this.model = model;
    for (int c = 0; c < 3; c++) gcc_next[c] = 8'(16 * c + 1);
    fword = 0;
    mfas  = '0;
  endfunction

  function void fail(input string message);
    env.fail(message);
  endfunction

  // STATE
  function void clear();
    in_reset = 1;
    fword = 0;
    mfas = '0;
    request_frame = -1;
    frames.delete();
    due_cycle.delete();
    due_data.delete();
    due_drop.delete();
    slot_cycle.delete();
    slot_latency.delete();
    slot_position.delete();
    stray_due.delete();
    stray_data.delete();
    latency_in_use = CLIENT_LATENCY_RESET;
    latency_next = -1;
    vif.client_latency = 4'(latency_in_use);
    line_frame = -1;
    line_words = 0;
    line_open = 0;
    line_bip.delete();
    dirty_to = -1;
    client_frame = null;
    first_request_cycle = -1;
    for (int c = 0; c < 3; c++) begin
      gcc_sent[c].delete();
      gcc_taken[c] = 0;
    end
    model.reset(env.cycle);
  endfunction

  // Latency in use when the mapper starts, written while no slot ran
  function void start_latency(input int unsigned value);
    latency_in_use = value;
    latency_next = -1;
    vif.client_latency = 4'(value);
  endfunction

  // Frames in flight while the configuration changes are not compared
  function void begin_config();
    dirty_from = (line_frame < 0) ? 0 : line_frame;
  endfunction

  function void end_config();
    dirty_to = request_frame + 1;
    for (int k = dirty_from; k <= request_frame; k++) if (frames.exists(k)) frames[k].dirty = 1;
  endfunction

  // MAIN LOOP
  task run();
    forever begin
      @(negedge vif.clk);
      #0.25ns;
      drive_slot();
      #0.25ns;
      sample ();
      // The response goes last, after every other driver of this cycle
      #0.25ns;
      if (active()) respond(env.cycle + 1);
      else vif.client_tx_rsp = '0;
    end
  endtask

  function bit active();
    return vif.rst_n && env.cycle >= env.accept_from;
  endfunction

  function void drive_slot();
    bit slot = 0;
    if (active()) begin
      case (slot_mode)
        TX_SLOTS_RANDOM: slot = $urandom_range(99) < slot_percent;
        TX_SLOTS_CLUSTERED, TX_SLOTS_BACK_TO_BACK: begin
          if (burst_left == 0 && gap_left == 0) begin
            if (slot_mode == TX_SLOTS_BACK_TO_BACK) begin
              burst_left = FRAME_WORDS;
              gap_left   = FRAME_CYCLES - FRAME_WORDS;
            end else begin
              burst_left = $urandom_range(40, 1);
              gap_left   = $urandom_range(burst_left / 4 + 1, 0);
            end
          end
          if (burst_left > 0) begin
            burst_left--;
            slot = 1;
          end else begin
            gap_left--;
          end
        end
        TX_SLOTS_EVERY_CYCLE: slot = 1;
        TX_SLOTS_FOLLOW_RX: slot = vif.line_rx.valid;
        default: slot = 0;
      endcase
      if (first_cycle_slot && env.cycle == env.accept_from) slot = 1;
    end
    vif.line_tx_slot = slot;

    // GCC bytes move after the edge that took them
    for (int c = 0; c < 3; c++) begin
      if (gcc_taken[c]) gcc_next[c]++;
      gcc_taken[c] = 0;
      vif.gcc_tx[c].valid = active() && gcc_source[c];
      vif.gcc_tx[c].data = gcc_next[c];
    end
  endfunction

  function void sample ();
    longint         now = env.cycle + 1;
    client_tx_req_t request;
    if (!active()) begin
      if (!in_reset) clear();
      return;
    end
    in_reset = 0;

    request  = vif.client_tx_req;
    watch_latency(now);
    if (request.valid !== vif.line_tx_slot)
      fail($sformatf(
           "client_tx_req.valid %0d in a cycle with line_tx_slot %0d",
           request.valid,
           vif.line_tx_slot
           ));
    if (vif.line_tx_slot) begin
      slot_cycle.push_back(now);
      slot_latency.push_back(latency_in_use);
      slots_seen++;
      take_request(now, request);
    end
    if (vif.irq && !irq_last) irq_rise = now;
    if (!vif.irq && irq_last) irq_fall = now;
    irq_last = vif.irq;

    for (int c = 0; c < 3; c++)
    if (vif.gcc_tx[c].valid && vif.gcc_tx_ready[c]) begin
      gcc_sent[c].push_back(vif.gcc_tx[c].data);
      gcc_taken[c] = 1;
    end

    monitor_line(now);
    if (check_client_opu) monitor_client();
  endfunction

  // REQUESTS AND RESPONSES
  function void take_request(input longint now, input client_tx_req_t request);
    word_t data;
    bit    drop;
    int    row = fword / ROW_WORDS;
    int    word = fword % ROW_WORDS;
    if (request.sof !== (fword == 0) || int'(request.row) != row || int'(request.word) != word ||
        request.mfas !== mfas)
      fail($sformatf(
           "client_tx_req sof %0d row %0d word %0d mfas %0d, expected %0d %0d %0d %0d",
           request.sof,
           request.row,
           request.word,
           request.mfas,
           fword == 0,
           row,
           word,
           mfas
           ));
    if (first_request_cycle < 0) first_request_cycle = now;
    if (fword == 0) begin
      tx_frame_record record = new();
      request_frame++;
      record.index = request_frame;
      record.mfas = mfas;
      record.start_cycle = now;
      record.cfg = model.cfg;
      record.dirty = 0;
      frames[request_frame] = record;
      if (frames.exists(request_frame - 300)) frames.delete(request_frame - 300);
    end
    for (int i = 0; i < 10; i++) data[32*i+:32] = $urandom;
    drop = drop_requests > 0 && (drop_any_word || (word >= 1 && word <= 94)) &&
        $urandom_range(30) == 0;
    if (drop) begin
      drop_requests--;
      data = '1;
    end
    frames[request_frame].missing[fword] = drop;
    frames[request_frame].dropped[fword] = 0;
    if (word == 0) begin
      frames[request_frame].row_cycle[row] = now;
      frames[request_frame].row_latency[row] = latency_in_use;
    end
    slot_position.push_back('{frame: request_frame, word: fword});
    for (int b = 0; b < WORD_BYTES; b++)
    frames[request_frame].client[fword*WORD_BYTES+b] = lane_of(data, b);
    due_cycle.push_back(now + longint'(latency_in_use));
    due_data.push_back(data);
    due_drop.push_back(drop);
    fword++;
    if (fword == FRAME_WORDS) begin
      fword = 0;
      mfas++;
    end
  endfunction

  // LATENCY TAKE POINT
  function void watch_latency(input longint now);
    apb_req_t request = vif.apb_req;
    if (request.psel && request.penable && request.pwrite && vif.apb_rsp.pready) write_ready = now;
    if (request.psel && request.penable && request.pwrite && vif.apb_rsp.pready &&
        !vif.apb_rsp.pslverr && (request.paddr & ~APB_ADDR_W'(3)) == REG_TX_CTRL &&
        request.pstrb[0]) begin
      latency_next = int'(request.pwdata[3:0]);
      write_cycle  = now;
    end
    if (latency_next < 0) return;
    if (due_cycle.size() == 0) take_latency(now, 0);
    else if (vif.line_tx_slot && fword == 0) take_latency(now, 1);
  endfunction

  function void take_latency(input longint now, input bit at_sof);
    int unsigned value = latency_next;
    longint first_due = now + longint'(value);
    latency_next = -1;
    if (value == latency_in_use) return;
    latency_before = latency_in_use;
    take_cycle = now;
    last_drops = 0;
    takes++;
    takes_at_sof += at_sof;
    while (due_cycle.size() > 0 && due_cycle[$] >= first_due) begin
      tx_position_t position = slot_position.pop_back();
      frames[position.frame].dropped[position.word] = 1;
      frames[position.frame].drops++;
      if (answer_dropped) begin
        stray_due.push_front(due_cycle[$]);
        stray_data.push_front(due_data[$]);
      end
      void'(due_cycle.pop_back());
      void'(due_data.pop_back());
      void'(due_drop.pop_back());
      void'(slot_cycle.pop_back());
      void'(slot_latency.pop_back());
      last_drops++;
    end
    words_dropped += last_drops;
    if (env.verbose)
      $display("cycle %0d: latency %0d taken %0s, written at %0d, was %0d, %0d words dropped",
               now, value, at_sof ? "at word 0 of row 1" : "with no word awaiting its response",
               write_cycle, latency_in_use, last_drops);
    drop_event_cycle = (last_drops > 0) ? first_due : -1;
    vif.tx_dropped += last_drops;
    latency_in_use = value;
    vif.client_latency = 4'(value);
  endfunction

  function void respond(input longint now);
    client_tx_rsp_t response = '0;
    if (due_cycle.size() > 0 && due_cycle[0] < now) fail("mapper response queue out of order");
    while (stray_due.size() > 0 && stray_due[0] < now) begin
      void'(stray_due.pop_front());
      void'(stray_data.pop_front());
    end
    if (due_cycle.size() > 0 && due_cycle[0] == now) begin
      void'(due_cycle.pop_front());
      response.data  = due_data.pop_front();
      response.valid = !due_drop.pop_front();
      if (!response.valid) dropped++;
      if (stray_due.size() > 0 && stray_due[0] == now) stray_skipped++;
    end else if (stray_due.size() > 0 && stray_due[0] == now) begin
      void'(stray_due.pop_front());
      response.data  = stray_data.pop_front();
      response.valid = 1'b1;
      stray_sent++;
    end else if (unexpected_requests > 0 && $urandom_range(15) == 0) begin
      unexpected_requests--;
      unexpected_sent++;
      response.valid = 1'b1;
      for (int i = 0; i < 10; i++) response.data[32*i+:32] = $urandom;
    end
    vif.client_tx_rsp = response;
  endfunction

  // LINE OUTPUT
  function void monitor_line(input longint now);
    line_tx_t out = vif.line_tx;
    if (out.valid) begin
      longint       slot;
      int           latency;
      int           client_latency;
      tx_position_t position;
      if (slot_cycle.size() == 0) fail("line_tx word with no slot behind it");
      slot = slot_cycle.pop_front();
      client_latency = slot_latency.pop_front();
      position = slot_position.pop_front();
      latency = int'(now - slot);
      if (depth < 0) begin
        depth = latency - client_latency;
        $display("TX DEPTH: %0d cycles after the client latency of %0d", depth, client_latency);
      end else if (latency != client_latency + depth) begin
        fail($sformatf(
             "line_tx %0d cycles after its slot, expected L + D = %0d + %0d",
             latency,
             client_latency,
             depth
             ));
      end
      line_words_seen++;

      // Words dropped at a latency change shorten the frame before the take
      if (out.sof !== (position.word == 0))
        fail($sformatf("line_tx sof %0d on frame %0d word %0d", out.sof, position.frame,
                       position.word));
      if (position.word == 0) begin
        if (line_open) finish_frame();
        line_frame = position.frame;
        line_words = 0;
        line_open  = 1;
        foreach (line_sent[w]) line_sent[w] = 0;
      end else if (!line_open || position.frame != line_frame) begin
        fail($sformatf("line_tx word %0d of frame %0d while frame %0d is open", position.word,
                       position.frame, line_frame));
      end
      for (int b = 0; b < WORD_BYTES; b++) begin
        line_bytes[position.word*WORD_BYTES+b] = lane_of(out.data, b);
        if (loopback) env.far_end.stream.push_back(lane_of(out.data, b));
      end
      line_sent[position.word] = 1;
      line_words++;
      if (position.word == FRAME_WORDS - 1) finish_frame();
    end
    if (slot_cycle.size() > 0) begin
      longint limit = (depth < 0) ? 80 : longint'(slot_latency[0] + depth);
      if (now > slot_cycle[0] + limit)
        fail($sformatf("slot of cycle %0d gave no line_tx word by cycle %0d", slot_cycle[0], now));
    end
  endfunction

  function void finish_frame();
    int                    k = line_frame;
    int                    expected_words;
    tx_frame_record        record;
    logic            [7:0] bip = 8'h00;
    longint                previous_start;
    int                    used           [3];
    bit                    skip;
    tx_trail_bytes_t       third;
    string                 report = "";
    int                    errors = 0;

    line_open = 0;
    if (!frames.exists(k)) fail($sformatf("line_tx frame %0d was never requested", k));
    expected_words = FRAME_WORDS - frames[k].drops;
    if (line_words != expected_words)
      fail($sformatf("line_tx frame %0d has %0d words, %0d expected with %0d dropped", k,
                     line_words, expected_words, frames[k].drops));

    // A dropped word is not sent, so it does not enter the BIP-8
    for (int i = 0; i < FRAME_BYTES; i++) begin
      observed[i] = line_bytes[i] ^ model.keystream[i];
      if (in_opu(i) && line_sent[i/WORD_BYTES]) bip ^= observed[i];
    end
    line_bip[k] = bip;
    if (line_bip.exists(k - 8)) line_bip.delete(k - 8);
    for (int t = 0; t < MAX_TRAILS; t++) third[t] = observed[trail_row(t)*ROW_BYTES+trail_col(t)+1];
    trail_third.push_back(third);
    trail_third_frame.push_back(k);
    if (bwd != null && k >= bwd_from_frame && frames.exists(k)) check_backward(frames[k], third);

    record = frames[k];
    if (observed[COL_MFAS-1] !== record.mfas)
      fail($sformatf(
           "line_tx frame %0d carries MFAS %0d, requested with %0d",
           k,
           observed[COL_MFAS-1],
           record.mfas
           ));

    skip = record.dirty || k < check_from_frame;
    previous_start = frames.exists(k - 1) ? frames[k-1].start_cycle : record.start_cycle - 1000;
    model.predict(record, previous_start, line_bip.exists(k - 2) ? line_bip[k-2] : 8'h00, k >= 2,
                  gcc_sent, used);

    // GCC bytes of a frame that is not compared are matched by value
    if (skip || k == 0) begin
      int gcc_index[3] = '{
          COL_GCC0 - 1,
          ROW_PSI * ROW_BYTES + COL_GCC1 - 1,
          ROW_PSI * ROW_BYTES + COL_GCC2 - 1
      };
      for (int c = 0; c < 3; c++) begin
        used[c] = 0;
        if (c == 0 || (c == 1 && (record.cfg.ins_gcc1 || model.cfg.ins_gcc1)) ||
            (c == 2 && (record.cfg.ins_gcc2 || model.cfg.ins_gcc2)))
          for (int b = 0; b < 2; b++) begin
            if (gcc_sent[c].size() > used[c] && gcc_sent[c][used[c]] == observed[gcc_index[c]+b])
              used[c]++;
            model.care[gcc_index[c]+b] = 8'h00;
          end
      end
    end
    for (int c = 0; c < 3; c++) repeat (used[c]) void'(gcc_sent[c].pop_front());

    if (skip) begin
      frames_skipped++;
      return;
    end
    for (int i = 0; i < FRAME_BYTES; i++)
    if (line_sent[i/WORD_BYTES] && !model.byte_ok(i, observed[i])) begin
      errors++;
      if (errors <= 8)
        report = {
          report,
          $sformatf(
              "\n  row %0d column %0d: seen %02h, expected %02h (or %02h) mask %02h",
              i / ROW_BYTES + 1,
              i % ROW_BYTES + 1,
              observed[i],
              model.expected[i],
              model.alternate[i],
              model.care[i]
          )
        };
    end
    if (errors > 0)
      fail($sformatf(
           "line_tx frame %0d (MFAS %0d): %0d bytes differ from the model%s",
           k,
           record.mfas,
           errors,
           report
           ));
    frames_checked++;
  endfunction

  // The BEI/BIAE and BDI of every level that the frame sources, against the report rule.
  // The take lies between the response to the row's word 0 and the end of the
  // transmit pipeline. A frame sent while the configuration changed only
  // moves the rule along.
  function void check_backward(input tx_frame_record record, input tx_trail_bytes_t third);
    for (int t = 0; t < num_trails(model.build); t++) begin
      longint first;
      int     bei;
      int     bdi;
      string  allowed;
      if (!model.terminated(record.cfg, t) || (t == TRAIL_PM && record.cfg.maint != MAINT_NONE))
        continue;
      first = record.row_cycle[trail_row(t)] + longint'(record.row_latency[trail_row(t)]);
      bei = record.dirty ? -1 : int'(third[t][7:4]);
      bdi = record.dirty ? -1 : int'(third[t][3]);
      if (!bwd.take(t, first, first + TX_PIPELINE_DEPTH, bei, bdi, allowed))
        fail($sformatf(
             "%s sent BEI/BIAE %0d and BDI %0d in transmit frame %0d (MFAS %0d), the report rule allows%s",
             trail_name(t), bei, bdi, record.index, record.mfas, allowed));
      bwd_checked++;
    end
  endfunction

  // LOOPBACK CLIENT WORDS
  // The OPU of each received client word must equal the mapped word of the
  // transmit frame with the same MFAS, apart from the inserted PSI byte.
  function void monitor_client();
    client_rx_t seen = vif.client_rx;
    int         base;
    if (!seen.valid) return;
    if (seen.sof) begin
      mfas_t received = lane_of(seen.data, COL_MFAS - 1);
      client_frame = null;
      for (int k = request_frame; k >= 0 && k > request_frame - 8; k--)
      if (frames.exists(k) && frames[k].mfas == received) client_frame = frames[k];
      if (client_frame != null && (client_frame.index < client_check_from || client_frame.dirty))
        client_frame = null;
    end
    if (client_frame == null) return;
    base = int'(seen.row) * ROW_BYTES + int'(seen.word) * WORD_BYTES;
    for (int b = 0; b < WORD_BYTES; b++) begin
      int index = base + b;
      if (!in_opu(index)) continue;
      if (index == ROW_PSI * ROW_BYTES + COL_PSI - 1 && model.terminated(
              client_frame.cfg, TRAIL_PM
          ))
        continue;
      if (lane_of(seen.data, b) !== client_frame.client[index])
        fail($sformatf(
             "client_rx row %0d word %0d lane %0d is %02h, mapped %02h (frame %0d)",
             seen.row,
             seen.word,
             b,
             lane_of(
                 seen.data, b
             ),
             client_frame.client[index],
             client_frame.index
             ));
    end
    client_words_compared++;
  endfunction
endclass

// FAR-END OTL4.4 TRANSMITTER
//
// Stripes a bdo_otl_stream over the 20 logical lanes as G.709 Annex C lays
// out, inserts the LLM and drives the four physical lanes, one call of drive()
// per cycle. Every receive position has its own copy of the lane it carries,
// so a lane can sit on two positions (duplicate) or on none (missing).
//
//   set_map(lane_at)            lane_at[s] is the logical lane at receive position s
//   random_map()                a random permutation
//   set_skew(lane, bits)        delay of a logical lane, before start()
//   start(first_word)           every lane starts at lane word first_word
//   skew_step(lane, bits)       inserts (positive) or drops (negative) bits now
//   corrupt(lane, byte, mask, lane_frames)
//                               XORs mask into a frame byte (0 to 4 FAS, 5 LLM,
//                               6 MFAS) in the lane's next lane frames
//   stick(lane, value), unstick(lane)
//                               a lane sends a constant while its stream runs on
//   stop(p), pause(p), hold(p), resume(p)
//                               a physical lane sends no valid, and its words
//                               are lost (stop), kept (pause) or kept and then
//                               sent back to back until the lane catches up (hold)
//   drop(p, words)              a physical lane sends no valid until it has lost
//                               that many words, then sends again
//   llm_insert                  clear to send OA2 in place of the LLM
//   gap[p]                      gap pattern of physical lane p
//   loopback                    lanes carry the words given to loop_push()
//
// Arrivals of every lane word are written to arrivals for the latency check.

class bdo_otl_far_end extends bdo_otl_rx_source;
  bdo_otl_stream      stream;
  bdo_otl_arrivals    arrivals;
  bdo_otl_gap_pattern gap                      [PHY_LANES];
  int                 llm_first;  // LLM of frame 0
  bit                 llm_insert = 1;
  chunk_t             chunk0_error             [  longint];
  chunk_t             chunk0_sent              [  longint];

  // RECEIVE POSITIONS
  int                 source                   [OTL_LANES];  // logical lane at each position
  bit                 primary                  [OTL_LANES];  // first position of its lane
  longint             skew_bits                [OTL_LANES];  // per logical lane, as set
  longint             next_word                [OTL_LANES];
  longint             insert_bits              [OTL_LANES];
  longint             drop_bits                [OTL_LANES];
  bit                 stuck                    [OTL_LANES];
  lane_data_t         stuck_value              [OTL_LANES];
  logic        [63:0] bits                     [OTL_LANES];
  int                 bit_count                [OTL_LANES];
  longint             appended                 [OTL_LANES];
  longint             delivered                [OTL_LANES];
  longint             pending_word             [OTL_LANES] [$];
  longint             pending_end              [OTL_LANES] [$];

  // PHYSICAL LANES
  bit                 stopped                  [PHY_LANES];
  bit                 paused                   [PHY_LANES];
  bit                 held                     [PHY_LANES];
  longint             words_sent               [PHY_LANES];
  longint             drop_left                [PHY_LANES];
  longint             drop_end                 [PHY_LANES];  // cycle of the last word dropped

  // LOOPBACK
  bit                 loopback;
  lane_data_t         loop_data                [OTL_LANES] [$];
  longint             loop_tag                 [OTL_LANES] [$];

  function new(input logic [63:0] seed);
    stream = new(seed);
    arrivals = new();
    llm_first = $urandom_range(LLM_COUNT - 1);
    for (int p = 0; p < PHY_LANES; p++) gap[p] = new();
    for (int l = 0; l < OTL_LANES; l++) skew_bits[l] = 0;
    identity_map();
    start(0);
  endfunction

  // LANE MAP
  function void identity_map();
    int lane_at[OTL_LANES];
    foreach (lane_at[s]) lane_at[s] = s;
    set_map(lane_at);
  endfunction

  function void random_map();
    int lane_at[OTL_LANES];
    foreach (lane_at[s]) lane_at[s] = s;
    lane_at.shuffle();
    set_map(lane_at);
  endfunction

  function void set_map(input int lane_at[OTL_LANES]);
    bit seen[OTL_LANES];
    foreach (seen[l]) seen[l] = 0;
    for (int s = 0; s < OTL_LANES; s++) begin
      source[s]  = lane_at[s];
      primary[s] = !seen[lane_at[s]];
      seen[lane_at[s]] = 1;
    end
  endfunction

  function int position_of(input int lane);
    for (int s = 0; s < OTL_LANES; s++) if (source[s] == lane && primary[s]) return s;
    return -1;
  endfunction

  function string map_text();
    string text = "";
    for (int s = 0; s < OTL_LANES; s++) text = {text, $sformatf(" %0d", source[s])};
    return text;
  endfunction

  // START AND IMPAIRMENTS
  function void set_skew(input int lane, input longint bits_of_delay);
    skew_bits[lane] = bits_of_delay;
  endfunction

  function void start(input longint first_word);
    arrivals.clear();
    chunk0_sent.delete();
    for (int s = 0; s < OTL_LANES; s++) begin
      next_word[s]   = first_word;
      insert_bits[s] = skew_bits[source[s]];
      drop_bits[s]   = 0;
      stuck[s]       = 0;
      bits[s]        = '0;
      bit_count[s]   = 0;
      appended[s]    = 0;
      delivered[s]   = 0;
      pending_word[s].delete();
      pending_end[s].delete();
      loop_data[s].delete();
      loop_tag[s].delete();
    end
    for (int p = 0; p < PHY_LANES; p++) begin
      stopped[p] = 0;
      paused[p] = 0;
      held[p] = 0;
      words_sent[p] = 0;
      drop_left[p] = 0;
      drop_end[p] = NEVER;
      gap[p].restart();
    end
  endfunction

  function void skew_step(input int lane, input longint bits_of_change);
    skew_bits[lane] += bits_of_change;
    for (int s = 0; s < OTL_LANES; s++) begin
      if (source[s] != lane) continue;
      if (bits_of_change > 0) insert_bits[s] += bits_of_change;
      else drop_bits[s] += -bits_of_change;
    end
  endfunction

  // Frames are chosen one frame ahead of the lane, so none is half sent
  function void corrupt(input int lane, input int byte_index, input logic [7:0] mask,
                        input int lane_frames);
    longint frame = 0;
    for (int s = 0; s < OTL_LANES; s++)
    if (source[s] == lane && next_word[s] / FRAME_LANE_WORDS > frame)
      frame = next_word[s] / FRAME_LANE_WORDS;
    frame += 2;
    while (lane_frames > 0) begin
      if (frame_llm(frame) % OTL_LANES == lane) begin
        chunk_t error = chunk_t'(mask) << (8 * (CHUNK_BITS / 8 - 1 - byte_index));
        if (chunk0_error.exists(frame)) chunk0_error[frame] ^= error;
        else chunk0_error[frame] = error;
        lane_frames--;
      end
      frame++;
    end
  endfunction

  function void stick(input int lane, input lane_data_t value);
    for (int s = 0; s < OTL_LANES; s++)
    if (source[s] == lane) begin
      stuck[s] = 1;
      stuck_value[s] = value;
    end
  endfunction

  function void unstick(input int lane);
    for (int s = 0; s < OTL_LANES; s++) if (source[s] == lane) stuck[s] = 0;
  endfunction

  function void stop(input int phy);
    stopped[phy] = 1;
  endfunction

  function void pause(input int phy);
    paused[phy] = 1;
  endfunction

  function void hold(input int phy);
    held[phy] = 1;
  endfunction

  function void drop(input int phy, input longint words);
    stopped[phy] = 1;
    drop_left[phy] = words;
    drop_end[phy] = NEVER;
  endfunction

  function void resume(input int phy);
    stopped[phy]   = 0;
    paused[phy]    = 0;
    held[phy]      = 0;
    drop_left[phy] = 0;
  endfunction

  // SENT CONTENT
  virtual function int frame_llm(input longint frame);
    return int'((longint'(llm_first) + frame) % LLM_COUNT);
  endfunction

  // Chunk 0 is built once per frame, so every lane and the scoreboard see the
  // same LLM insertion and errors
  function chunk_t sent_chunk(input longint frame, input int index);
    chunk_t value;
    if (index != 0) return stream.chunk(frame, index);
    if (chunk0_sent.exists(frame)) return chunk0_sent[frame];
    value = stream.chunk(frame, 0);
    if (llm_insert) value[CHUNK_LLM_LSB+:8] = 8'(frame_llm(frame));
    if (chunk0_error.exists(frame)) begin
      value ^= chunk0_error[frame];
      chunk0_error.delete(frame);
    end
    chunk0_sent[frame] = value;
    if (chunk0_sent.exists(frame - 64)) chunk0_sent.delete(frame - 64);
    return value;
  endfunction

  virtual function word_t sent_word(input longint frame, input int index);
    word_t value;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++)
      value[WORD_BITS-1-CHUNK_BITS*i-:CHUNK_BITS] = sent_chunk(frame, OTU_WORD_CHUNKS * index + i);
    return value;
  endfunction

  virtual function void frame_window(output longint first, output longint last);
    longint low = next_word[0];
    longint high = next_word[0];
    for (int s = 1; s < OTL_LANES; s++) begin
      if (next_word[s] < low) low = next_word[s];
      if (next_word[s] > high) high = next_word[s];
    end
    first = low / FRAME_LANE_WORDS - 8;
    if (first < 0) first = 0;
    last = high / FRAME_LANE_WORDS;
  endfunction

  // Lane word w of a logical lane is word w mod 408 of frame w / 408
  function lane_data_t lane_word(input int lane, input longint word);
    longint frame = word / FRAME_LANE_WORDS;
    int     index = int'(word % FRAME_LANE_WORDS);
    int     llm = frame_llm(frame);
    int     first_lane = llm % OTL_LANES;  // lane of block 0
    int     block = OTL_LANES * (index / BLOCK_WORDS) + (lane + OTL_LANES - first_lane) % OTL_LANES;
    int     in_block = index % BLOCK_WORDS;
    return lane_word_of_chunk(sent_chunk(frame, 2 * block + in_block / CHUNK_WORDS),
                              in_block % CHUNK_WORDS);
  endfunction

  // POSITION BIT STREAMS
  function void append(input int s, input lane_data_t value, input int count);
    logic [63:0] masked = 64'(value) & ((64'h1 << count) - 64'h1);
    bits[s] = (bits[s] << count) | masked;
    bit_count[s] += count;
    appended[s] += count;
  endfunction

  function void refill(input int s);
    lane_data_t data;
    longint     tag;
    int         dropped = 0;
    if (insert_bits[s] > 0) begin
      int count = (insert_bits[s] > LANE_WORD_BITS) ? LANE_WORD_BITS : int'(insert_bits[s]);
      append(s, lane_data_t'($urandom), count);
      insert_bits[s] -= count;
      return;
    end
    if (loopback) begin
      data = loop_data[source[s]].pop_front();
      tag  = loop_tag[source[s]].pop_front();
    end else begin
      data = lane_word(source[s], next_word[s]);
      tag  = next_word[s];
      next_word[s]++;
    end
    if (drop_bits[s] > 0) begin
      dropped = (drop_bits[s] > LANE_WORD_BITS) ? LANE_WORD_BITS : int'(drop_bits[s]);
      drop_bits[s] -= dropped;
    end
    if (dropped < LANE_WORD_BITS) append(s, data, LANE_WORD_BITS - dropped);
    if (tag >= 0 && dropped < LANE_WORD_BITS) begin
      pending_word[s].push_back(tag);
      pending_end[s].push_back(appended[s]);
    end
  endfunction

  function lane_data_t take(input int s, input longint cycle, input bit deliver);
    lane_data_t value;
    while (bit_count[s] < LANE_WORD_BITS) refill(s);
    value = lane_data_t'(bits[s] >> (bit_count[s] - LANE_WORD_BITS));
    bit_count[s] -= LANE_WORD_BITS;
    delivered[s] += LANE_WORD_BITS;
    while (pending_end[s].size() > 0 && pending_end[s][0] <= delivered[s]) begin
      longint word = pending_word[s].pop_front();
      void'(pending_end[s].pop_front());
      if (deliver && primary[s]) arrivals.record(source[s], word, cycle);
    end
    return stuck[s] ? stuck_value[s] : value;
  endfunction

  function bit position_ready(input int s);
    longint available = bit_count[s] + insert_bits[s] - drop_bits[s];
    if (!loopback) return 1;
    return available + LANE_WORD_BITS * longint'(loop_data[source[s]].size()) >= LANE_WORD_BITS;
  endfunction

  // PHYSICAL LANES
  function phy_data_t phy_word(input int phy, input longint cycle, input bit deliver);
    lane_data_t part[PHY_POSITIONS];
    for (int q = 0; q < PHY_POSITIONS; q++) part[q] = take(PHY_POSITIONS * phy + q, cycle, deliver);
    return interleave(part);
  endfunction

  function void drive(input longint cycle, output lane_rx_t [PHY_LANES-1:0] lanes);
    for (int p = 0; p < PHY_LANES; p++) begin
      bit ready = 1;
      lanes[p].valid = 1'b0;
      lanes[p].data  = {$urandom, $urandom, 16'($urandom)};
      if (paused[p]) continue;
      if (held[p]) begin
        gap[p].hold();
        continue;
      end
      for (int q = 0; q < PHY_POSITIONS; q++)
      if (!position_ready(PHY_POSITIONS * p + q)) ready = 0;
      if (!ready || !gap[p].next()) continue;
      if (stopped[p]) begin
        void'(phy_word(p, cycle, 0));
        if (drop_left[p] > 0) begin
          drop_left[p]--;
          if (drop_left[p] == 0) begin
            stopped[p]  = 0;
            drop_end[p] = cycle;
          end
        end
        continue;
      end
      lanes[p].valid = 1'b1;
      lanes[p].data  = phy_word(p, cycle, 1);
      words_sent[p]++;
    end
  endfunction

  // Lane words of one transmit slot, tagged with their lane word index or NEVER
  function void loop_push(input phy_data_t [PHY_LANES-1:0] data, input longint tag);
    for (int p = 0; p < PHY_LANES; p++)
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      loop_data[PHY_POSITIONS*p+q].push_back(deinterleave(data[p], q));
      loop_tag[PHY_POSITIONS*p+q].push_back(tag);
    end
  endfunction
endclass

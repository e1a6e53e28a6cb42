// RECEIVE SCOREBOARD
// Checks otu_rx word for word against the words the source sent. A run of
// words starts at a frame start while the block is aligned and must then
// follow the sent stream without a gap. The latency of a word counts from
// the cycle in which it and every earlier word of the run had all their lane
// words at the ports. The reader cannot start before every lane has the first
// chunk of the start row, so the words of that row count from then at the
// earliest.

class bdo_otl_rx_scoreboard;
  bdo_otl_rx_source source;
  bdo_otl_arrivals  arrivals;
  bit               llm_restore           = 1;
  int               latency_bound         = 40;  // every latency must be under it
  longint           first_word_cycles     = 2 * FRAME_PERIOD_DEFAULT;
  bit               expect_corruption;  // data may be wrong until alignment is lost
  bit               verbose;

  // Position in the sent stream
  bit               in_run;
  longint           frame;
  int               index;
  longint           last_frame            = NEVER;
  longint           complete_cycle;  // all lane words of the run so far were in by then
  bit               was_aligned;
  longint           aligned_since;

  // Results
  longint           words_checked;
  longint           words_corrupt;
  longint           runs;
  longint           frames_started;
  longint           alignment_gains;
  longint           alignment_losses;
  longint           partial_frames;
  int               max_latency           = -1;
  int               min_latency           = -1;

  function new(input bdo_otl_rx_source source, input bdo_otl_arrivals arrivals);
    this.source   = source;
    this.arrivals = arrivals;
  endfunction

  // After a reset of the DUT
  function void reset();
    in_run = 0;
    was_aligned = 0;
    last_frame = NEVER;
    expect_corruption = 0;
  endfunction

  function word_t expected(input longint frame_index, input int word_index);
    word_t value = source.sent_word(frame_index, word_index);
    if (word_index == 0 && llm_restore) value[WORD_BITS-1-8*FAS_LLM_BYTE-:8] = FAS_OA2;
    return value;
  endfunction

  function longint find_frame(input word_t data);
    longint first;
    longint last;
    source.frame_window(first, last);
    for (longint n = last; n >= first; n--) if (expected(n, 0) == data) return n;
    return NEVER;
  endfunction

  function longint arrival_of(input longint frame_index, input int word_index);
    return arrivals.otu_word(frame_index, word_index, source.frame_llm(frame_index));
  endfunction

  function string chunk_text(input longint frame_index, input int word_index);
    string text = "\n  chunks (lane, last lane word, arrival):";
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      int chunk = OTU_WORD_CHUNKS * word_index + i;
      int lane = lane_of_chunk(chunk, source.frame_llm(frame_index));
      longint word = frame_index * FRAME_LANE_WORDS + longint'(last_lane_word_of_chunk(chunk));
      text = {text, $sformatf(" (%0d, %0d, %0d)", lane, word, arrivals.lane_word(lane, word))};
    end
    return text;
  endfunction

  // Cycle in which every lane had the first chunk of block row 0 of the frame
  function longint start_row_arrival(input longint frame_index);
    longint latest = 0;
    for (int l = 0; l < OTL_LANES; l++) begin
      longint seen = arrivals.lane_word(l, frame_index * FRAME_LANE_WORDS + CHUNK_WORDS - 1);
      if (seen == NEVER) return NEVER;
      if (seen > latest) latest = seen;
    end
    return latest;
  endfunction

  // One call per cycle with what otu_rx and the alignment state show.
  // Returns an empty string, or what went wrong.
  function string sample(input longint cycle, input otu_word_t word, input bit aligned);
    if (aligned && !was_aligned) begin
      alignment_gains++;
      aligned_since = cycle;
    end
    if (!aligned && was_aligned) begin
      alignment_losses++;
      if (in_run && index != FRAME_WORDS - 1) partial_frames++;
      in_run = 0;
      expect_corruption = 0;
    end
    was_aligned = aligned;

    if (word.valid) begin
      word_t  want;
      longint seen;
      if (!aligned) return "otu_rx carries a word while the block is not aligned";
      if (!in_run) begin
        longint found;
        if (!word.sof) return "the first word after alignment is not a frame start";
        found = find_frame(word.data);
        if (found == NEVER) return $sformatf("frame start %h matches no frame sent", word.data);
        if (last_frame != NEVER && found <= last_frame)
          return $sformatf("frame %0d leaves again, frame %0d has already left", found, last_frame);
        in_run = 1;
        runs++;
        frame = found;
        index = 0;
        complete_cycle = start_row_arrival(found);
        if (complete_cycle == NEVER && !expect_corruption)
          return $sformatf("frame %0d started before every lane had its first chunk", found);
      end else begin
        index++;
        if (index == FRAME_WORDS) begin
          index = 0;
          frame++;
        end
        if (word.sof !== (index == 0))
          return $sformatf("sof %0d on word %0d of frame %0d", word.sof, index, frame);
      end
      if (index == 0) frames_started++;
      last_frame = frame;

      want = expected(frame, index);
      if (word.data !== want) begin
        if (!expect_corruption)
          return $sformatf(
              "word %0d of frame %0d (LLM %0d)\n  seen     %h\n  expected %h",
              index,
              frame,
              source.frame_llm(frame),
              word.data,
              want
          );
        words_corrupt++;
      end

      seen = arrival_of(frame, index);
      if (seen == NEVER) begin
        if (!expect_corruption)
          return $sformatf("word %0d of frame %0d left, but not all its lane words arrived",
                           index, frame);
      end else begin
        int latency;
        if (seen > complete_cycle) complete_cycle = seen;
        latency = int'(cycle - complete_cycle);
        // Words built while corruption is expected may come from other bits than the
        // sent ones, so their latency is not defined.
        if (expect_corruption) begin
          words_checked++;
          return "";
        end
        if (latency < 1 || latency >= latency_bound)
          return $sformatf(
              {"word %0d of frame %0d leaves %0d cycles after its lane words and those of ",
               "every earlier word were in (cycle %0d), bound %0d%s"},
              index,
              frame,
              latency,
              complete_cycle,
              latency_bound,
              chunk_text(frame, index)
          );
        if (verbose && frames_started <= 1 && index < 24)
          $display("cycle %0d: word %0d of frame %0d, lane words in by %0d, run complete %0d",
                   cycle, index, frame, seen, complete_cycle);
        if (latency > max_latency) max_latency = latency;
        if (min_latency < 0 || latency < min_latency) min_latency = latency;
      end
      words_checked++;
      return "";
    end

    // A word whose lane words are all in must leave within the bound
    if (in_run && aligned && !expect_corruption) begin
      longint next_frame = (index == FRAME_WORDS - 1) ? frame + 1 : frame;
      int     next_index = (index == FRAME_WORDS - 1) ? 0 : index + 1;
      longint seen = arrival_of(next_frame, next_index);
      if (seen != NEVER) begin
        if (complete_cycle > seen) seen = complete_cycle;
        if (cycle - seen >= longint'(latency_bound))
          return $sformatf(
              "word %0d of frame %0d has had its lane words since cycle %0d and has not left%s",
              next_index,
              next_frame,
              seen,
              chunk_text(next_frame, next_index)
          );
      end
    end
    if (aligned && !in_run && cycle - aligned_since > first_word_cycles)
      return $sformatf("aligned since cycle %0d and no frame has started", aligned_since);
    return "";
  endfunction

  function string summary();
    string text = $sformatf(
        {"otu_rx: %0d words in %0d runs, %0d frame starts, %0d corrupt words, ",
         "alignment gained %0d lost %0d, %0d partial frames"},
        words_checked,
        runs,
        frames_started,
        words_corrupt,
        alignment_gains,
        alignment_losses,
        partial_frames
    );
    if (max_latency >= 0)
      text = {text, $sformatf("\nRX LATENCY: %0d to %0d cycles", min_latency, max_latency)};
    return text;
  endfunction
endclass

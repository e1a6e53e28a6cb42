// LANE WORD ARRIVALS
// The cycle in which each lane word of each logical lane was complete at the
// receive ports, kept for a window of recent frames.

class bdo_otl_arrivals;
  longint first_word[OTL_LANES];  // lane word index of arrival[l][0]
  longint arrival   [OTL_LANES] [$];
  int     keep_words = 16 * FRAME_LANE_WORDS;

  function new();
    clear();
  endfunction

  function void clear();
    for (int l = 0; l < OTL_LANES; l++) begin
      first_word[l] = NEVER;
      arrival[l].delete();
    end
  endfunction

  // Lane word w is word w mod 408 of frame w / 408
  function void record(input int lane, input longint word, input longint cycle);
    longint next = first_word[lane] + longint'(arrival[lane].size());
    if (first_word[lane] == NEVER || word > next || word < first_word[lane]) begin
      arrival[lane].delete();
      first_word[lane] = word;
      next = word;
    end
    if (word < next) return;
    arrival[lane].push_back(cycle);
    while (arrival[lane].size() > keep_words) begin
      void'(arrival[lane].pop_front());
      first_word[lane]++;
    end
  endfunction

  function longint lane_word(input int lane, input longint word);
    if (first_word[lane] == NEVER || word < first_word[lane] ||
        word >= first_word[lane] + longint'(arrival[lane].size()))
      return NEVER;
    return arrival[lane][word-first_word[lane]];
  endfunction

  // Cycle in which every lane word of OTU word r of the frame had arrived
  function longint otu_word(input longint frame, input int index, input int llm);
    longint latest = 0;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      int chunk = OTU_WORD_CHUNKS * index + i;
      longint seen = lane_word(lane_of_chunk(chunk, llm),
                               frame * FRAME_LANE_WORDS + longint'(last_lane_word_of_chunk(chunk)));
      if (seen == NEVER) return NEVER;
      if (seen > latest) latest = seen;
    end
    return latest;
  endfunction
endclass

// Deskew banks, lane alignment and the rebuilt OTU4 word stream.

module bdo_otl_rx_deskew
  import bdo_otl_pkg::*;
#(
    parameter type otu_rx_t = bdo_otl_pkg::otu_word_t,
    // Only the formal harness sets a shorter frame, fewer blocks per lane or another start lead
    parameter int unsigned FRAME_ROWS = FRAME_BLOCK_ROWS,
    parameter int unsigned BLOCKS = DESKEW_BLOCKS,  // blocks held per lane, a power of two
    parameter int unsigned START_LEAD = 21  // chunks a lane may have written when the last one starts
) (
    input  logic                              clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  lane_chunk_t       [OTL_LANES-1:0] chunk,
    output logic              [OTL_LANES-1:0] chunk_taken,
    input  logic                              map_valid,
    input  logic                              duplicate,
    input  lane_status_t      [OTL_LANES-1:0] lane_status,
    input  logic                              period_tick,
    input  integration_t                      lol_periods,
    input  skew_t                             high_skew_words,
    input  logic                              llm_restore,
    output otu_rx_t                           otu_rx,
    output otl_block_status_t                 block_status,
    output skew_t             [OTL_LANES-1:0] skew
);

  // GEOMETRY
  // Lane l is port l mod 5 of group l div 5, with one bank per port and half
  localparam int unsigned PORTS = PHY_POSITIONS;
  localparam int unsigned GROUPS = OTL_LANES / PORTS;
  localparam int unsigned HALVES = 2;
  localparam int unsigned LEAD_LIMIT = HALVES * BLOCKS;  // chunks a lane may hold past the read row
  localparam int unsigned LEAD_W = $clog2(LEAD_LIMIT + 1);
  localparam int unsigned SLOT_W = $clog2(BLOCKS);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned ADDR_W = $clog2(DESKEW_ROWS);
  localparam int unsigned WORD_W = $clog2(ROW_OTU_WORDS);
  localparam int unsigned ROW_W = $bits(block_row_t) + 1;
  localparam int unsigned AHEAD = 2 * HALVES;  // chunks tracked for pacing, this row and the next
  localparam int unsigned SKEW_SHIFT = $clog2(CHUNK_WORDS);  // chunks to lane words
  localparam int unsigned TREE_LEAVES = 1 << $clog2(OTL_LANES);

  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [WORD_W-1:0] row_word_t;
  typedef logic [ROW_W-1:0] row_sum_t;
  typedef logic [AHEAD-1:0] ahead_t;

  // Lane 5 * group + port, kept apart so that no lane number is ever divided
  typedef struct packed {
    group_t group;
    port_t  port;
  } place_t;

  typedef place_t [OTU_WORD_CHUNKS-1:0] word_places_t;
  typedef logic [OTU_WORD_CHUNKS-1:0] word_halves_t;
  typedef word_places_t [ROW_OTU_WORDS-1:0] row_places_t;
  typedef word_halves_t [ROW_OTU_WORDS-1:0] row_halves_t;

  // WORD PLAN
  // Chunk i of row word w is chunk 5w + i of the block row: half (5w + i) mod 2
  // of the block on lane offset (5w + i) div 2 from the frame's first lane.
  function automatic place_t offset_place(input int unsigned offset);
    return '{group: group_t'(offset / PORTS), port: port_t'(offset % PORTS)};
  endfunction

  function automatic word_places_t word_offsets(input int unsigned word);
    word_places_t places;
    for (int unsigned i = 0; i < OTU_WORD_CHUNKS; i++) begin
      places[i] = offset_place((OTU_WORD_CHUNKS * word + i) / HALVES);
    end
    return places;
  endfunction

  function automatic word_halves_t word_halves(input int unsigned word);
    word_halves_t halves;
    for (int unsigned i = 0; i < OTU_WORD_CHUNKS; i++) begin
      halves[i] = 1'((OTU_WORD_CHUNKS * word + i) % HALVES);
    end
    return halves;
  endfunction

  function automatic row_places_t row_offsets();
    row_places_t places;
    for (int unsigned w = 0; w < ROW_OTU_WORDS; w++) begin
      places[w] = word_offsets(w);
    end
    return places;
  endfunction

  function automatic row_halves_t row_halves();
    row_halves_t halves;
    for (int unsigned w = 0; w < ROW_OTU_WORDS; w++) begin
      halves[w] = word_halves(w);
    end
    return halves;
  endfunction

  localparam row_places_t ROW_OFFSETS = row_offsets();
  localparam row_halves_t ROW_HALVES = row_halves();

  function automatic place_t add_place(input place_t base, input place_t offset);
    logic [PORT_W:0] port_sum;
    logic            carry;
    port_sum = base.port + offset.port;
    carry    = port_sum >= (PORT_W + 1)'(PORTS);
    return
    '{
        group: base.group + offset.group + group_t'(carry),
        port: carry ? port_t'(port_sum - (PORT_W + 1)'(PORTS)) : port_t'(port_sum)
    }
    ;
  endfunction

  // LLM mod 20 by compare and subtract
  function automatic place_t frame_place(input llm_t frame);
    llm_t   rest;
    place_t place;
    logic   found;
    rest  = frame;
    place = '0;
    found = 1'b0;
    for (int step = 3; step >= 0; step--) begin
      if (rest >= llm_t'(OTL_LANES << step)) begin
        rest = rest - llm_t'(OTL_LANES << step);
      end
    end
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (!found && rest >= llm_t'(group * PORTS)) begin
        place = '{group: group_t'(group), port: port_t'(rest - llm_t'(group * PORTS))};
        found = 1'b1;
      end
    end
    return place;
  endfunction

  function automatic lead_t least(input lead_t [OTL_LANES-1:0] leads);
    lead_t [TREE_LEAVES-1:0] node;
    for (int leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      node[leaf] = (leaf < OTL_LANES) ? leads[leaf] : '1;
    end
    for (int width = TREE_LEAVES / 2; width >= 1; width /= 2) begin
      for (int i = 0; i < width; i++) begin
        node[i] = (node[2*i+1] < node[2*i]) ? node[2*i+1] : node[2*i];
      end
    end
    return node[0];
  endfunction

  function automatic integration_t count_up(input integration_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // LANE STATE
  // The lead of a lane is the number of its chunks written from the reference
  // row on: the row being read while aligned, the start row while searching.
  logic                                aligned;
  logic                                candidate;  // a start row is chosen
  lead_t       [GROUPS-1:0][PORTS-1:0] lead;
  logic        [GROUPS-1:0][PORTS-1:0] reached;  // wrote the first chunk of the start row
  lane_chunk_t [GROUPS-1:0][PORTS-1:0] chunk_grid;
  logic        [GROUPS-1:0][PORTS-1:0] taken;

  // READER
  llm_t                                frame_q;  // frame of the reference row
  block_row_t                          row_q;
  row_word_t                           word_q;
  slot_t                               slot_q;
  place_t                              base_q;  // first lane of the frame, LLM mod 20
  logic                                parity_q;  // reference row count, modulo two

  // WRITE SCHEDULE
  // Group g writes in phase g
  group_t                              phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      assign chunk_grid[g][p]       = chunk[PORTS*g+p];
      assign taken[g][p]            = chunk[PORTS*g+p].valid && phase == group_t'(g);
      assign chunk_taken[PORTS*g+p] = taken[g][p];
    end
  end

  // WRITE PORTS
  lane_chunk_t [PORTS-1:0]             port_chunk;
  lead_t       [PORTS-1:0]             port_lead;
  logic        [PORTS-1:0]             port_reached;
  logic        [PORTS-1:0]             port_valid;
  logic        [PORTS-1:0]             frame_start;
  logic        [PORTS-1:0]             in_order;  // the chunk is the next one of its lane
  logic        [PORTS-1:0]             full;
  logic        [PORTS-1:0]             joins;
  logic        [PORTS-1:0]             proposes;
  logic        [PORTS-1:0][ADDR_W-1:0] port_addr;
  logic        [PORTS-1:0]             port_half;
  llm_t                                frame_next;
  lead_t                               lead_limit;

  assign frame_next = (frame_q == llm_t'(LLM_COUNT - 1)) ? '0 : frame_q + 1'b1;
  assign lead_limit = aligned ? lead_t'(LEAD_LIMIT) : lead_t'(START_LEAD);

  for (genvar p = 0; p < PORTS; p++) begin : g_write
    row_sum_t   row_sum;
    logic       wraps;
    block_row_t expected_row;
    llm_t       expected_frame;
    slot_t      slot;

    assign port_chunk[p] = chunk_grid[phase][p];
    assign port_lead[p] = lead[phase][p];
    assign port_reached[p] = reached[phase][p];
    assign port_valid[p] = port_chunk[p].valid;
    assign frame_start[p] = port_chunk[p].block_row == '0 && !port_chunk[p].half;

    // Expected block index and half of the next chunk
    assign row_sum = row_sum_t'(row_q) + row_sum_t'(port_lead[p][LEAD_W-1:1]);
    assign wraps = row_sum >= row_sum_t'(FRAME_ROWS);
    assign expected_row    = wraps ? block_row_t'(row_sum - row_sum_t'(FRAME_ROWS))
                                   : block_row_t'(row_sum);
    assign expected_frame = wraps ? frame_next : frame_q;
    assign in_order[p]     = port_chunk[p].frame == expected_frame
        && port_chunk[p].block_row == expected_row && port_chunk[p].half == port_lead[p][0];

    assign full[p] = port_valid[p] && port_reached[p] && port_lead[p] >= lead_limit;
    assign joins[p]        = port_valid[p] && !port_reached[p] && frame_start[p] && candidate
        && port_chunk[p].frame == frame_q;
    assign proposes[p]     = port_valid[p] && !port_reached[p] && frame_start[p]
        && !(candidate && port_chunk[p].frame == frame_q);

    // A lane that has reached the start row writes where its next chunk
    // belongs, even a chunk out of order, so no read of the same cycle can meet
    // it. Other lanes write over their start row slot until they reach it.
    assign slot = slot_q + slot_t'(port_lead[p][LEAD_W-1:1]);
    assign port_addr[p] = ADDR_W'({phase, slot});
    assign port_half[p] = port_reached[p] ? port_lead[p][0] : port_chunk[p].half;
  end

  // ALIGNMENT
  logic                          mismatch;
  logic                          overflow;
  logic                          fault;
  logic                          proposal;
  llm_t                          proposed_frame;
  logic                          aligned_next;
  logic                          candidate_next;
  lead_t [GROUPS-1:0][PORTS-1:0] lead_next;
  logic  [GROUPS-1:0][PORTS-1:0] reached_next;
  logic                          row_done;

  assign mismatch = |(port_valid & port_reached & ~in_order);
  assign overflow = |full;
  assign fault    = !map_valid || mismatch || overflow;
  assign proposal = |proposes;

  // The lowest proposing port names the start frame
  always_comb begin
    proposed_frame = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (proposes[p]) begin
        proposed_frame = port_chunk[p].frame;
      end
    end
  end

  // Next lane state
  always_comb begin
    aligned_next   = aligned;
    candidate_next = candidate;
    lead_next      = lead;
    reached_next   = reached;
    if (fault) begin
      aligned_next   = 1'b0;
      candidate_next = 1'b0;
      lead_next      = '0;
      reached_next   = '0;
    end else if (aligned) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int p = 0; p < PORTS; p++) begin
          lead_next[g][p] = lead[g][p] + lead_t'(taken[g][p]) - (row_done ? lead_t'(HALVES) : '0);
        end
      end
    end else if (proposal) begin
      // Lanes that reached another start row start again
      candidate_next = 1'b1;
      lead_next      = '0;
      reached_next   = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (proposes[p] && port_chunk[p].frame == proposed_frame) begin
          lead_next[phase][p]    = lead_t'(1);
          reached_next[phase][p] = 1'b1;
        end
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (reached[g][p]) begin
            lead_next[g][p] = lead[g][p] + lead_t'(taken[g][p]);
          end
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (joins[p]) begin
          lead_next[phase][p]    = lead_t'(1);
          reached_next[phase][p] = 1'b1;
        end
      end
      aligned_next = &reached_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned   <= 1'b0;
      candidate <= 1'b0;
      lead      <= '0;
      reached   <= '0;
    end else begin
      aligned   <= aligned_next;
      candidate <= candidate_next;
      lead      <= lead_next;
      reached   <= reached_next;
    end
  end

  // PACING
  // Readiness is sampled from leads one cycle old. Leads only grow between
  // samples except when a row is done, so the parity tells whether the sample
  // belongs to the row before, and then the next-row flags apply.
  ahead_t [       GROUPS-1:0][PORTS-1:0] have;
  ahead_t [    OTL_LANES-1:0]            rotated;
  ahead_t [    OTL_LANES-1:0]            rotated_next;
  logic   [ROW_OTU_WORDS-1:0]            ready_now;
  logic   [ROW_OTU_WORDS-1:0]            ready_after;
  logic   [ROW_OTU_WORDS-1:0]            ready_cur;
  logic   [ROW_OTU_WORDS-1:0]            ready_next;
  logic                                  ready_parity;
  logic                                  crosses;  // the next row belongs to the next frame
  logic                                  word_ready;
  logic                                  issue;

  // Chunks written, this row and the next
  for (genvar g = 0; g < GROUPS; g++) begin : g_have
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      for (genvar k = 0; k < AHEAD; k++) begin : g_ahead
        assign have[g][p][k] = lead[g][p] > lead_t'(k);
      end
    end
  end

  assign crosses = row_q == block_row_t'(FRAME_ROWS - 1);

  for (genvar o = 0; o < OTL_LANES; o++) begin : g_rotate
    place_t lane;

    assign lane            = add_place(base_q, offset_place(o));
    assign rotated[o]      = have[lane.group][lane.port];
    assign rotated_next[o] = crosses ? rotated[(o+1)%OTL_LANES] : rotated[o];
  end

  // Words ready
  for (genvar w = 0; w < ROW_OTU_WORDS; w++) begin : g_ready
    localparam word_places_t OFFSETS = ROW_OFFSETS[w];
    localparam word_halves_t HALF = ROW_HALVES[w];

    logic [OTU_WORD_CHUNKS-1:0] now_chunk;
    logic [OTU_WORD_CHUNKS-1:0] after_chunk;

    for (genvar i = 0; i < OTU_WORD_CHUNKS; i++) begin : g_chunk
      localparam int unsigned OFFSET = int'(OFFSETS[i].group) * PORTS + int'(OFFSETS[i].port);
      localparam int unsigned HALF_NOW = int'(HALF[i]);

      assign now_chunk[i]   = rotated[OFFSET][HALF_NOW];
      assign after_chunk[i] = rotated_next[OFFSET][HALVES+HALF_NOW];
    end

    assign ready_now[w]   = &now_chunk;
    assign ready_after[w] = &after_chunk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_cur    <= '0;
      ready_next   <= '0;
      ready_parity <= 1'b0;
    end else begin
      ready_cur    <= aligned ? ready_now : '0;
      ready_next   <= aligned ? ready_after : '0;
      ready_parity <= parity_q;
    end
  end

  assign word_ready = (ready_parity == parity_q) ? ready_cur[word_q] : ready_next[word_q];
  assign issue      = aligned && word_ready && !overflow;
  assign row_done   = issue && word_q == row_word_t'(ROW_OTU_WORDS - 1);

  // READ COUNTERS
  // The reader waits on the start row while the block searches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q  <= '0;
      row_q    <= '0;
      word_q   <= '0;
      slot_q   <= '0;
      parity_q <= 1'b0;
    end else if (fault) begin
      row_q    <= '0;
      word_q   <= '0;
      slot_q   <= '0;
      parity_q <= 1'b0;
    end else if (!aligned && proposal) begin
      frame_q  <= proposed_frame;
      row_q    <= '0;
      word_q   <= '0;
      slot_q   <= '0;
      parity_q <= 1'b0;
    end else if (issue) begin
      word_q <= word_q + 1'b1;
      if (row_done) begin
        slot_q   <= slot_q + 1'b1;
        parity_q <= !parity_q;
        if (crosses) begin
          row_q   <= '0;
          frame_q <= frame_next;
        end else begin
          row_q <= row_q + 1'b1;
        end
      end
    end
  end

  // The first lane follows the start frame while searching. No start comes in
  // the cycle of a proposal, because it reaches the lanes of one group only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (!aligned) begin
      base_q <= frame_place(frame_q);
    end else if (row_done && crosses) begin
      base_q <= add_place(base_q, offset_place(1));
    end
  end

  // BANKS
  word_places_t                                         read_place;
  word_halves_t                                         read_half;
  logic         [HALVES-1:0][PORTS-1:0]                 bank_write;
  logic         [HALVES-1:0][PORTS-1:0]                 bank_read;
  logic         [HALVES-1:0][PORTS-1:0][    ADDR_W-1:0] bank_raddr;
  logic         [HALVES-1:0][PORTS-1:0][CHUNK_BITS-1:0] bank_rdata;

  assign read_half = ROW_HALVES[word_q];

  for (genvar i = 0; i < OTU_WORD_CHUNKS; i++) begin : g_read
    assign read_place[i] = add_place(base_q, ROW_OFFSETS[word_q][i]);
  end

  // Read enables and addresses
  always_comb begin
    bank_read  = '0;
    bank_raddr = '0;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (read_half[i] == 1'(h) && read_place[i].port == port_t'(p)) begin
            bank_read[h][p]  = issue;
            bank_raddr[h][p] = ADDR_W'({read_place[i].group, slot_q});
          end
        end
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar p = 0; p < PORTS; p++) begin : g_bank
      assign bank_write[h][p] = port_valid[p] && port_half[p] == 1'(h);

      bdo_ram_rf #(
          .WIDTH(CHUNK_BITS),
          .DEPTH(DESKEW_ROWS)
      ) u_bank (
          .clk  (clk),
          .read (bank_read[h][p]),
          .raddr(bank_raddr[h][p]),
          .rdata(bank_rdata[h][p]),
          .write(bank_write[h][p]),
          .waddr(port_addr[p]),
          .wdata(port_chunk[p].data),
          .wmask('1)
      );
    end
  end

  // WORD ASSEMBLY
  logic read_valid;
  logic read_sof;
  logic read_odd;  // odd row word, chunk 0 in half 1
  port_t [OTU_WORD_CHUNKS-1:0] read_port;
  logic [OTU_WORD_CHUNKS-1:0][CHUNK_BITS-1:0] word_chunks;
  bdo_pkg::word_t word_data;
  logic out_valid;
  logic out_sof;
  bdo_pkg::word_t out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_sof   <= 1'b0;
    end else begin
      read_valid <= issue;
      read_sof   <= issue && word_q == '0 && row_q == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_odd <= word_q[0];
      for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
        read_port[i] <= read_place[i].port;
      end
    end
  end

  // Chunk order and OA2 restore
  always_comb begin
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      word_chunks[i] = bank_rdata[read_odd^1'(i%HALVES)][read_port[i]];
    end
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      word_data[bdo_pkg::WORD_BITS-1-CHUNK_BITS*i-:CHUNK_BITS] = word_chunks[i];
    end
    if (read_sof && llm_restore) begin
      word_data[bdo_pkg::WORD_BITS-1-8*FAS_LLM_BYTE-:8] = bdo_pkg::FAS_OA2;
    end
  end

  // Dropped when alignment is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sof   <= 1'b0;
    end else begin
      out_valid <= read_valid && aligned_next;
      out_sof   <= read_valid && aligned_next && read_sof;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      out_data <= word_data;
    end
  end

  always_comb begin
    otu_rx       = '0;
    otu_rx.valid = out_valid;
    otu_rx.sof   = out_sof;
    otu_rx.data  = out_data;
  end

  // SKEW
  lead_t [OTL_LANES-1:0] lane_lead;
  lead_t                 least_lead;
  lead_t [OTL_LANES-1:0] skew_chunks;

  for (genvar l = 0; l < OTL_LANES; l++) begin : g_skew
    assign lane_lead[l] = lead[l/PORTS][l%PORTS];
    assign skew[l]      = skew_t'(skew_chunks[l]) << SKEW_SHIFT;
  end

  // Lead over the least advanced lane
  assign least_lead = least(lane_lead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_chunks <= '0;
    end else begin
      for (int l = 0; l < OTL_LANES; l++) begin
        skew_chunks[l] <= aligned_next ? lane_lead[l] - least_lead : '0;
      end
    end
  end

  // HIGH SKEW
  // The measured skew swings by one chunk with the write rotation, so a tick
  // decides on every aligned cycle since the previous tick. The lane compares
  // are registered and then collected, so the tick in cycle T sees the skews
  // of cycles T-1 back to the cycle of the previous tick, and high skew changes
  // in cycle T+1.
  skew_t                 clear_words;  // every lane at or below this clears
  logic  [OTL_LANES-1:0] lane_above;
  logic  [OTL_LANES-1:0] lane_within;
  logic                  any_above;
  logic                  all_within;
  logic                  period_above;  // some lane above since the last tick
  logic                  period_within;  // every lane within since the last tick
  logic                  tick_above;
  logic                  tick_within;
  logic                  high_skew;

  assign clear_words = (high_skew_words < skew_t'(CHUNK_WORDS)) ? '0
      : high_skew_words - skew_t'(CHUNK_WORDS);

  for (genvar l = 0; l < OTL_LANES; l++) begin : g_high_skew
    assign lane_above[l]  = skew[l] > high_skew_words;
    assign lane_within[l] = skew[l] <= clear_words;
  end

  assign tick_above  = period_above || any_above;
  assign tick_within = period_within && all_within;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_above     <= 1'b0;
      all_within    <= 1'b1;
      period_above  <= 1'b0;
      period_within <= 1'b1;
      high_skew     <= 1'b0;
    end else begin
      any_above  <= |lane_above;
      all_within <= &lane_within;

      // Restarted at each tick and while not aligned
      if (period_tick || !aligned) begin
        period_above  <= 1'b0;
        period_within <= 1'b1;
      end else begin
        period_above  <= tick_above;
        period_within <= tick_within;
      end

      if (!aligned_next) begin
        high_skew <= 1'b0;
      end else if (period_tick && aligned) begin
        if (tick_above) begin
          high_skew <= 1'b1;
        end else if (tick_within) begin
          high_skew <= 1'b0;
        end
      end
    end
  end

  // LOSS OF ALIGNMENT
  // Integrating timer as for LOF
  integration_t ool_periods;
  integration_t aligned_periods;
  integration_t ool_periods_up;
  integration_t aligned_periods_up;
  logic         lol_timer;
  logic         any_oollm;
  logic         lol;

  assign ool_periods_up     = count_up(ool_periods);
  assign aligned_periods_up = count_up(aligned_periods);

  always_comb begin
    any_oollm = 1'b0;
    for (int l = 0; l < OTL_LANES; l++) begin
      any_oollm = any_oollm || lane_status[l].oollm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ool_periods     <= '0;
      aligned_periods <= '0;
      lol_timer       <= 1'b0;
      lol             <= 1'b0;
    end else begin
      if (period_tick) begin
        if (aligned) begin
          aligned_periods <= aligned_periods_up;
          if (aligned_periods_up >= lol_periods) begin
            ool_periods <= '0;
            lol_timer   <= 1'b0;
          end
        end else begin
          aligned_periods <= '0;
          ool_periods     <= ool_periods_up;
          if (ool_periods_up >= lol_periods) begin
            lol_timer <= 1'b1;
          end
        end
      end
      lol <= duplicate || any_oollm || lol_timer;
    end
  end

  always_comb begin
    block_status           = '0;
    block_status.aligned   = aligned;
    block_status.ool       = !aligned;
    block_status.lol       = lol;
    block_status.high_skew = high_skew;
  end

  // Lane fields other than OOLLM
  logic unused_status;
  assign unused_status = ^{lane_status};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Write schedule: a held chunk is taken within four cycles
  a_phase_steps :
  assert property (phase == $past(phase) + 1'b1 || $past(!rst_n));

  for (genvar l = 0; l < OTL_LANES; l++) begin : g_check
    a_taken_held :
    assert property (chunk_taken[l] |-> chunk[l].valid);
  end

  // Lane state
  a_aligned_all_reached :
  assert property (aligned |-> candidate && &reached);

  a_reached_has_candidate :
  assert property (|reached |-> candidate);

  for (genvar g = 0; g < GROUPS; g++) begin : g_state_check
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      a_lead_range :
      assert property (reached[g][p] ? lead[g][p] <= lead_t'(LEAD_LIMIT) : lead[g][p] == '0);

      a_search_reached_lead :
      assert property (!aligned && reached[g][p] |-> lead[g][p] >= lead_t'(1));

      a_search_lead :
      assert property (!aligned |-> lead[g][p] <= lead_t'(START_LEAD));

      a_row_read_written :
      assert property (row_done |-> lead[g][p] >= lead_t'(HALVES));
    end
  end

  // Reads
  a_issue_aligned :
  assert property (issue |-> aligned && !overflow);

  a_five_banks :
  assert property (issue |-> $countones(bank_read) == OTU_WORD_CHUNKS);

  a_row_range :
  assert property (row_q < block_row_t'(FRAME_ROWS));

  a_sof_word_zero :
  assert property (otu_rx.sof |-> otu_rx.valid);

  a_words_only_aligned :
  assert property (otu_rx.valid |-> aligned);

  a_no_unknown :
  assert property (!$isunknown({chunk_taken, otu_rx.valid, otu_rx.sof, block_status, skew}));

  // High skew, against the skews of every aligned cycle from the previous tick
  // to the cycle before the tick
  logic skew_above;
  logic skew_within;
  logic window_above;
  logic window_within;
  logic window_between;

  always_comb begin
    skew_above  = 1'b0;
    skew_within = 1'b1;
    for (int l = 0; l < OTL_LANES; l++) begin
      skew_above = skew_above || skew[l] > high_skew_words;
      if (high_skew_words >= skew_t'(CHUNK_WORDS)) begin
        skew_within = skew_within && skew[l] + skew_t'(CHUNK_WORDS) <= high_skew_words;
      end else begin
        skew_within = skew_within && skew[l] == '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_above  <= 1'b0;
      window_within <= 1'b1;
    end else if (period_tick || !aligned) begin
      window_above  <= skew_above;
      window_within <= skew_within;
    end else begin
      window_above  <= window_above || skew_above;
      window_within <= window_within && skew_within;
    end
  end

  assign window_between = !window_above && !window_within;

  a_skew_only_aligned :
  assert property (!aligned |-> skew == '0);

  a_high_skew_aligned :
  assert property (high_skew |-> aligned);

  a_high_skew_after_tick :
  assert property (!period_tick ##1 aligned |-> $stable(high_skew));

  a_high_skew_declared :
  assert property (period_tick && aligned && window_above ##1 aligned |-> high_skew);

  a_high_skew_cleared :
  assert property (period_tick && window_within |=> !high_skew);

  a_high_skew_held :
  assert property (period_tick && aligned && window_between ##1 aligned |-> $stable(high_skew));
`endif

endmodule

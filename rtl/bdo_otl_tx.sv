// OTL4.4 transmitter: slot relay, LLM insertion, striping over 20 lanes and bit multiplexing.

module bdo_otl_tx
  import bdo_otl_pkg::*;
#(
    parameter type lane_tx_t = bdo_otl_pkg::lane_tx_t,
    parameter type otu_tx_t = bdo_otl_pkg::otu_word_t,
    localparam int unsigned LATENCY_BITS = 6
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,           // released reset, for data paths
    input  logic                              lane_tx_slot,
    output logic                              otu_tx_slot,
    input  otu_tx_t                           otu_tx,
    output lane_tx_t                          lane_tx,
    input  logic           [LATENCY_BITS-1:0] tx_latency,
    input  logic                              llm_insert,
    output otl_tx_events_t                    events
);

  // TYPES AND CONSTANTS
  localparam int unsigned MAX_LATENCY = (1 << LATENCY_BITS) - 1;
  localparam int unsigned PIPE_DEPTH = 3;  // response cycle to lane_tx
  localparam int unsigned BUFFER_ROWS = 2;
  localparam int unsigned WORD_BYTES = bdo_pkg::WORD_BYTES;
  localparam int unsigned WORD_BITS = bdo_pkg::WORD_BITS;
  localparam int unsigned ROW_WORD_BITS = $clog2(ROW_OTU_WORDS);
  localparam int unsigned FRAME_WORDS = bdo_pkg::FRAME_WORDS;
  localparam int unsigned LLM_MSB = WORD_BITS - 1 - 8 * FAS_LLM_BYTE;

  typedef bdo_pkg::word_t word_t;
  typedef logic [ROW_WORD_BITS-1:0] row_word_t;  // word of a block row, 0 to 7
  typedef logic [$clog2(FRAME_WORDS)-1:0] frame_word_t;  // word of a frame, 0 to 407
  typedef logic [LATENCY_BITS-1:0] latency_t;
  typedef logic [LATENCY_BITS-1:0] token_count_t;  // up to MAX_LATENCY tokens
  typedef lane_data_t [OTL_LANES-1:0] lane_set_t;  // one lane word per block or per lane
  typedef word_t [ROW_OTU_WORDS-1:0] row_words_t;

  localparam row_word_t LAST_ROW_WORD = row_word_t'(ROW_OTU_WORDS - 1);
  localparam frame_word_t LAST_FRAME_WORD = frame_word_t'(FRAME_WORDS - 1);
  localparam block_row_t LAST_BLOCK_ROW = block_row_t'(FRAME_BLOCK_ROWS - 1);
  localparam llm_t LAST_LLM = llm_t'(LLM_COUNT - 1);
  localparam lane_t LAST_LANE = lane_t'(OTL_LANES - 1);

  // Where a word goes in the lane buffer
  typedef struct packed {
    logic      store;
    logic      frame_start;  // word 0 of a frame, takes the LLM
    logic      row;          // buffer row
    row_word_t word;
    llm_t      llm;
    lane_t     lane_offset;  // llm mod 20, the lane of block 0
  } placement_t;

  // Block k of a row goes to lane (k + offset) mod 20. Each stage rotates by a power of two
  // below 20, so the five stages add up to any offset from 0 to 19.
  function automatic lane_set_t rotate_lanes(input lane_set_t blocks, input lane_t offset);
    lane_set_t   lanes;
    lane_set_t   shifted;
    int unsigned shift;
    lanes = blocks;
    for (int unsigned stage = 0; stage < $bits(lane_t); stage++) begin
      shift = 1 << stage;
      for (int unsigned lane = 0; lane < OTL_LANES; lane++) begin
        shifted[lane] = (lane >= shift) ? lanes[lane-shift] : lanes[lane+OTL_LANES-shift];
      end
      if (offset[stage]) begin
        lanes = shifted;
      end
    end
    return lanes;
  endfunction

  // SLOT RELAY
  // Gated by the released reset, so no word is asked for in reset
  logic launch;

  assign launch      = lane_tx_slot && run;
  assign otu_tx_slot = launch;

  // SLOT WORD
  // Word of the next slot in its frame, known once a sof was taken. The slot whose word carries
  // a sof becomes word 0, so the count restarts from the tokens still in flight behind it. A
  // take reads the count as it stood at the start of the cycle.
  logic                         started_q;  // a sof was taken
  logic                         word_sof;
  logic                         rsp_expected;
  logic        [LATENCY_BITS:0] word_after_sof;  // of the next slot, for a sof taken now
  frame_word_t                  slot_word_q;
  logic                         frame_slot;  // a slot for word 0 of a frame

  assign word_sof   = otu_tx.valid && otu_tx.sof;
  assign frame_slot = launch && started_q && (slot_word_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_word_q <= '0;
    end else if (rsp_expected && word_sof) begin
      slot_word_q <= frame_word_t'(word_after_sof);
    end else if (launch) begin
      slot_word_q <= (slot_word_q == LAST_FRAME_WORD) ? '0 : slot_word_q + 1'b1;
    end
  end

  // RESPONSE TOKENS
  // Tokens past the due age are cleared, so an empty register means that no earlier slot
  // awaits its word. A new latency is taken then, or at a slot for word 0 of a frame. In the
  // second case the tokens of the old latency stay and are answered at the old age for the
  // smaller of the two latencies, the handover. Any still there at its end would be due with
  // or after the take slot, so they are dropped.
  logic         [MAX_LATENCY:1] in_flight_q;  // bit k: slot k cycles ago, not yet answered
  logic         [MAX_LATENCY:1] in_flight;
  logic         [MAX_LATENCY:0] token_age;
  logic         [MAX_LATENCY:1] awaiting_mask;  // ages up to the due age
  latency_t                     latency_q;  // of the slots launched since the last take
  latency_t                     latency;
  latency_t                     due_latency_q;  // age of the token due, old latency in a handover
  latency_t                     due_latency;
  latency_t                     handover_q;  // cycles left in which the old latency is due
  latency_t                     handover;
  token_count_t                 tokens_q;  // tokens in flight
  token_count_t                 new_tokens_q;  // of them, launched since the last take
  token_count_t                 new_base;
  token_count_t                 count_base;
  logic                         tokens_idle;
  logic                         latency_change;
  logic                         new_zero;
  logic                         take_frame;  // at a slot for word 0, with tokens in flight
  logic                         take;
  logic                         take_now;  // the new latency decides this cycle's answer
  logic                         old_due;  // the token due now has the old latency

  assign tokens_idle    = tokens_q == '0;
  assign latency_change = tx_latency != latency_q;
  assign new_zero       = tx_latency == '0;
  assign take_frame     = latency_change && !tokens_idle && frame_slot;
  assign take           = take_frame || (latency_change && tokens_idle);
  assign take_now       = take && (tokens_idle || new_zero);
  assign old_due        = (handover_q != '0) || (take_frame && !new_zero);

  // The due age comes from a register, off the path from lane_tx_slot. A take with no token in
  // flight or with a new latency of 0 decides the answer from the take slot alone.
  assign token_age      = {in_flight_q, launch};
  assign rsp_expected   = take_now ? launch && new_zero : token_age[due_latency_q];

  always_comb begin
    for (int unsigned age = 1; age <= MAX_LATENCY; age++) begin
      awaiting_mask[age] = age <= int'(due_latency_q);
    end
    in_flight = token_age[MAX_LATENCY-1:0] & awaiting_mask;
    if (take_now) begin
      in_flight = (MAX_LATENCY)'(launch && !new_zero);
    end
  end

  // Latency in use and handover
  always_comb begin
    latency  = take ? tx_latency : latency_q;
    handover = (handover_q != '0) ? handover_q - 1'b1 : '0;
    if (take) begin
      handover = '0;
    end
    if (take_frame && !new_zero) begin
      handover = ((tx_latency < latency_q) ? tx_latency : latency_q) - 1'b1;
    end
    due_latency = (handover != '0) ? due_latency_q : latency;
  end

  // Token counts. They differ only while tokens of the old latency are in flight, and the
  // dropped tokens leave the register count in the cycle in which they are cleared.
  assign new_base       = take_frame ? '0 : new_tokens_q;
  assign count_base     = old_due ? tokens_q : new_base;
  assign word_after_sof = {1'b0, count_base} + (LATENCY_BITS + 1)'(launch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q   <= '0;
      latency_q     <= '0;
      due_latency_q <= '0;
      handover_q    <= '0;
      tokens_q      <= '0;
      new_tokens_q  <= '0;
    end else begin
      in_flight_q   <= in_flight;
      latency_q     <= latency;
      due_latency_q <= due_latency;
      handover_q    <= handover;
      tokens_q      <= count_base + token_count_t'(launch) - token_count_t'(rsp_expected);
      new_tokens_q  <= new_base + token_count_t'(launch) - token_count_t'(rsp_expected && !old_due);
    end
  end

  // FRAME AND BLOCK-ROW COUNT
  // The counters hold the place of the next word. The LLM starts one below 0, so the first sof
  // opens frame 0 like any other frame start.
  logic       at_frame_start;
  logic       sof_error;
  logic       fill_row_q;
  row_word_t  next_word_q;
  block_row_t block_row_q;
  llm_t       llm_q;
  lane_t      lane_offset_q;
  placement_t placement;
  block_row_t placement_block_row;

  assign at_frame_start = (block_row_q == '0) && (next_word_q == '0);
  assign sof_error      = rsp_expected && started_q && word_sof && !at_frame_start;

  // A misplaced sof in mid-row leaves the row short and opens the other row
  always_comb begin
    placement             = '0;
    placement.store       = rsp_expected && (started_q || word_sof);
    placement.frame_start = placement.store && (at_frame_start || word_sof);
    placement.row         = fill_row_q ^ (sof_error && (next_word_q != '0));
    placement.word        = word_sof ? '0 : next_word_q;
    placement_block_row   = word_sof ? '0 : block_row_q;
    placement.llm         = llm_q;
    placement.lane_offset = lane_offset_q;
    if (placement.frame_start) begin
      placement.llm         = (llm_q == LAST_LLM) ? '0 : llm_q + 1'b1;
      placement.lane_offset = (lane_offset_q == LAST_LANE) ? '0 : lane_offset_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      fill_row_q    <= 1'b0;
      next_word_q   <= '0;
      block_row_q   <= '0;
      llm_q         <= LAST_LLM;
      lane_offset_q <= LAST_LANE;
    end else if (placement.store) begin
      started_q     <= 1'b1;
      llm_q         <= placement.llm;
      lane_offset_q <= placement.lane_offset;
      if (placement.word == LAST_ROW_WORD) begin
        fill_row_q  <= !placement.row;
        next_word_q <= '0;
        block_row_q <= (placement_block_row == LAST_BLOCK_ROW) ? '0 : placement_block_row + 1'b1;
      end else begin
        fill_row_q  <= placement.row;
        next_word_q <= placement.word + 1'b1;
        block_row_q <= placement_block_row;
      end
    end
  end

  // JOIN
  logic           join_valid_q;
  placement_t     join_q;
  word_t          join_data_q;
  otl_tx_events_t events_q;
  logic           join_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= 1'b0;
      join_q       <= '0;
      events_q     <= '0;
    end else begin
      join_valid_q        <= rsp_expected;
      join_q              <= placement;
      events_q.missing    <= rsp_expected && !otu_tx.valid;
      events_q.unexpected <= !rsp_expected && otu_tx.valid;
      events_q.sof_error  <= sof_error;
    end
  end

  bdo_clock_gate u_join_gate (
      .clk      (clk),
      .run      (run),
      .enable   (rsp_expected),
      .gated_clk(join_clk)
  );

  // A missing word is sent as all-ones
  always_ff @(posedge join_clk) begin
    join_data_q <= otu_tx.valid ? otu_tx.data : '1;
  end

  assign events = events_q;

  // LLM INSERTION
  word_t store_data;

  always_comb begin
    store_data = join_data_q;
    if (join_q.frame_start && llm_insert) begin
      store_data[LLM_MSB-:8] = join_q.llm;
    end
  end

  // LANE BUFFER
  // Two block rows of eight words each, kept in line order. Word w of the filling row is
  // written whole through its own clock gate, and the striping is done on the read side.
  row_words_t [BUFFER_ROWS-1:0] buffer;
  logic [BUFFER_ROWS-1:0][ROW_OTU_WORDS-1:0] buffer_write;

  for (genvar row = 0; row < BUFFER_ROWS; row++) begin : g_row
    for (genvar word = 0; word < ROW_OTU_WORDS; word++) begin : g_word
      logic  word_clk;
      word_t word_q;

      assign buffer_write[row][word] = join_q.store && (join_q.row == 1'(row))
                                       && (join_q.word == row_word_t'(word));

      bdo_clock_gate u_gate (
          .clk      (clk),
          .run      (run),
          .enable   (buffer_write[row][word]),
          .gated_clk(word_clk)
      );

      always_ff @(posedge word_clk) begin
        word_q <= store_data;
      end

      assign buffer[row][word] = word_q;
    end
  end

  // ROW STATUS
  // A row is complete once its eight words were written in order. A row cut short by a
  // misplaced sof is never complete, so it leaves as zeros and no unwritten flop is read.
  logic  [BUFFER_ROWS-1:0] row_complete_q;
  lane_t [BUFFER_ROWS-1:0] row_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_complete_q <= '0;
      row_offset_q   <= '0;
    end else if (join_q.store) begin
      if (join_q.word == '0) begin
        row_complete_q[join_q.row] <= 1'b0;
        row_offset_q[join_q.row]   <= join_q.lane_offset;
      end
      if (join_q.word == LAST_ROW_WORD) begin
        row_complete_q[join_q.row] <= 1'b1;
      end
    end
  end

  // DRAIN READ
  // Lane word w of every block of the other row
  logic                                        drain_row;
  row_words_t                                  drain_words;
  lane_data_t [OTL_LANES-1:0][BLOCK_WORDS-1:0] block_words;
  lane_set_t                                   read_blocks;

  assign drain_row   = !join_q.row;
  assign drain_words = buffer[drain_row];

  for (genvar block = 0; block < OTL_LANES; block++) begin : g_block
    for (genvar position = 0; position < BLOCK_WORDS; position++) begin : g_position
      localparam int unsigned ROW_BYTE = BLOCK_BYTES * block + 2 * position;
      localparam int unsigned WORD = ROW_BYTE / WORD_BYTES;
      localparam int unsigned MSB = WORD_BITS - 1 - 8 * (ROW_BYTE % WORD_BYTES);

      assign block_words[block][position] = drain_words[WORD][MSB-:LANE_WORD_BITS];
    end
  end

  always_comb begin
    for (int unsigned block = 0; block < OTL_LANES; block++) begin
      read_blocks[block] = row_complete_q[drain_row] ? block_words[block][join_q.word] : '0;
    end
  end

  logic      read_valid_q;
  lane_t     read_offset_q;
  lane_set_t read_q;
  logic      read_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_offset_q <= '0;
    end else begin
      read_valid_q <= join_valid_q;
      if (join_valid_q) begin
        read_offset_q <= row_offset_q[drain_row];
      end
    end
  end

  bdo_clock_gate u_read_gate (
      .clk      (clk),
      .run      (run),
      .enable   (join_valid_q),
      .gated_clk(read_clk)
  );

  always_ff @(posedge read_clk) begin
    read_q <= read_blocks;
  end

  // LANE ROTATION AND BIT MULTIPLEXING
  lane_set_t                 lanes;
  phy_data_t [PHY_LANES-1:0] phy_words;
  logic                      lane_valid_q;
  phy_data_t [PHY_LANES-1:0] lane_data_q;
  logic                      lane_clk;

  assign lanes = rotate_lanes(read_q, read_offset_q);

  // Bit j from the top of physical lane p is bit 15 - j div 5 of logical lane 5p + j mod 5
  for (genvar phy = 0; phy < PHY_LANES; phy++) begin : g_phy
    for (genvar bit_index = 0; bit_index < PHY_WORD_BITS; bit_index++) begin : g_bit
      localparam int unsigned LANE = PHY_POSITIONS * phy + bit_index % PHY_POSITIONS;
      localparam int unsigned LANE_BIT = LANE_WORD_BITS - 1 - bit_index / PHY_POSITIONS;

      assign phy_words[phy][PHY_WORD_BITS-1-bit_index] = lanes[LANE][LANE_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= read_valid_q;
    end
  end

  bdo_clock_gate u_lane_gate (
      .clk      (clk),
      .run      (run),
      .enable   (read_valid_q),
      .gated_clk(lane_clk)
  );

  always_ff @(posedge lane_clk) begin
    lane_data_q <= phy_words;
  end

  always_comb begin
    lane_tx       = '0;
    lane_tx.valid = lane_valid_q;
    lane_tx.data  = lane_data_q;
  end

  // ASSERTIONS
  // verilog_format: off
`ifndef SYNTHESIS
  // The disable condition samples the reset net, which Verilator otherwise reports as a flop
  // input.
  /* verilator lint_off SYNCASYNCNET */
  // Reference of the take rule. Each slot is booked with its number for the cycle in which its
  // word is due, and a take in traffic cancels the bookings due from the take slot's cycle on.
  typedef logic [31:0] serial_t;
  logic    [MAX_LATENCY:0]  check_booked_q;  // bit k: an earlier slot's word due in k cycles
  serial_t                  check_serial_q [MAX_LATENCY+1];  // number of that slot
  serial_t                  check_next_serial_q;
  latency_t                 check_latency_q;
  logic                     check_known_q;  // a sof was taken
  frame_word_t              check_word_q;  // word of the next slot
  logic    [PIPE_DEPTH-1:0] check_lane_q;  // bit k: a word was due k + 1 cycles ago

  logic                     check_idle;
  logic                     check_frame_slot;
  logic                     check_take;
  latency_t                 check_launch_latency;
  logic    [MAX_LATENCY:0]  check_cancelled;
  logic    [MAX_LATENCY:0]  check_kept;
  logic    [MAX_LATENCY:0]  check_booked;
  serial_t                  check_serial [MAX_LATENCY+1];

  always_comb begin
    check_idle           = check_booked_q == '0;
    check_frame_slot     = launch && check_known_q && (check_word_q == '0);
    check_take           = (tx_latency != check_latency_q) && (check_idle || check_frame_slot);
    check_launch_latency = check_take ? tx_latency : check_latency_q;
    for (int unsigned due = 0; due <= MAX_LATENCY; due++) begin
      check_cancelled[due] = check_take && check_booked_q[due] && (due >= int'(tx_latency));
    end
    check_kept   = check_booked_q & ~check_cancelled;
    check_booked = check_kept;
    check_serial = check_serial_q;
    if (launch) begin
      check_booked[check_launch_latency] = 1'b1;
      check_serial[check_launch_latency] = check_next_serial_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_booked_q      <= '0;
      check_serial_q      <= '{default: '0};
      check_next_serial_q <= '0;
      check_latency_q     <= '0;
      check_known_q       <= 1'b0;
      check_word_q        <= '0;
      check_lane_q        <= '0;
    end else begin
      check_booked_q <= check_booked >> 1;
      for (int unsigned due = 0; due < MAX_LATENCY; due++) begin
        check_serial_q[due] <= check_serial[due+1];
      end
      check_next_serial_q <= check_next_serial_q + serial_t'(launch);
      check_latency_q     <= check_launch_latency;
      check_lane_q        <= {check_lane_q[PIPE_DEPTH-2:0], check_booked[0]};
      if (check_booked[0] && word_sof) begin
        check_known_q <= 1'b1;
        check_word_q  <= frame_word_t'(check_next_serial_q + serial_t'(launch) - check_serial[0]);
      end else if (launch) begin
        check_word_q <= (check_word_q == LAST_FRAME_WORD) ? '0 : check_word_q + 1'b1;
      end
    end
  end

  // The latency in use, the slot word and every expected word follow the reference
  a_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    latency_q == check_latency_q);

  a_take_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> check_idle || check_frame_slot);

  a_slot_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    (started_q == check_known_q) && (!started_q || (slot_word_q == check_word_q)));

  a_word_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_expected == check_booked[0]);

  // No lane_tx word for a dropped slot, and every other one PIPE_DEPTH after its word
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_tx.valid == check_lane_q[PIPE_DEPTH-1]);

  // A take in traffic drops at most the old minus the new latency, and no slot is booked twice
  a_drop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(check_cancelled)
    <= ((check_latency_q > tx_latency) ? int'(check_latency_q) - int'(tx_latency) : 0));

  a_single_booking :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch |-> !check_kept[check_launch_latency]);

  // Token counts, and a handover that always ends before the next take
  a_tokens_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(tokens_q) == $countones(in_flight_q));

  // The dropped tokens are still in the register in the cycle after the old latency was due
  a_new_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
    (new_tokens_q <= tokens_q) && (old_due || $past(old_due) || (new_tokens_q == tokens_q)));

  a_handover_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (handover_q != '0) |-> !take && !tokens_idle && (due_latency_q != latency_q));

  a_take_frame_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_frame |-> (latency_q != '0) && (due_latency_q == latency_q));

  a_event_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(events.missing && events.unexpected));

  a_sof_error_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    sof_error |-> placement.store);

  // Counter ranges, and the lane offset that follows the LLM
  a_counter_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(llm_q) < LLM_COUNT) && (int'(block_row_q) < FRAME_BLOCK_ROWS)
    && (int'(lane_offset_q) == int'(llm_q) % OTL_LANES));

  a_llm_on_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_q.frame_start |-> join_q.word == '0);

  // Row ownership. Words go in order into the filling row only, the drained row is never
  // written, and a complete row holds eight words written since its word 0.
  logic                                           check_fill_row_q;
  row_word_t                                      check_last_word_q;
  logic [BUFFER_ROWS-1:0][ROW_OTU_WORDS-1:0]      check_written_q;
  logic                                           check_read_row_q;
  row_word_t                                      check_read_word_q;
  logic                                           check_read_complete_q;
  logic                                           check_any_complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_fill_row_q      <= 1'b0;
      check_last_word_q     <= LAST_ROW_WORD;
      check_written_q       <= '0;
      check_read_row_q      <= 1'b0;
      check_read_word_q     <= '0;
      check_read_complete_q <= 1'b0;
      check_any_complete_q  <= 1'b0;
    end else begin
      if (join_q.store) begin
        check_fill_row_q  <= join_q.row;
        check_last_word_q <= join_q.word;
        if (join_q.word == '0) begin
          check_written_q[join_q.row] <= ROW_OTU_WORDS'(1);
        end else begin
          check_written_q[join_q.row][join_q.word] <= 1'b1;
        end
      end
      if (join_valid_q) begin
        check_read_row_q      <= drain_row;
        check_read_word_q     <= join_q.word;
        check_read_complete_q <= row_complete_q[drain_row];
      end
      if (|row_complete_q) begin
        check_any_complete_q <= 1'b1;
      end
    end
  end

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_q.store && (join_q.word != '0)
    |-> (join_q.row == check_fill_row_q) && (join_q.word == check_last_word_q + 1'b1));

  a_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(buffer_write));

  a_drain_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_valid_q |-> buffer_write[drain_row] == '0);

  for (genvar row = 0; row < BUFFER_ROWS; row++) begin : g_check_row
    a_complete_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_complete_q[row] |-> check_written_q[row] == '1);
  end

  // A complete row drains its words in order
  a_drain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_valid_q && row_complete_q[drain_row] && (join_q.word != '0)
    |-> check_read_complete_q && (check_read_row_q == drain_row)
        && (join_q.word == check_read_word_q + 1'b1));

  // All-zero lane words until the first complete row
  a_zero_before_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_tx.valid && !$past(check_any_complete_q) |-> lane_tx.data == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilog_format: on

endmodule

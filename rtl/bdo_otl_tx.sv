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
  localparam int unsigned LLM_MSB = WORD_BITS - 1 - 8 * FAS_LLM_BYTE;

  typedef bdo_pkg::word_t word_t;
  typedef logic [ROW_WORD_BITS-1:0] row_word_t;  // word of a block row, 0 to 7
  typedef lane_data_t [OTL_LANES-1:0] lane_set_t;  // one lane word per block or per lane
  typedef word_t [ROW_OTU_WORDS-1:0] row_words_t;

  localparam row_word_t LAST_ROW_WORD = row_word_t'(ROW_OTU_WORDS - 1);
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

  // RESPONSE TOKENS
  // Tokens past the latency are cleared, so an empty register means that no earlier slot
  // awaits its word. Only then is a new latency taken.
  logic [MAX_LATENCY:1] in_flight_q;  // bit k: slot k cycles ago, not yet answered
  logic [MAX_LATENCY:0] token_age;
  logic [MAX_LATENCY:1] awaiting_mask;  // ages up to the latency in use
  logic [LATENCY_BITS-1:0] latency_q;
  logic [LATENCY_BITS-1:0] latency;  // in use in this cycle
  logic tokens_idle;
  logic rsp_expected;

  assign tokens_idle = in_flight_q == '0;
  assign latency     = tokens_idle ? tx_latency : latency_q;

  always_comb begin
    for (int unsigned age = 1; age <= MAX_LATENCY; age++) begin
      awaiting_mask[age] = age <= int'(latency);
    end
  end

  assign token_age    = {in_flight_q, launch};
  assign rsp_expected = token_age[latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      latency_q   <= '0;
    end else begin
      in_flight_q <= token_age[MAX_LATENCY-1:0] & awaiting_mask;
      latency_q   <= latency;
    end
  end

  // FRAME AND BLOCK-ROW COUNT
  // The counters hold the place of the next word. The LLM starts one below 0, so the first sof
  // opens frame 0 like any other frame start.
  logic       word_sof;
  logic       at_frame_start;
  logic       sof_error;
  logic       started_q;
  logic       fill_row_q;
  row_word_t  next_word_q;
  block_row_t block_row_q;
  llm_t       llm_q;
  lane_t      lane_offset_q;
  placement_t placement;
  block_row_t placement_block_row;

  assign word_sof       = otu_tx.valid && otu_tx.sof;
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
  logic [MAX_LATENCY+PIPE_DEPTH-1:0] check_launch_q;  // bit k: launched k + 1 cycles ago
  logic [LATENCY_BITS:0]             check_settled_q;  // cycles since a latency change, saturating
  logic [LATENCY_BITS-1:0]           check_latency_q;
  logic [LATENCY_BITS:0]             check_outstanding_q;  // slots not yet answered

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_launch_q      <= '0;
      check_settled_q     <= '0;
      check_latency_q     <= '0;
      check_outstanding_q <= '0;
    end else begin
      check_launch_q      <= {check_launch_q[MAX_LATENCY+PIPE_DEPTH-2:0], launch};
      check_latency_q     <= latency_q;
      check_outstanding_q <= check_outstanding_q + (LATENCY_BITS + 1)'(launch)
                             - (LATENCY_BITS + 1)'(rsp_expected);
      if (latency_q != check_latency_q) begin
        check_settled_q <= '0;
      end else if (check_settled_q != '1) begin
        check_settled_q <= check_settled_q + 1'b1;
      end
    end
  end

  // Fixed latency from the slot to lane_tx once the latency in use has settled
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (latency_q == check_latency_q) && (int'(check_settled_q) > MAX_LATENCY + PIPE_DEPTH)
    |-> lane_tx.valid == check_launch_q[int'(latency_q)+PIPE_DEPTH-1]);

  // Every slot is answered exactly once, and a latency change drops no token
  a_tokens_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(check_outstanding_q) == $countones(in_flight_q));

  a_latency_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (latency_q != check_latency_q) |-> $past(tokens_idle));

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

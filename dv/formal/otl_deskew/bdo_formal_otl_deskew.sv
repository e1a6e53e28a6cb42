// Formal harness for the write schedule and the read pacing of bdo_otl_rx_deskew.

module bdo_formal_otl_deskew
  import bdo_otl_pkg::*;
#(
    // A shorter frame and fewer blocks per lane than the product, so that covers stay shallow
    parameter int unsigned FRAME_ROWS = 3,
    parameter int unsigned BLOCKS = 2,
    parameter int unsigned START_LEAD = 3,
    localparam int unsigned SLOT_W = $clog2(BLOCKS)
) (
    input logic                        clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        [OTL_LANES-1:0] offer,        // the reorder finishes a chunk
    input lane_chunk_t [OTL_LANES-1:0] offered,
    input logic                        map_valid,
    input logic                        duplicate,
    // One bank word watched for the read-after-write property
    input logic                        probe_half,
    input logic        [          2:0] probe_port,
    input logic        [          1:0] probe_group,
    input logic        [   SLOT_W-1:0] probe_slot
);

  localparam int unsigned PORTS = PHY_POSITIONS;
  localparam int unsigned GROUPS = OTL_LANES / PORTS;
  localparam int unsigned HALVES = 2;
  localparam int unsigned ADDR_W = $clog2(DESKEW_ROWS);
  localparam int unsigned LEAD_LIMIT = HALVES * BLOCKS;
  localparam int unsigned LEAD_W = $clog2(LEAD_LIMIT + 1);
  localparam int unsigned WAIT_LIMIT = 3;  // cycles a chunk may wait for its write slot

  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // HOLD REGISTERS
  // As in the reorder: a finished chunk waits in one register per lane until
  // the deskew takes it.
  logic        [OTL_LANES-1:0]      held;
  lane_chunk_t [OTL_LANES-1:0]      held_chunk;
  logic        [OTL_LANES-1:0][1:0] waited;
  lane_chunk_t [OTL_LANES-1:0]      chunk;
  logic        [OTL_LANES-1:0]      taken;
  logic        [OTL_LANES-1:0]      load;

  for (genvar l = 0; l < OTL_LANES; l++) begin : g_hold
    assign load[l] = offer[l] && (!held[l] || taken[l]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held[l]   <= 1'b0;
        waited[l] <= '0;
      end else if (load[l]) begin
        held[l]   <= 1'b1;
        waited[l] <= '0;
      end else if (taken[l]) begin
        held[l] <= 1'b0;
      end else if (held[l]) begin
        waited[l] <= waited[l] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (load[l]) begin
        held_chunk[l] <= offered[l];
      end
    end

    always_comb begin
      chunk[l]       = held_chunk[l];
      chunk[l].valid = held[l];
    end
  end

  // DESIGN UNDER TEST
  lane_status_t      [OTL_LANES-1:0] lane_status;
  otu_word_t                         otu_rx;
  otl_block_status_t                 block_status;
  skew_t             [OTL_LANES-1:0] skew;

  assign lane_status = '0;

  bdo_otl_rx_deskew #(
      .FRAME_ROWS(FRAME_ROWS),
      .BLOCKS    (BLOCKS),
      .START_LEAD(START_LEAD)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .chunk          (chunk),
      .chunk_taken    (taken),
      .map_valid      (map_valid),
      .duplicate      (duplicate),
      .lane_status    (lane_status),
      .period_tick    (1'b0),
      .lol_periods    ('0),
      .high_skew_words('0),
      .llm_restore    (1'b1),
      .otu_rx         (otu_rx),
      .block_status   (block_status),
      .skew           (skew)
  );

  // Only the banks and the lane state are observed here
  logic unused_outputs;
  assign unused_outputs = ^{otu_rx, skew, block_status};

  // DUT VIEW
  logic                                             aligned;
  logic        [GROUPS-1:0][ PORTS-1:0]             reached;
  lead_t       [GROUPS-1:0][ PORTS-1:0]             lead;
  llm_t                                             frame_q;
  block_row_t                                       row_q;
  logic        [       2:0]                         word_q;
  logic        [SLOT_W-1:0]                         slot_q;
  logic        [HALVES-1:0][ PORTS-1:0]             bank_read;
  logic        [HALVES-1:0][ PORTS-1:0][ADDR_W-1:0] bank_raddr;
  logic        [HALVES-1:0][ PORTS-1:0]             bank_write;
  logic        [ PORTS-1:0][ADDR_W-1:0]             port_addr;
  lane_chunk_t [ PORTS-1:0]                         port_chunk;
  logic                                             issue;

  assign aligned    = u_dut.aligned;
  assign reached    = u_dut.reached;
  assign lead       = u_dut.lead;
  assign frame_q    = u_dut.frame_q;
  assign row_q      = u_dut.row_q;
  assign word_q     = u_dut.word_q;
  assign slot_q     = u_dut.slot_q;
  assign bank_read  = u_dut.bank_read;
  assign bank_raddr = u_dut.bank_raddr;
  assign port_addr  = u_dut.port_addr;
  assign port_chunk = u_dut.port_chunk;
  assign issue      = u_dut.issue;

  assign bank_write = u_dut.bank_write;

  // EXPECTED READS
  // Chunk i of row word w is half (5w + i) mod 2 of the block on lane
  // (LLM + (5w + i) div 2) mod 20.
  function automatic int lane_of_chunk(input llm_t frame, input int word, input int index);
    return (int'(frame) + (OTU_WORD_CHUNKS * word + index) / HALVES) % OTL_LANES;
  endfunction

  function automatic int half_of_chunk(input int word, input int index);
    return (OTU_WORD_CHUNKS * word + index) % HALVES;
  endfunction

  // Every chunk of the word has been written since the reference row
  function automatic logic word_written(input llm_t frame, input int word,
                                        input lead_t [GROUPS-1:0][PORTS-1:0] leads);
    logic written = 1'b1;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      int lane = lane_of_chunk(frame, word, i);
      if (leads[lane/PORTS][lane%PORTS] <= lead_t'(half_of_chunk(word, i))) written = 1'b0;
    end
    return written;
  endfunction

  logic [HALVES-1:0][PORTS-1:0]             bank_needed;
  logic [HALVES-1:0][PORTS-1:0][ADDR_W-1:0] bank_addr_needed;

  always_comb begin
    int lane;
    int half;
    bank_needed      = '0;
    bank_addr_needed = '0;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      lane                               = lane_of_chunk(frame_q, int'(word_q), i);
      half                               = half_of_chunk(int'(word_q), i);
      bank_needed[half][lane%PORTS]      = issue;
      bank_addr_needed[half][lane%PORTS] = ADDR_W'({2'(lane / PORTS), slot_q});
    end
  end

  // PROBE SHADOW
  // The block index of the last chunk written into the probed bank word
  int unsigned probe_lane;
  addr_t       probe_addr;
  logic        probe_write;
  logic        probe_read;
  logic        shadow_valid;
  llm_t        shadow_frame;
  block_row_t  shadow_row;

  assign probe_lane = PORTS * int'(probe_group) + int'(probe_port);
  assign probe_addr = ADDR_W'({probe_group, probe_slot});
  assign probe_write = bank_write[probe_half][probe_port] && port_addr[probe_port] == probe_addr;
  assign probe_read  = bank_read[probe_half][probe_port] && bank_raddr[probe_half][probe_port]
      == probe_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      shadow_frame <= '0;
      shadow_row   <= '0;
    end else if (probe_write) begin
      shadow_valid <= 1'b1;
      shadow_frame <= port_chunk[probe_port].frame;
      shadow_row   <= port_chunk[probe_port].block_row;
    end
  end

  // Chunk k from the reference row on, for the probed lane: half k mod 2 of row k div 2
  logic        [SLOT_W:0] probe_rows_ahead;
  int unsigned            probe_chunk;
  int unsigned            probe_row_sum;
  block_row_t             probe_row;
  llm_t                   probe_frame;
  logic                   probe_in_window;
  lead_t                  probe_lead;
  logic                   probe_reached;

  assign probe_rows_ahead = (SLOT_W + 1)'(SLOT_W'(probe_slot - slot_q));
  assign probe_chunk = HALVES * int'(probe_rows_ahead) + int'(probe_half);
  assign probe_row_sum = int'(row_q) + int'(probe_rows_ahead);
  assign probe_row = block_row_t'(probe_row_sum % FRAME_ROWS);
  assign probe_frame      = (probe_row_sum >= FRAME_ROWS)
      ? llm_t'((int'(frame_q) + 1) % LLM_COUNT) : frame_q;
  assign probe_lead = lead[probe_group][probe_port];
  assign probe_reached = reached[probe_group][probe_port];
  assign probe_in_window = probe_reached && probe_chunk < int'(probe_lead);

  // Expected lane of the probed bank in the word being read
  int unsigned read_lane;

  always_comb begin
    int lane;
    read_lane = OTL_LANES;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      lane = lane_of_chunk(frame_q, int'(word_q), i);
      if (half_of_chunk(
              int'(word_q), i
          ) == int'(probe_half) && lane % PORTS == int'(probe_port)) begin
        read_lane = lane;
      end
    end
  end

  // PACING VIEW
  logic       aligned_before;
  logic [7:0] ready_cur;
  logic [7:0] ready_next;
  logic       same_row;  // the ready sample is of the row being read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_before <= 1'b0;
    end else begin
      aligned_before <= aligned;
    end
  end

  assign ready_cur  = u_dut.ready_cur;
  assign ready_next = u_dut.ready_next;
  assign same_row   = u_dut.ready_parity == u_dut.parity_q;

  logic [7:0] written_now;

  always_comb begin
    for (int w = 0; w < 8; w++) begin
      written_now[w] = word_written(frame_q, w, lead);
    end
  end

  logic base_matches;

  assign base_matches = PORTS * int'(u_dut.base_q.group) + int'(u_dut.base_q.port)
      == int'(frame_q) % OTL_LANES && int'(u_dut.base_q.port) < PORTS;

`ifdef FORMAL
  // RESET AT START
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // INPUTS
  // The lanes tag chunks with an LLM below 240 and a block row of the frame,
  // and the reorder never finishes a chunk while its hold is full.
  logic              probe_fixed;
  logic [SLOT_W+5:0] probe_before;

  always_ff @(posedge clk) begin
    probe_before <= {probe_half, probe_port, probe_group, probe_slot};
  end

  assign probe_fixed = first_cycle || probe_before == {probe_half, probe_port, probe_group, probe_slot};

  always_comb begin
    assume (probe_fixed);
    assume (probe_port < 3'(PORTS));
    for (int l = 0; l < OTL_LANES; l++) begin
      assume (offered[l].frame < llm_t'(LLM_COUNT));
      assume (offered[l].block_row < block_row_t'(FRAME_ROWS));
      assume (!offer[l] || !held[l] || taken[l]);
    end
  end
`endif

  // ASSERTIONS
  // Main results
  for (genvar l = 0; l < OTL_LANES; l++) begin : g_written
    localparam int unsigned GROUP = l / PORTS;
    localparam int unsigned PORT = l % PORTS;

    a_written_in_four_cycles :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(held[l] && !taken[l] && waited[l] == 2'(WAIT_LIMIT)));

    a_taken_is_written :
    assert property (@(posedge clk) disable iff (!rst_n) !taken[l] || (
        |{bank_write[1][PORT], bank_write[0][PORT]}
        && port_addr[PORT][ADDR_W-1:SLOT_W] == (ADDR_W - SLOT_W)'(GROUP)
        && port_chunk[PORT].data == held_chunk[l].data));
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !probe_read || (shadow_valid && !probe_write
      && shadow_frame == frame_q && shadow_row == row_q && read_lane == probe_lane));

  a_reads_of_word :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read == bank_needed);

  for (genvar h = 0; h < HALVES; h++) begin : g_read_half
    for (genvar p = 0; p < PORTS; p++) begin : g_read_port
      a_read_address :
      assert property (@(posedge clk) disable iff (!rst_n)
          !bank_read[h][p] || bank_raddr[h][p] == bank_addr_needed[h][p]);
    end
  end

  // Induction lemmas
  for (genvar l = 0; l < OTL_LANES; l++) begin : g_held_lemma
    l_held_tags :
    assert property (@(posedge clk) disable iff (!rst_n) !held[l]
        || (held_chunk[l].frame < llm_t'(LLM_COUNT)
        && held_chunk[l].block_row < block_row_t'(FRAME_ROWS)));
  end

  l_probe_window :
  assert property (@(posedge clk) disable iff (!rst_n) !probe_in_window || (shadow_valid
      && shadow_frame == probe_frame && shadow_row == probe_row));

  l_aligned_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aligned || (u_dut.candidate && &reached && base_matches));

  l_search_counters :
  assert property (@(posedge clk) disable iff (!rst_n) aligned || (row_q == '0 && word_q == '0
      && slot_q == '0 && !u_dut.parity_q));

  l_counter_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_q < block_row_t'(FRAME_ROWS) && frame_q < llm_t'(LLM_COUNT));

  l_ready_only_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      aligned_before || (ready_cur == '0 && ready_next == '0));

  l_words_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aligned || (~written_now & ((8'(1) << word_q) - 8'(1))) == '0);

  l_ready_this_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aligned && same_row) || (ready_cur & ~written_now) == '0);

  l_ready_row_after :
  assert property (@(posedge clk) disable iff (!rst_n) !(aligned && !same_row)
      || (word_q == '0 && (ready_next & ~written_now) == '0));

  for (genvar g = 0; g < GROUPS; g++) begin : g_lane_lemma
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      l_lead_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          reached[g][p] ? (lead[g][p] <= lead_t'(LEAD_LIMIT)
          && (aligned || (lead[g][p] >= lead_t'(1) && lead[g][p] <= lead_t'(START_LEAD))))
          : lead[g][p] == '0);
    end
  end

  // Reachability
  c_aligned :
  cover property (@(posedge clk) disable iff (!rst_n) aligned);

  c_word_out :
  cover property (@(posedge clk) disable iff (!rst_n) otu_rx.valid && otu_rx.sof);

  c_row_done :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.row_done);

  c_probe_read :
  cover property (@(posedge clk) disable iff (!rst_n) probe_read);

  c_overflow_aligned :
  cover property (@(posedge clk) disable iff (!rst_n) aligned && u_dut.overflow);

  c_mismatch_aligned :
  cover property (@(posedge clk) disable iff (!rst_n) aligned && u_dut.mismatch);

endmodule

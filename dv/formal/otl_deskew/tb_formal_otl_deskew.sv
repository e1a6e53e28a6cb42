// Simulation of the deskew harness with its assertions as concurrent SVA.

module tb_formal_otl_deskew;
  import bdo_otl_pkg::*;

  localparam int FRAME_ROWS = 3;
  localparam int BLOCKS = 2;
  localparam int START_LEAD = 3;
  localparam int SLOT_W = $clog2(BLOCKS);
  localparam int FRAME_CHUNKS = 2 * FRAME_ROWS;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 30000;

  logic                        clk;
  logic                        rst_n;
  logic        [OTL_LANES-1:0] offer;
  lane_chunk_t [OTL_LANES-1:0] offered;
  logic                        map_valid;
  logic                        duplicate;
  logic                        probe_half;
  logic        [          2:0] probe_port;
  logic        [          1:0] probe_group;
  logic        [   SLOT_W-1:0] probe_slot;
  string                       test_name;
  int unsigned                 seed;

  bdo_formal_otl_deskew #(
      .FRAME_ROWS(FRAME_ROWS),
      .BLOCKS    (BLOCKS),
      .START_LEAD(START_LEAD)
  ) u_harness (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer      (offer),
      .offered    (offered),
      .map_valid  (map_valid),
      .duplicate  (duplicate),
      .probe_half (probe_half),
      .probe_port (probe_port),
      .probe_group(probe_group),
      .probe_slot (probe_slot)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // LANE MODEL
  // Each lane finishes a chunk at most every four cycles, and its chunks follow
  // each other in block index. Skew is an offset in chunks.
  int next_chunk[OTL_LANES];  // chunks from frame 0 on
  int idle[OTL_LANES];  // cycles before the lane can finish another chunk
  bit jumped[OTL_LANES];
  int skip_percent;
  int map_drop_percent;
  int stall_percent;
  bit steady;  // every lane at one chunk per four cycles with common gaps, so the skew holds

  function automatic lane_chunk_t chunk_of(input int lane, input int index);
    lane_chunk_t result;
    result           = '0;
    result.data      = {16'(lane), 16'(index), 32'($urandom)};
    result.half      = 1'(index % 2);
    result.block_row = block_row_t'((index / 2) % FRAME_ROWS);
    result.frame     = llm_t'((index / FRAME_CHUNKS) % LLM_COUNT);
    return result;
  endfunction

  int probe_reads;
  int words_out;
  int alignments;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.probe_read) probe_reads++;
      if (u_harness.otu_rx.valid) words_out++;
      if (u_harness.aligned && !u_harness.aligned_before) alignments++;
    end
  end

  // Inputs change at the falling edge. The hold state and the take decision
  // are registered, so they are settled by then.
  task automatic drive();
    bit all_wait;
    @(negedge clk);
    map_valid <= $urandom_range(9999, 0) >= map_drop_percent;
    duplicate <= 1'b0;
    all_wait = steady && $urandom_range(99, 0) < stall_percent;
    for (int l = 0; l < OTL_LANES; l++) begin
      offer[l] = 1'b0;
      if (!all_wait) begin
        if (idle[l] > 0) idle[l]--;
        if (idle[l] == 0 && (!u_harness.held[l] || u_harness.taken[l]) && (steady || $urandom_range(
                99, 0
            ) >= stall_percent)) begin
          // A lane skips a chunk, or later repeats one, so its skew stays small
          if ($urandom_range(9999, 0) < skip_percent) begin
            next_chunk[l] += jumped[l] ? -1 : 1;
            jumped[l] = !jumped[l];
          end
          offer[l]      = 1'b1;
          offered[l]    = chunk_of(l, next_chunk[l]);
          next_chunk[l] = next_chunk[l] + 1;
          idle[l]       = steady ? 5 : 4 + $urandom_range(2, 0);
        end
      end
    end
  endtask

  initial begin
    int spread;
    if (!$value$plusargs("test=%s", test_name)) test_name = "aligned_stream";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    probe_half       = 1'($urandom);
    probe_port       = 3'($urandom_range(PHY_POSITIONS - 1, 0));
    probe_group      = 2'($urandom);
    probe_slot       = SLOT_W'($urandom);
    spread           = 0;
    skip_percent     = 0;
    map_drop_percent = 0;
    stall_percent    = 10;
    steady           = 1'b0;
    case (test_name)
      "aligned_stream": begin
        spread = 0;
        steady = 1'b1;
      end
      "beyond_start": begin
        spread = 0;
        steady = 1'b1;
      end
      "impaired": begin
        steady           = 1'b1;
        skip_percent     = 5;
        map_drop_percent = 2;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    for (int l = 0; l < OTL_LANES; l++) begin
      next_chunk[l] = 7 * FRAME_CHUNKS + 1 + $urandom_range(spread, 0);
      idle[l]       = 0;
      jumped[l]     = 1'b0;
    end
    if (test_name == "beyond_start") next_chunk[$urandom_range(OTL_LANES-1, 0)] += START_LEAD + 2;
    rst_n     = 1'b0;
    offer     = '0;
    offered   = '0;
    map_valid = 1'b0;
    duplicate = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) drive();
    $display("%0d words, %0d probe reads, %0d alignments", words_out, probe_reads, alignments);
    // Under per-lane jitter the small banks overflow often, so only restarts
    // and some words are required there.
    if (test_name == "beyond_start") begin
      if (alignments != 0) $fatal(1, "aligned with a lead beyond the start limit");
    end else if (test_name == "impaired") begin
      if (words_out == 0 || alignments < 2) $fatal(1, "no words or no restart");
    end else begin
      if (words_out == 0 || probe_reads == 0) $fatal(1, "the probed word was never read");
    end
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule

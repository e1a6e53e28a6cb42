// Simulation of the lane harness with its assertions as concurrent SVA.

module tb_formal_otl_lane;
  import bdo_otl_pkg::*;

  localparam int unsigned POSITION = 2;
  localparam int unsigned FRAME_WORDS = 16;  // lane words per lane frame of the harness
  localparam int unsigned FRAME_BITS = FRAME_WORDS * LANE_WORD_BITS;
  localparam int unsigned FRAMES = 12;
  localparam int unsigned NOISE_WORDS = 3000;
  localparam int unsigned STOP_CYCLES = 40;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  logic            clk;
  logic            rst_n;
  lane_rx_t        lane_rx;
  logic            period_tick;
  logic            stop_tick;
  string           test_name;
  int unsigned     seed;
  int unsigned     lead;  // lane bits ahead of the first lane frame
  longint unsigned position;  // next lane bit
  int unsigned     declared;
  int unsigned     candidates;
  int unsigned     stops;

  bdo_formal_otl_lane #(
      .POSITION         (POSITION),
      .LANE_FRAME_LENGTH(FRAME_WORDS)
  ) u_harness (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_rx    (lane_rx),
      .period_tick(period_tick),
      .stop_tick  (stop_tick)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.in_frame_declared) declared++;
    if (rst_n && u_harness.dut_candidate) candidates++;
  end

  // LANE STREAM
  // Lane frame bytes: OA1 OA1 OA1 OA2 OA2, the LLM, the MFAS as sent, then payload
  function automatic bit stream_bit(input longint unsigned index, input bit framed);
    longint unsigned in_frame;
    int unsigned byte_index;
    int unsigned frame;
    bit [7:0] value;
    if (!framed || index < longint'(lead)) return 1'($urandom);
    in_frame   = (index - longint'(lead)) % longint'(FRAME_BITS);
    frame      = int'((index - longint'(lead)) / longint'(FRAME_BITS));
    byte_index = int'(in_frame / 8);
    case (byte_index)
      0, 1, 2: value = 8'hF6;
      3, 4: value = 8'h28;
      5: value = 8'(2 * frame);
      6: value = 8'(2 * frame + 7) ^ MFAS_KEY;
      default: return 1'($urandom);
    endcase
    return value[7-int'(in_frame%8)];
  endfunction

  // Physical words with random gaps. The harness position carries the stream,
  // the other four positions carry noise. Planted search patterns are 20 to 40
  // words apart, so none can confirm another.
  task automatic send_words(input int unsigned words, input bit framed, input bit plant);
    lane_rx_t word;
    lane_data_t lane_bits;
    longint unsigned plant_at;
    longint unsigned next_plant;
    next_plant = position + longint'(LANE_WORD_BITS * $urandom_range(40, 20));
    plant_at   = '1;
    for (int unsigned count = 0; count < words; count++) begin
      while ($urandom_range(
          7, 0
      ) == 0) begin
        lane_rx <= '0;
        @(posedge clk);
      end
      if (plant && position == next_plant) begin
        plant_at   = position + longint'($urandom_range(LANE_WORD_BITS - 1, 0));
        next_plant = position + longint'(LANE_WORD_BITS * $urandom_range(40, 20));
      end
      for (int b = 0; b < LANE_WORD_BITS; b++) begin
        longint unsigned index = position + longint'(b);
        if (index >= plant_at && index < plant_at + 32) begin
          lane_bits[LANE_WORD_BITS-1-b] = LANE_SEARCH_PATTERN[31-int'(index-plant_at)];
        end else begin
          lane_bits[LANE_WORD_BITS-1-b] = stream_bit(index, framed);
        end
      end
      position += longint'(LANE_WORD_BITS);
      word.valid = 1'b1;
      word.data  = PHY_WORD_BITS'({$urandom, $urandom, $urandom});
      for (int b = 0; b < LANE_WORD_BITS; b++) begin
        word.data[PHY_WORD_BITS-1-PHY_POSITIONS*b-POSITION] = lane_bits[LANE_WORD_BITS-1-b];
      end
      lane_rx <= word;
      @(posedge clk);
    end
    lane_rx <= '0;
    @(posedge clk);
  endtask

  // A stopped lane: idle cycles with one stop tick once the pipeline is empty
  task automatic stop_lane();
    lane_rx <= '0;
    repeat ($urandom_range(STOP_CYCLES, 4)) @(posedge clk);
    stop_tick <= 1'b1;
    @(posedge clk);
    stop_tick <= 1'b0;
    stops++;
  endtask

  always @(posedge clk) begin
    period_tick <= $urandom_range(31, 0) == 0;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    lead       = $urandom_range(FRAME_BITS - 1, 0);
    position   = 0;
    declared   = 0;
    candidates = 0;
    stops      = 0;
    rst_n      = 1'b0;
    lane_rx    = '0;
    stop_tick  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "frames": begin
        send_words(FRAMES * FRAME_WORDS, 1'b1, 1'b0);
        repeat (10) @(posedge clk);
        if (declared == 0) $fatal(1, "IF never declared, lead %0d bits", lead);
      end
      "noise": begin
        send_words(NOISE_WORDS, 1'b0, 1'b1);
        repeat (10) @(posedge clk);
        if (candidates == 0) $fatal(1, "no candidate on planted patterns");
        if (declared != 0) $fatal(1, "IF declared on noise");
      end
      "stops": begin
        for (int round = 0; round < 80; round++) begin
          send_words($urandom_range(FRAME_WORDS + 4, 1), 1'b1, 1'b0);
          stop_lane();
        end
        send_words(FRAMES * FRAME_WORDS, 1'b1, 1'b0);
        repeat (10) @(posedge clk);
        if (declared == 0) $fatal(1, "IF never declared after the stops");
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("%0d candidates, %0d IF declarations, %0d stop ticks", candidates, declared, stops);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule

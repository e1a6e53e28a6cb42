// Gate-level testbench of the OTL netlist, looped back through lane skew from an all-X start.

`timescale 1ns / 10ps

module tb_otl_netlist;

  localparam int TX_LATENCY = 6;
  localparam int MAX_CYCLES = 60000;
  localparam int ALIGN_FRAMES = 90;  // transmit frames allowed before the first received word
  localparam int STROBE_FRAME = 62;  // every lane has counted a lane frame by then
  localparam int RX_IDLE_CYCLES = 64;
  localparam int SKEW_TOLERANCE = 8;  // lane words, chunk steps and the write schedule
  localparam logic [63:0] SEED = 64'h0B0D_A1E0_7C4D_2026;

  // FRAME AND LANE FORMAT
  localparam int FRAME_WORDS = 408;
  localparam int FRAME_CHUNKS = 2040;
  localparam int PHY_LANES = 4;
  localparam int OTL_LANES = 20;
  localparam int PHY_WORD_BITS = 80;
  localparam int LANE_WORD_BITS = 16;
  localparam int DELAY_BITS = 4096;  // longest bit delay of the skew model
  localparam logic [47:0] FAS = 48'hF6F6_F628_2828;
  localparam logic [7:0] MFAS_KEY = 8'hFF;

  // REGISTER OFFSETS
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] TX_CTRL = 16'h0110;
  localparam logic [15:0] BLOCK_STATUS = 16'h0200;
  localparam logic [15:0] LANE_STATUS = 16'h0280;
  localparam logic [15:0] LANE_SKEW = 16'h0300;
  localparam logic [15:0] BLOCK_STICKY = 16'h0400;
  localparam logic [15:0] FAS_COUNT = 16'h0800;
  localparam logic [15:0] LLM_COUNT = 16'h0880;
  localparam logic [15:0] MFAS_COUNT = 16'h0900;

  localparam logic [31:0] ID_VALUE = 32'hBD01_0101;
  localparam logic [31:0] ALIGNED = 32'h0000_0001;
  localparam logic [31:0] TX_EVENT_BITS = 32'h0000_0700;
  localparam logic [31:0] COUNTERS_LATCHED = 32'h0001_0000;

  // SKEW MODEL
  // Receive lane p carries transmit lane lane_source(p), delayed by
  // lane_delay(p) bits. The delays differ modulo 5, so every physical lane
  // also moves its logical lanes to other receive positions. Every lane keeps
  // the transmit valid, so the lanes differ in delay and not in gaps.
  function automatic int lane_source(input int lane);
    case (lane)
      0: return 2;
      1: return 0;
      2: return 3;
      default: return 1;
    endcase
  endfunction

  function automatic int lane_delay(input int lane);
    case (lane)
      0: return 1204;
      1: return 37;
      2: return 3960;
      default: return 2718;
    endcase
  endfunction

  // PORTS
  // Struct ports are flat vectors in the netlist, most significant field first
  logic         clk;
  logic         rst_n;
  logic [323:0] lane_rx;
  wire  [321:0] otu_rx;
  logic         lane_tx_slot;
  wire  [320:0] lane_tx;
  wire          otu_tx_slot;
  logic [321:0] otu_tx;
  logic [ 57:0] apb_req;
  wire  [ 33:0] apb_rsp;
  logic         one_second;
  wire          irq;

  bdo_otl_top dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_rx     (lane_rx),
      .otu_rx      (otu_rx),
      .lane_tx_slot(lane_tx_slot),
      .lane_tx     (lane_tx),
      .otu_tx_slot (otu_tx_slot),
      .otu_tx      (otu_tx),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .one_second  (one_second),
      .irq         (irq)
  );

  // Port fields
  wire otu_rx_valid = otu_rx[321];
  wire [319:0] otu_rx_data = otu_rx[320:1];
  wire otu_rx_sof = otu_rx[0];
  wire lane_tx_valid = lane_tx[320];
  wire pready = apb_rsp[33];
  wire [31:0] prdata = apb_rsp[32:1];
  wire pslverr = apb_rsp[0];

  wire [6:0] controls = {
    otu_rx_valid, otu_rx_sof, otu_tx_slot, lane_tx_valid, pready, pslverr, irq
  };

  // STREAM
  // Frame f of the stream is fixed by the seed, so the checker builds every
  // word again. Word 0 carries the FAS and the MFAS scrambled with 0xFF, as
  // the FEC encoder leaves them, and OA2 in byte 5, where the block puts the LLM.
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] mixed;
    mixed = value + 64'h9E37_79B9_7F4A_7C15;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic logic [319:0] stream_word(input int frame, input int index);
    logic [319:0] word;
    logic [ 63:0] chunk;
    for (int i = 0; i < 5; i++) begin
      chunk = mix64(SEED ^ mix64(64'(frame) * FRAME_CHUNKS + 64'(5 * index + i)));
      word[319-64*i-:64] = chunk;
    end
    if (index == 0) word[319-:56] = {FAS, 8'(frame) ^ MFAS_KEY};
    return word;
  endfunction

  // CLOCK
  int cycle = 0;
  int reset_exit = -1;  // cycle count at cycle 0
  int errors = 0;
  int reported = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  task automatic fail_check(input string message);
    errors = errors + 1;
    if (reported < 20) $display("ERROR cycle %0d: %s", cycle - reset_exit, message);
    reported = reported + 1;
  endtask

  // TESTBENCH STATE
  bit in_reset_check = 1'b0;
  bit out_of_reset_check = 1'b0;
  int unknown_cycles = 0;
  int first_unknown = 0;
  int last_unknown = 0;

  bit slots_on = 1'b0;
  logic [31:0] random_state = 32'h2545_F491;
  int slot_credit = 0;
  logic [TX_LATENCY+3:0] slot_history = '0;  // bit i is the slot of i cycles ago
  int tx_frame = 0;
  int tx_word = 0;

  logic [DELAY_BITS+PHY_WORD_BITS-1:0] line_bits[PHY_LANES];

  bit rx_locked = 1'b0;
  int rx_frame = 0;
  int rx_word = 0;
  int rx_idle = 0;
  int rx_words = 0;
  int first_rx_frame = 0;
  int max_lag = 0;

  // CYCLE
  // Inputs change half a cycle after the edge that samples them. Outputs are
  // read 0.2 ns after the falling edge, once otu_tx_slot has followed the slot.
  always @(negedge clk) begin
    logic [ 79:0] phy_word;
    logic [319:0] expected;
    logic [  7:0] mfas;
    int           lag;

    cycle = cycle + 1;
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);

    // Slot pattern
    // The slots keep the OTU4 rate of 408 words in 467 cycles. One slot in
    // four that is due is held back, up to a backlog of four, so the gaps
    // come single and clustered.
    lane_tx_slot = 1'b0;
    if (slots_on) begin
      slot_credit = slot_credit + FRAME_WORDS;
      if (slot_credit >= 467 && (random_state[1:0] != 2'b00 || slot_credit >= 4 * 467)) begin
        lane_tx_slot = 1'b1;
        slot_credit  = slot_credit - 467;
      end
    end

    #0.2;

    // Known control outputs
    if (in_reset_check && controls !== 7'b0 || out_of_reset_check && ^controls === 1'bx) begin
      if (unknown_cycles == 0) begin
        first_unknown = cycle - reset_exit;
        $display(
            "ERROR cycle %0d: control outputs %b (otu_rx valid, sof, otu_tx_slot, lane_tx valid, pready, pslverr, irq), %s",
            cycle - reset_exit, controls, out_of_reset_check ? "unknown" : "not at reset value");
      end
      unknown_cycles = unknown_cycles + 1;
      last_unknown   = cycle - reset_exit;
    end

    if (out_of_reset_check) begin
      // Transmit timing
      slot_history = {slot_history[TX_LATENCY+2:0], otu_tx_slot === 1'b1};
      if (otu_tx_slot !== lane_tx_slot)
        fail_check($sformatf("otu_tx_slot %b with lane_tx_slot %b", otu_tx_slot, lane_tx_slot));
      if (lane_tx_valid !== slot_history[TX_LATENCY+3])
        fail_check($sformatf(
                   "lane_tx valid %b, slot %0d cycles earlier %b",
                   lane_tx_valid,
                   TX_LATENCY + 3,
                   slot_history[TX_LATENCY+3]
                   ));
      if (irq !== 1'b0) fail_check($sformatf("irq %b with every mask clear", irq));

      // Answer of the slot TX_LATENCY cycles ago
      otu_tx = '0;
      if (slot_history[TX_LATENCY]) begin
        if (tx_word == 0 && tx_frame % 10 == 0)
          $display("cycle %0d: transmit frame %0d", cycle - reset_exit, tx_frame);
        otu_tx  = {1'b1, stream_word(tx_frame, tx_word), tx_word == 0};
        tx_word = tx_word + 1;
        if (tx_word == FRAME_WORDS) begin
          tx_word  = 0;
          tx_frame = tx_frame + 1;
        end
      end

      // Lane skew
      for (int p = 0; p < PHY_LANES; p++) begin
        lane_rx[81*p+80] = lane_tx_valid === 1'b1;
        if (lane_tx_valid === 1'b1) begin
          phy_word = lane_tx[80*lane_source(p)+:80];
          line_bits[p] = {line_bits[p][DELAY_BITS-1:0], phy_word};
          lane_rx[81*p+:80] = line_bits[p][lane_delay(p)+:80];
        end
      end

      // Receive check
      if (otu_rx_valid === 1'b1) begin
        rx_idle = 0;
        if (!rx_locked) begin
          mfas = otu_rx_data[271:264] ^ MFAS_KEY;
          rx_frame = tx_frame - int'(8'(tx_frame - int'(mfas)));
          rx_word = 0;
          first_rx_frame = rx_frame;
          rx_locked = 1'b1;
          $display("cycle %0d: first received word, frame %0d, after %0d transmit frames",
                   cycle - reset_exit, rx_frame, tx_frame);
        end
        expected = stream_word(rx_frame, rx_word);
        if (otu_rx_data !== expected || otu_rx_sof !== (rx_word == 0))
          fail_check($sformatf(
                     "otu_rx word %0d of frame %0d: sof %b data %h, expected sof %b data %h",
                     rx_word,
                     rx_frame,
                     otu_rx_sof,
                     otu_rx_data,
                     rx_word == 0,
                     expected
                     ));
        rx_words = rx_words + 1;
        rx_word  = rx_word + 1;
        if (rx_word == FRAME_WORDS) begin
          rx_word  = 0;
          rx_frame = rx_frame + 1;
        end
        lag = (tx_frame - rx_frame) * FRAME_WORDS + tx_word - rx_word;
        if (lag > max_lag) max_lag = lag;
      end else if (rx_locked) begin
        rx_idle = rx_idle + 1;
        if (rx_idle == RX_IDLE_CYCLES)
          fail_check($sformatf("no otu_rx word in %0d cycles once aligned", RX_IDLE_CYCLES));
      end
    end

    if (cycle > MAX_CYCLES) begin
      $display("NETLIST FAIL: cycle limit %0d reached", MAX_CYCLES);
      $fatal(1);
    end
  end

  // APB MASTER
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    apb_req = {1'b1, 1'b0, write, address, wdata, 4'hF, 3'b000};
    @(negedge clk);
    apb_req[56] = 1'b1;
    waited = 0;
    #0.2;
    while (pready !== 1'b1) begin
      waited = waited + 1;
      if (waited > 100) begin
        $display("NETLIST FAIL: no PREADY for address %h", address);
        $fatal(1);
      end
      @(negedge clk);
      #0.2;
    end
    rdata = prdata;
    if (pslverr !== 1'b0) fail_check($sformatf("PSLVERR %b at address %h", pslverr, address));
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    apb(1'b1, address, data, ignored);
  endtask

  task automatic read_reg(input logic [15:0] address, output logic [31:0] value);
    apb(1'b0, address, 32'h0, value);
  endtask

  task automatic expect_reg(input logic [15:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    read_reg(address, value);
    if (value !== expected) fail_check($sformatf("%s is %h, expected %h", name, value, expected));
  endtask

  // STATUS OF EVERY POSITION
  // Receive position 5p + q takes logical lane 5s + ((q - d) mod 5) of
  // transmit lane s delayed by d bits. Its skew is the largest delay less its
  // own, in lane words of 80 line bits.
  task automatic check_positions();
    logic [31:0] value;
    int most_delay;
    int number;
    int skew;
    most_delay = 0;
    for (int p = 0; p < PHY_LANES; p++) if (lane_delay(p) > most_delay) most_delay = lane_delay(p);
    for (int p = 0; p < PHY_LANES; p++) begin
      for (int q = 0; q < 5; q++) begin
        number = 5 * lane_source(p) + (q - lane_delay(p) % 5 + 5) % 5;
        expect_reg(LANE_STATUS + 16'(4 * (5 * p + q)), 32'h0000_8080 | 32'(number) << 8, $sformatf(
                   "LANE_STATUS[%0d]", 5 * p + q));
        read_reg(LANE_SKEW + 16'(4 * (5 * p + q)), value);
        skew = (most_delay - lane_delay(p)) / PHY_WORD_BITS;
        $display("position %2d: lane %2d, skew %3d lane words, expected %3d", 5 * p + q, number,
                 value, skew);
        if (value > 32'd255 || int'(value) > skew + SKEW_TOLERANCE || int'(value) < skew - SKEW_TOLERANCE)
          fail_check($sformatf(
                     "LANE_SKEW[%0d] is %0d, expected %0d within %0d",
                     5 * p + q,
                     value,
                     skew,
                     SKEW_TOLERANCE
                     ));
      end
    end
  endtask

  task automatic check_counters();
    for (int position = 0; position < OTL_LANES; position++) begin
      expect_reg(FAS_COUNT + 16'(4 * position), 32'h0, $sformatf("FAS_COUNT[%0d]", position));
      expect_reg(LLM_COUNT + 16'(4 * position), 32'h0, $sformatf("LLM_COUNT[%0d]", position));
      expect_reg(MFAS_COUNT + 16'(4 * position), 32'h0, $sformatf("MFAS_COUNT[%0d]", position));
    end
  endtask

  // STEPS
  initial begin
    logic [31:0] value;
    int polls;
    rst_n = 1'b1;
    lane_tx_slot = 1'b0;
    lane_rx = '0;
    otu_tx = '0;
    apb_req = '0;
    one_second = 1'b0;
    for (int p = 0; p < PHY_LANES; p++)
    for (int i = 0; i < (DELAY_BITS + PHY_WORD_BITS) / 64 + 1; i++)
    line_bits[p] = {line_bits[p], mix64(SEED + 64'(1000 * p + i))};

    // The clock runs on the all-X state before reset arrives
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    in_reset_check = 1'b1;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // The block leaves reset on the second rising edge after rst_n rises
    @(posedge clk);
    @(posedge clk);
    reset_exit = cycle + 1;
    @(negedge clk);
    in_reset_check = 1'b0;
    out_of_reset_check = 1'b1;

    // CONFIGURATION
    expect_reg(ID, ID_VALUE, "ID");
    write_reg(TX_CTRL, 32'(TX_LATENCY));
    expect_reg(TX_CTRL, 32'(TX_LATENCY), "TX_CTRL");
    slots_on = 1'b1;

    // ALIGNMENT
    while (!rx_locked) begin
      if (tx_frame >= ALIGN_FRAMES) begin
        $display("NETLIST FAIL: no received word after %0d transmit frames", tx_frame);
        $fatal(1);
      end
      @(negedge clk);
    end

    // ERROR COUNTERS
    // The first latch holds every error since reset.
    while (rx_frame < STROBE_FRAME) @(negedge clk);
    read_reg(BLOCK_STICKY, value);
    if (value & TX_EVENT_BITS) fail_check($sformatf("BLOCK_STICKY %h has transmit events", value));
    @(negedge clk);
    one_second = 1'b1;
    @(negedge clk);
    one_second = 1'b0;
    polls = 0;
    value = '0;
    while (!(value & COUNTERS_LATCHED)) begin
      if (polls > 20) begin
        $display("NETLIST FAIL: no counter latch");
        $fatal(1);
      end
      read_reg(BLOCK_STICKY, value);
      polls = polls + 1;
    end
    check_counters();

    // STATUS
    expect_reg(BLOCK_STATUS, ALIGNED, "BLOCK_STATUS");
    check_positions();
    read_reg(BLOCK_STICKY, value);
    if (value & TX_EVENT_BITS) fail_check($sformatf("BLOCK_STICKY %h has transmit events", value));
    expect_reg(BLOCK_STATUS, ALIGNED, "BLOCK_STATUS");

    if (unknown_cycles > 0)
      fail_check($sformatf(
                 "control outputs unknown or off their reset value in %0d cycles, from cycle %0d to %0d",
                 unknown_cycles,
                 first_unknown,
                 last_unknown
                 ));
    if (rx_words < 10 * FRAME_WORDS) fail_check($sformatf("only %0d words received", rx_words));
    $display(
        "%0d cycles from reset exit, %0d transmit frames, %0d words received in %0d frames from frame %0d, largest lag %0d words",
        cycle - reset_exit, tx_frame, rx_words, rx_frame - first_rx_frame, first_rx_frame, max_lag);
    if (errors == 0) begin
      $display("NETLIST PASS: %0d cycles, %0d frames compared", cycle - reset_exit,
               rx_frame - first_rx_frame);
      $finish;
    end
    $display("NETLIST FAIL: %0d errors", errors);
    $fatal(1);
  end

endmodule

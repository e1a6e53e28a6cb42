// Gate-level testbench of the synthesized default build, in loopback from an all-X start.

`timescale 1ns / 10ps

module tb_netlist;

  localparam int CLIENT_LATENCY = 2;
  localparam int MAX_CYCLES = 40000;
  localparam int ERROR_WORD = 50;  // an OPU word of row 1

  // REGISTER OFFSETS
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] TX_CTRL = 16'h0108;
  localparam logic [15:0] TRAIL_CTRL = 16'h0200;
  localparam logic [15:0] ALIGN_STATUS = 16'h0300;
  localparam logic [15:0] ACTION_STATUS = 16'h0304;
  localparam logic [15:0] PT_STATUS = 16'h0308;
  localparam logic [15:0] DEFECT_STATUS = 16'h0400;
  localparam logic [15:0] ALIGN_STICKY = 16'h0500;
  localparam logic [15:0] ACTION_STICKY = 16'h0504;
  localparam logic [15:0] DEFECT_STICKY = 16'h0540;
  localparam logic [15:0] NEAR_END_COUNT = 16'h0800;
  localparam logic [15:0] FAR_END_COUNT = 16'h0804;

  localparam logic [31:0] ID_VALUE = 32'hBD00_0101;
  localparam logic [31:0] PT_RESET = 32'h0000_0007;
  localparam logic [31:0] TERMINATE_NORMAL_STAT = 32'h0000_1002;

  // PORTS
  // Struct ports of bdo_top are flat vectors in the netlist, most significant field first
  logic         clk;
  logic         rst_n;
  logic [320:0] line_rx;
  logic [  9:0] fec_sideband;
  wire  [331:0] client_rx;
  wire  [ 18:0] client_tx_req;
  logic [320:0] client_tx_rsp;
  logic         line_tx_slot;
  wire  [321:0] line_tx;
  wire  [ 26:0] gcc_rx;
  logic [  2:0] gcc_rx_ready;
  logic [ 26:0] gcc_tx;
  wire  [  2:0] gcc_tx_ready;
  logic [ 57:0] apb_req;
  wire  [ 33:0] apb_rsp;
  logic         one_second;
  wire          irq;

  bdo_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_rx      (line_rx),
      .fec_sideband (fec_sideband),
      .client_rx    (client_rx),
      .client_tx_req(client_tx_req),
      .client_tx_rsp(client_tx_rsp),
      .line_tx_slot (line_tx_slot),
      .line_tx      (line_tx),
      .gcc_rx       (gcc_rx),
      .gcc_rx_ready (gcc_rx_ready),
      .gcc_tx       (gcc_tx),
      .gcc_tx_ready (gcc_tx_ready),
      .apb_req      (apb_req),
      .apb_rsp      (apb_rsp),
      .one_second   (one_second),
      .irq          (irq)
  );

  // Port fields
  wire line_tx_valid = line_tx[321];
  wire [319:0] line_tx_data = line_tx[320:1];
  wire line_tx_sof = line_tx[0];
  wire request_valid = client_tx_req[18];
  wire [1:0] request_row = client_tx_req[16:15];
  wire [6:0] request_word = client_tx_req[14:8];
  wire pready = apb_rsp[33];
  wire [31:0] prdata = apb_rsp[32:1];
  wire pslverr = apb_rsp[0];

  // Outputs with a value in reset, and every control output once out of reset
  wire [10:0] reset_controls = {
    client_rx[331],
    client_tx_req[18],
    line_tx_valid,
    gcc_rx[26],
    gcc_rx[17],
    gcc_rx[8],
    gcc_tx_ready,
    pready,
    pslverr,
    irq
  };
  wire [3:0] other_controls = {client_rx[10], client_rx[0], client_tx_req[17], line_tx_sof};

  // CLOCK AND CYCLE COUNT
  int cycle = 0;
  int errors = 0;
  int frames = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (line_tx_valid === 1'b1 && line_tx_sof === 1'b1) frames <= frames + 1;
    if (cycle > MAX_CYCLES) begin
      $display("NETLIST FAIL: cycle limit %0d reached", MAX_CYCLES);
      $fatal(1);
    end
  end

  // KNOWN CONTROL OUTPUTS
  bit in_reset_check = 1'b0;
  bit out_of_reset_check = 1'b0;
  int unknown_cycles = 0;
  int first_unknown = 0;
  int last_unknown = 0;

  always @(negedge clk) begin
    if (in_reset_check && ^reset_controls === 1'bx
        || out_of_reset_check && ^other_controls === 1'bx) begin
      if (unknown_cycles == 0) begin
        first_unknown = cycle;
        $display("ERROR cycle %0d: control output unknown, reset values %b, others %b", cycle,
                 reset_controls, other_controls);
      end
      unknown_cycles = unknown_cycles + 1;
      last_unknown   = cycle;
    end
  end

  // LINE LOOPBACK
  // Slots take seven cycles of eight, a little above the frame rate. One bit
  // of one OPU word is flipped on the loop when an error is armed.
  bit  slots_on = 1'b0;
  bit  error_armed = 1'b0;
  int  tx_word = 0;

  wire flip = error_armed && line_tx_valid && !line_tx_sof && tx_word == ERROR_WORD;

  always @(posedge clk) begin
    if (line_tx_valid === 1'b1) tx_word <= line_tx_sof ? 1 : tx_word + 1;
    if (flip) error_armed <= 1'b0;
  end

  always @* begin
    line_tx_slot = slots_on && cycle % 8 != 7;
    line_rx = {line_tx_valid, line_tx_data ^ 320'(flip)};
  end

  // CLIENT MAPPER
  // Every byte of a client word carries its row and word number.
  logic [CLIENT_LATENCY-1:0] pending_valid;
  logic [CLIENT_LATENCY-1:0][1:0] pending_row;
  logic [CLIENT_LATENCY-1:0][6:0] pending_word;

  always @(posedge clk) begin
    pending_valid <= {pending_valid, request_valid === 1'b1};
    pending_row   <= {pending_row, request_row};
    pending_word  <= {pending_word, request_word};
  end

  always @* begin
    client_tx_rsp = {
      pending_valid[CLIENT_LATENCY-1],
      {40{pending_row[CLIENT_LATENCY-1], pending_word[CLIENT_LATENCY-1][5:0]}}
    };
  end

  // APB MASTER
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    int waited;
    @(posedge clk) #0.1;
    apb_req = {1'b1, 1'b0, write, address, wdata, 4'hF, 3'b000};
    @(posedge clk) #0.1;
    apb_req[56] = 1'b1;
    waited = 0;
    @(negedge clk);
    while (pready !== 1'b1) begin
      waited = waited + 1;
      if (waited > 1000) begin
        $display("NETLIST FAIL: no PREADY for address %h", address);
        $fatal(1);
      end
      @(negedge clk);
    end
    rdata = prdata;
    if (pslverr !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR: PSLVERR %b at address %h", pslverr, address);
    end
    @(posedge clk) #0.1;
    apb_req = '0;
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    apb(1'b1, address, data, ignored);
  endtask

  task automatic expect_reg(input logic [15:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    apb(1'b0, address, 32'h0, value);
    $display("%-24s %h", name, value);
    if (value !== expected) begin
      errors = errors + 1;
      $display("ERROR: %s is %h, expected %h", name, value, expected);
    end
  endtask

  // STEPS
  task automatic wait_frames(input int count);
    int target;
    target = frames + count;
    while (frames < target) @(posedge clk);
  endtask

  task automatic pulse_one_second();
    @(posedge clk) #0.1;
    one_second = 1'b1;
    @(posedge clk) #0.1;
    one_second = 1'b0;
  endtask

  task automatic check_trails(input logic [31:0] count);
    for (int t = 0; t < 2; t++) begin
      expect_reg(NEAR_END_COUNT + 16'(8 * t), count, $sformatf("NEAR_END_COUNT[%0d]", t));
      expect_reg(FAR_END_COUNT + 16'(8 * t), count, $sformatf("FAR_END_COUNT[%0d]", t));
    end
    for (int t = 0; t < 8; t++)
      expect_reg(DEFECT_STATUS + 16'(4 * t), 32'h0, $sformatf("DEFECT_STATUS[%0d]", t));
    expect_reg(ALIGN_STATUS, 32'h0, "ALIGN_STATUS");
    expect_reg(ACTION_STATUS, 32'h0, "ACTION_STATUS");
    expect_reg(PT_STATUS, PT_RESET, "PT_STATUS");
  endtask

  initial begin
    logic [31:0] value;
    int polls;
    rst_n = 1'b1;
    fec_sideband = '0;
    gcc_rx_ready = '1;
    gcc_tx = '0;
    apb_req = '0;
    one_second = 1'b0;
    pending_valid = '0;

    // Clock runs on the all-X state before reset arrives
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b0;
    @(negedge clk);
    in_reset_check = 1'b1;
    repeat (5) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // The block leaves reset on the second rising edge after rst_n rises
    repeat (2) @(posedge clk);
    @(negedge clk);
    out_of_reset_check = 1'b1;
    repeat (2) @(posedge clk);

    // CONFIGURATION
    expect_reg(ID, ID_VALUE, "ID");
    write_reg(TX_CTRL, 32'(CLIENT_LATENCY));
    write_reg(TRAIL_CTRL, TERMINATE_NORMAL_STAT);
    write_reg(TRAIL_CTRL + 16'd4, TERMINATE_NORMAL_STAT);
    slots_on = 1'b1;

    // ALIGNMENT
    polls = 0;
    value = '1;
    while (value !== 32'h0) begin
      if (polls > 100) begin
        $display("NETLIST FAIL: ALIGN_STATUS %h, loop never in frame", value);
        $fatal(1);
      end
      wait_frames(1);
      apb(1'b0, ALIGN_STATUS, 32'h0, value);
      polls = polls + 1;
    end
    $display("in frame and multiframe after %0d transmit frames", frames);

    // CLEAN LOOP
    // Start-up BDI and BEI settle first, then one latch period must count nothing.
    wait_frames(8);
    write_reg(ALIGN_STICKY, '1);
    write_reg(ACTION_STICKY, '1);
    write_reg(DEFECT_STICKY, '1);
    write_reg(DEFECT_STICKY + 16'd4, '1);
    pulse_one_second();
    wait_frames(4);
    pulse_one_second();
    wait_frames(3);
    check_trails(32'h0);
    expect_reg(ALIGN_STICKY, 32'h0, "ALIGN_STICKY");
    expect_reg(ACTION_STICKY, 32'h0, "ACTION_STICKY");
    expect_reg(DEFECT_STICKY, 32'h0, "DEFECT_STICKY[0]");
    expect_reg(DEFECT_STICKY + 16'd4, 32'h0, "DEFECT_STICKY[1]");

    // ONE BIT ERROR
    // A flipped OPU bit is one SM and one PM violation, and returns as one BEI each.
    pulse_one_second();
    wait_frames(2);
    error_armed = 1'b1;
    wait_frames(6);
    pulse_one_second();
    wait_frames(3);
    check_trails(32'h1);

    if (unknown_cycles > 0) begin
      errors = errors + 1;
      $display("ERROR: control outputs unknown in %0d cycles, from cycle %0d to %0d",
               unknown_cycles, first_unknown, last_unknown);
    end
    if (errors == 0) begin
      $display("NETLIST PASS: %0d cycles, %0d transmit frames", cycle, frames);
      $finish;
    end
    $display("NETLIST FAIL: %0d errors", errors);
    $fatal(1);
  end

endmodule

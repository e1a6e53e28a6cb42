// Frame period tick and stopped-lane ticks of the OTL4.4 receive lanes.

module bdo_otl_rx_timer
  import bdo_otl_pkg::*;
#(
    parameter type lane_rx_t = bdo_otl_pkg::lane_rx_t
) (
    input  logic                     clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the valids are timed
    input  lane_rx_t [PHY_LANES-1:0] lane_rx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  period_t                  frame_period,
    output logic                     period_tick,
    output logic     [PHY_LANES-1:0] stop_tick
);

  localparam int unsigned IDLE_W = $bits(period_t) + $clog2(LANE_FRAME_FRAMES);

  typedef logic [IDLE_W-1:0] idle_t;

  // FRAME PERIOD
  period_t period_count;
  logic    period_end;

  assign period_end = period_count >= frame_period - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count <= '0;
      period_tick  <= 1'b0;
    end else begin
      period_count <= period_end ? '0 : period_count + 1'b1;
      period_tick  <= period_end;
    end
  end

  // STOPPED LANES
  // One lane frame period is 20 frame periods. The limit is shared by the four
  // lanes and follows a register write one cycle late.
  idle_t stop_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_last <= idle_t'(LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT - 1);
    end else begin
      stop_last <= (idle_t'(frame_period) << 4) + (idle_t'(frame_period) << 2) - 1'b1;
    end
  end

  for (genvar phy = 0; phy < PHY_LANES; phy++) begin : g_phy
    idle_t idle_count;  // idle cycles since the last word or tick
    logic  stop_end;

    assign stop_end = !lane_rx[phy].valid && idle_count >= stop_last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_count     <= '0;
        stop_tick[phy] <= 1'b0;
      end else begin
        idle_count     <= (lane_rx[phy].valid || stop_end) ? '0 : idle_count + 1'b1;
        stop_tick[phy] <= stop_end;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_period_tick_single :
  assert property (period_tick && frame_period > period_t'(1) |=> !period_tick);

  a_stop_limit :
  assert property (##1 stop_last == $past(
      (idle_t'(frame_period) << 4) + (idle_t'(frame_period) << 2) - 1'b1
  ));

  for (genvar phy = 0; phy < PHY_LANES; phy++) begin : g_check
    a_stop_after_idle :
    assert property (stop_tick[phy] |-> $past(!lane_rx[phy].valid));

    a_idle_cleared :
    assert property (lane_rx[phy].valid |=> g_phy[phy].idle_count == '0 && !stop_tick[phy]);
  end

  a_known_outputs :
  assert property (!$isunknown({period_tick, stop_tick}));
`endif

endmodule

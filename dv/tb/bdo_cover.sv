// Cover points of the test plan, bound into the design under test.

`include "bdo_cover_macros.svh"

module bdo_cover_top
  import bdo_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input bdo_status_t   status,
    input bdo_events_t   events,
    input bdo_ctrl_t     ctrl,
    input slot_t         slot,
    input fec_sideband_t fec_sideband,
    input logic          one_second,
    input logic          line_tx_valid,
    input logic          irq
);

  localparam int unsigned FIRST_TCM = 2;
  localparam int unsigned SLOT_IDS = 13;
  localparam logic [SLOT_IDS-1:0] TRAIL_SLOT_IDS = 13'b0_0011_1101_1101;

  // TCM EDGES OF ANY LEVEL
  trail_defects_t [MAX_TRAILS-1:0] raw_q;
  trail_defects_t                  tcm_rise;
  trail_defects_t                  tcm_fall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) raw_q <= '0;
    else raw_q <= status.raw;
  end

  always_comb begin
    tcm_rise = '0;
    tcm_fall = '0;
    for (int unsigned trail = FIRST_TCM; trail < MAX_TRAILS; trail++) begin
      tcm_rise |= status.raw[trail] & ~raw_q[trail];
      tcm_fall |= raw_q[trail] & ~status.raw[trail];
    end
  end

  // CORRELATION CASES
  logic server_fail;
  logic lof_masked;
  logic lom_masked;
  logic sm_bdi_masked;
  logic pm_tim_masked;
  logic maint_over_pm;

  assign server_fail = status.align.lof || status.align.lom;
  assign lof_masked = status.align.lof && !status.align.lom && status.raw != '0
      && status.correlated == '0;
  assign lom_masked = status.align.lom && !status.align.lof && status.raw != '0
      && status.correlated == '0;
  assign sm_bdi_masked = !server_fail && status.raw[TRAIL_SM].tim && status.raw[TRAIL_SM].bdi
      && !status.correlated[TRAIL_SM].bdi;
  assign pm_tim_masked = !server_fail && status.raw[TRAIL_PM].ais && status.raw[TRAIL_PM].tim
      && !status.correlated[TRAIL_PM].tim;
  assign maint_over_pm = line_tx_valid && ctrl.tx.maint != MAINT_NONE
      && ctrl.trail[TRAIL_PM].mode == MODE_TERMINATE;

  // ALIGNMENT DEFECTS
  `BDO_COVER_EDGES(oof, status.align.oof)
  `BDO_COVER_EDGES(lof, status.align.lof)
  `BDO_COVER_EDGES(oom, status.align.oom)
  `BDO_COVER_EDGES(lom, status.align.lom)

  // SM DEFECTS
  `BDO_COVER_EDGES(sm_tim, status.raw[TRAIL_SM].tim)
  `BDO_COVER_EDGES(sm_bdi, status.raw[TRAIL_SM].bdi)
  `BDO_COVER_EDGES(sm_iae, status.raw[TRAIL_SM].iae)
  `BDO_COVER_EDGES(sm_biae, status.raw[TRAIL_SM].biae)

  // PM DEFECTS
  `BDO_COVER_EDGES(pm_tim, status.raw[TRAIL_PM].tim)
  `BDO_COVER_EDGES(pm_bdi, status.raw[TRAIL_PM].bdi)
  `BDO_COVER_EDGES(pm_lck, status.raw[TRAIL_PM].lck)
  `BDO_COVER_EDGES(pm_oci, status.raw[TRAIL_PM].oci)
  `BDO_COVER_EDGES(pm_ais, status.raw[TRAIL_PM].ais)

  // TCM DEFECTS
  `BDO_COVER(c_tcm_tim_declared, tcm_rise.tim)
  `BDO_COVER(c_tcm_tim_cleared, tcm_fall.tim)
  `BDO_COVER(c_tcm_bdi_declared, tcm_rise.bdi)
  `BDO_COVER(c_tcm_bdi_cleared, tcm_fall.bdi)
  `BDO_COVER(c_tcm_iae_declared, tcm_rise.iae)
  `BDO_COVER(c_tcm_iae_cleared, tcm_fall.iae)
  `BDO_COVER(c_tcm_biae_declared, tcm_rise.biae)
  `BDO_COVER(c_tcm_biae_cleared, tcm_fall.biae)
  `BDO_COVER(c_tcm_lck_declared, tcm_rise.lck)
  `BDO_COVER(c_tcm_lck_cleared, tcm_fall.lck)
  `BDO_COVER(c_tcm_oci_declared, tcm_rise.oci)
  `BDO_COVER(c_tcm_oci_cleared, tcm_fall.oci)
  `BDO_COVER(c_tcm_ais_declared, tcm_rise.ais)
  `BDO_COVER(c_tcm_ais_cleared, tcm_fall.ais)
  `BDO_COVER(c_tcm_ltc_declared, tcm_rise.ltc)
  `BDO_COVER(c_tcm_ltc_cleared, tcm_fall.ltc)

  // PAYLOAD DEFECT AND CORRELATION
  `BDO_COVER_EDGES(plm, status.chan.plm)
  `BDO_COVER(c_lof_masks_defect, lof_masked)
  `BDO_COVER(c_lom_masks_defect, lom_masked)
  `BDO_COVER(c_sm_tim_masks_bdi, sm_bdi_masked)
  `BDO_COVER(c_pm_ais_masks_tim, pm_tim_masked)

  // CONSEQUENT ACTIONS
  `BDO_COVER_EDGES(client_ais, status.action.ais)
  `BDO_COVER_EDGES(client_signal_fail, status.action.signal_fail)
  `BDO_COVER(c_tcm_removed, status.action.tcm_remove != '0)

  // SERVICE SLOTS
  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_slot
    `BDO_COVER(c_overhead, slot.start && slot.id == slot_id_e'(id) && slot.overhead)
    if (TRAIL_SLOT_IDS[id]) begin : g_trail
      `BDO_COVER(c_latch_overhead,
                 slot.start && slot.id == slot_id_e'(id) && slot.overhead && slot.latch)
      `BDO_COVER(c_latch_without_overhead,
                 slot.start && slot.id == slot_id_e'(id) && !slot.overhead && slot.latch)
    end
  end
  `BDO_COVER(c_slot_without_accept, slot.start && slot.overhead && !slot.accept)

  // PASS SLOTS IN A FRAME
  // A trail that a pass or tail ran is served with overhead in the same frame,
  // latching again while PM has not closed the latch, and plainly after it
  logic [SLOT_IDS-1:0] ran_plain_q;
  logic [SLOT_IDS-1:0] latched_plain_q;
  logic                served_again;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ran_plain_q <= '0;
      latched_plain_q <= '0;
    end else if (slot.start) begin
      if (slot.id == SLOT_SM && slot.overhead) ran_plain_q <= '0;
      else if (!slot.overhead) ran_plain_q[slot.id] <= 1'b1;
      if (slot.id == SLOT_PM && slot.latch) latched_plain_q <= '0;
      else if (!slot.overhead && slot.latch) latched_plain_q[slot.id] <= 1'b1;
    end
  end

  assign served_again = slot.start && slot.overhead && ran_plain_q[slot.id];
  `BDO_COVER(c_served_after_pass, served_again && !slot.latch)
  `BDO_COVER(c_second_latch, served_again && slot.latch && latched_plain_q[slot.id])
  `BDO_COVER(c_counters_latched, events.counters_latched)
  `BDO_COVER(c_one_second, one_second)

  // FEC SIDEBAND
  `BDO_COVER(c_fec_corrected, fec_sideband.valid && fec_sideband.corrected != '0)
  `BDO_COVER(c_fec_uncorrectable, fec_sideband.valid && fec_sideband.uncorrectable)

  // CHANNEL EVENTS
  `BDO_COVER(c_pt_change, events.chan.pt_change)
  `BDO_COVER(c_ftfl_change, events.chan.ftfl_change)
  for (genvar level = 0; level < MAX_TRAILS; level++) begin : g_aps
    `BDO_COVER(c_change, events.chan.aps_change[level])
  end
  for (genvar channel = 0; channel < GCC_CHANNELS; channel++) begin : g_gcc
    `BDO_COVER(c_overflow, events.chan.gcc_overflow[channel])
    `BDO_COVER(c_underrun, events.chan.gcc_underrun[channel])
  end

  // TRANSMITTER
  `BDO_COVER(c_maint_ais, line_tx_valid && ctrl.tx.maint == MAINT_AIS)
  `BDO_COVER(c_maint_lck, line_tx_valid && ctrl.tx.maint == MAINT_LCK)
  `BDO_COVER(c_maint_oci, line_tx_valid && ctrl.tx.maint == MAINT_OCI)
  `BDO_COVER(c_maint_with_pm_terminated, maint_over_pm)
  `BDO_COVER(c_fec_pass, line_tx_valid && ctrl.tx.fec_pass)
  `BDO_COVER(c_missing_rsp, events.tx.missing_rsp)
  `BDO_COVER(c_unexpected_rsp, events.tx.unexpected_rsp)

  // CLIENT LATENCY WRITTEN IN TRAFFIC
  logic [$bits(ctrl.tx.client_latency)-1:0] latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) latency_q <= '0;
    else latency_q <= ctrl.tx.client_latency;
  end

  `BDO_COVER(c_latency_raised_in_traffic, line_tx_valid && ctrl.tx.client_latency > latency_q)
  `BDO_COVER(c_latency_lowered_in_traffic, line_tx_valid && ctrl.tx.client_latency < latency_q)

  // INTERRUPT
  `BDO_COVER_EDGES(irq, irq)

endmodule

module bdo_cover_line_rx (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] align_state,
    input logic [1:0] align_state_next,
    input logic [5:0] offset,
    input logic       stop_frame
);

  localparam int unsigned POSITIONS = 40;
  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] CONFIRM = 2'd1;
  localparam logic [1:0] IN_FRAME = 2'd2;

  // ALIGNMENT OFFSETS
  for (genvar position = 0; position < POSITIONS; position++) begin : g_offset
    `BDO_COVER(c_in_frame,
               align_state == CONFIRM && align_state_next == IN_FRAME && offset == 6'(position))
  end

  // STATE CHANGES
  `BDO_COVER(c_candidate_rejected, align_state == CONFIRM && align_state_next == HUNT)
  `BDO_COVER(c_in_frame_lost, align_state == IN_FRAME && align_state_next == HUNT)
  `BDO_COVER(c_stopped_frame, stop_frame)
  `BDO_COVER(c_stopped_frame_in_frame, stop_frame && align_state == IN_FRAME)

endmodule

module bdo_cover_oh_extract (
    input logic clk,
    input logic rst_n,
    input logic tail_launch,
    input logic pass_launch,
    input logic pending_q,
    input logic latch_open_q,
    input logic one_second
);

  // LATCH RECOVERY
  `BDO_COVER(c_tail, tail_launch)
  `BDO_COVER(c_pass_latch, pass_launch && pending_q)
  `BDO_COVER(c_strobe_while_latching, one_second && latch_open_q)

endmodule

module bdo_cover_gcc_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned HEAD = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned POP_W = $clog2(HEAD + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  POP_W-1:0] pop_count,
    input logic [COUNT_W-1:0] count
);

  // FILL LEVEL
  `BDO_COVER(c_full, count == COUNT_W'(DEPTH))
  `BDO_COVER(c_drained, $fell(count != '0))
  `BDO_COVER(c_push_pop, push && pop_count != '0)
  if (HEAD > 1) begin : g_pair
    `BDO_COVER(c_pop_two, pop_count == POP_W'(2))
  end

endmodule

module bdo_cover_regs (
    input logic clk,
    input logic rst_n,
    input logic decoding,
    input logic dec_error,
    input logic dec_ram,
    input logic dec_counter,
    input logic req_write
);

  logic register_error;
  assign register_error = decoding && dec_error && !dec_ram && !dec_counter;

  // PSLVERR KINDS
  `BDO_COVER(c_pslverr_ram_window, decoding && dec_error && dec_ram)
  `BDO_COVER(c_pslverr_counter, decoding && dec_error && dec_counter)
  `BDO_COVER(c_pslverr_register_read, register_error && !req_write)
  `BDO_COVER(c_pslverr_register_write, register_error && req_write)

endmodule

bind bdo_top bdo_cover_top u_cover (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .status       (status),
    .events       (events),
    .ctrl         (ctrl),
    .slot         (slot),
    .fec_sideband (fec_sideband),
    .one_second   (one_second),
    .line_tx_valid(line_tx.valid),
    .irq          (irq)
);

bind bdo_line_rx bdo_cover_line_rx u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .align_state     (align_state),
    .align_state_next(align_state_next),
    .offset          (offset),
    .stop_frame      (stop_frame)
);

bind bdo_oh_extract bdo_cover_oh_extract u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .tail_launch (tail_launch),
    .pass_launch (pass_launch),
    .pending_q   (pending_q),
    .latch_open_q(latch_open_q),
    .one_second  (one_second)
);

bind bdo_gcc_fifo bdo_cover_gcc_fifo #(
    .DEPTH(DEPTH),
    .HEAD (HEAD)
) u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop_count(pop_count),
    .count    (count)
);

bind bdo_regs bdo_cover_regs u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .decoding   (decoding),
    .dec_error  (dec_error),
    .dec_ram    (dec_ram),
    .dec_counter(dec_counter),
    .req_write  (req_write)
);

`undef BDO_COVER
`undef BDO_COVER_EDGES

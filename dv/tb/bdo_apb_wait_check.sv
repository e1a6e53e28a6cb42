// Wait bound of every APB transfer on the bus, whichever test drives it.

module bdo_apb_wait_check
  import bdo_pkg::*;
  import bdo_model_pkg::*;
  import bdo_tb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input bdo_cfg_t cfg,
    input apb_req_t apb_req,
    input apb_rsp_t apb_rsp,
    input slot_t    slot,
    input logic     counters_latched
);

  int unsigned edges_out_of_reset;
  longint      now;  // cycle that ends at this edge, 0 is the first cycle after reset
  bit          active;
  longint      start;
  bit          latch_open;
  bit          latch_overlap;
  longint      latch_end;
  longint      checked;
  int unsigned longest    [apb_access_e];

  function automatic void check(input longint complete);
    apb_access_e kind = apb_access_kind(apb_req.paddr, apb_req.pwrite, apb_rsp.pslverr);
    longint      waits = complete - start;
    longint      limit = apb_complete_by(cfg, kind, start);
    if (kind == APB_COUNTER_READ && latch_overlap && latch_end + COUNTER_AFTER_LATCH_CYCLES > limit)
      limit = latch_end + COUNTER_AFTER_LATCH_CYCLES;
    if (waits < longint'(apb_wait_min(kind)) || complete > limit)
      $fatal(1,
             "%s at 0x%04h started in cycle %0d after reset and waited %0d cycles, %0d to %0d allowed%s",
             apb_access_name(kind), apb_req.paddr, start, waits, apb_wait_min(kind), limit - start,
             latch_overlap ? " (one-second latch during the access)" : "");
    checked++;
    if (!longest.exists(kind) || waits > longint'(longest[kind])) longest[kind] = 32'(waits);
  endfunction

  // Values are sampled at the edge that ends their cycle. A counter read is
  // held from the start of the first latching trail slot until the cycle of
  // the counters_latched pulse.
  always @(posedge clk) begin
    if (!rst_n) begin
      edges_out_of_reset = 0;
      active = 0;
      latch_open = 0;
    end else begin
      if (edges_out_of_reset < 3) edges_out_of_reset++;
      if (edges_out_of_reset == 2) now = 0;
      else if (edges_out_of_reset == 3) begin
        if (slot.start && slot.latch && trail_of_slot(slot.id) >= 0) latch_open = 1;
        if (apb_req.psel && apb_req.penable) begin
          if (!active) begin
            active = 1;
            start = now;
            latch_overlap = 0;
          end
          if (latch_open) begin
            latch_overlap = 1;
            latch_end = now;
          end
          if (apb_rsp.pready) begin
            check(now);
            active = 0;
          end
        end else active = 0;
        if (counters_latched) latch_open = 0;
        now++;
      end
    end
  end

  final begin
    static string summary = "";
    foreach (longest[kind])
      summary = {summary, $sformatf(", %s %0d", apb_access_name(kind), longest[kind])};
    $display("APB WAITS: %0d transfers within their bounds, longest waits%s", checked, summary);
  end

endmodule

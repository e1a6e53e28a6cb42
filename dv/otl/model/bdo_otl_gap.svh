// LANE GAP PATTERNS

typedef enum int {
  GAP_RANDOM,
  GAP_CLUSTERED,
  GAP_BACK_TO_BACK,
  GAP_EVEN,
  GAP_DRAIN
} gap_mode_e;

function automatic gap_mode_e gap_mode_from_name(input string name);
  case (name)
    "clustered": return GAP_CLUSTERED;
    "back_to_back": return GAP_BACK_TO_BACK;
    "even": return GAP_EVEN;
    "drain": return GAP_DRAIN;
    default: return GAP_RANDOM;
  endcase
endfunction

// A credit counter keeps the average at 408 words per 467 cycles, scaled by
// the ppm offset. Random gaps lag the credit by at most three words, clustered
// and back-to-back bursts by at most burst_max words. Even gaps send whenever a
// word is due, so lanes with even gaps from the same start stay in step. Drain
// gaps wait until burst_max words are due and then send until none is, which
// gives the longest idle stretch for the lag.
class bdo_otl_gap_pattern;
  gap_mode_e mode         = GAP_RANDOM;
  int        ppm          = 0;
  int        burst_max    = 16;
  real       credit       = 0.0;
  int        burst_left   = 0;
  int        burst_target = 0;

  function real rate();
    return real'(FRAME_WORDS) / real'(FRAME_PERIOD_DEFAULT) * (1.0 + real'(ppm) * 1.0e-6);
  endfunction

  function void restart();
    credit = 0.0;
    burst_left = 0;
    burst_target = 0;
  endfunction

  // A cycle in which the lane holds its words, so they are sent later
  function void hold();
    credit += rate();
  endfunction

  function bit next();
    credit += rate();
    if (mode == GAP_EVEN) begin
      if (credit < 1.0) return 1'b0;
      credit -= 1.0;
      return 1'b1;
    end
    if (mode == GAP_DRAIN) begin
      if (burst_left == 0 && credit >= real'(burst_max)) burst_left = 1;
      if (burst_left == 0 || credit < 1.0) begin
        burst_left = 0;
        return 1'b0;
      end
      credit -= 1.0;
      return 1'b1;
    end
    if (mode == GAP_RANDOM) begin
      if (credit >= 1.0 && (credit >= 3.0 || $urandom_range(1) == 1)) begin
        credit -= 1.0;
        return 1'b1;
      end
      return 1'b0;
    end
    if (burst_left == 0) begin
      if (burst_target == 0)
        burst_target = (mode == GAP_BACK_TO_BACK) ? burst_max : $urandom_range(burst_max, 2);
      if (credit < real'(burst_target)) return 1'b0;
      burst_left   = burst_target;
      burst_target = 0;
    end
    burst_left--;
    credit -= 1.0;
    return 1'b1;
  endfunction
endclass

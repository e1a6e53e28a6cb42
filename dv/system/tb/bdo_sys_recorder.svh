// ALARM EDGE RECORDER
// Keeps every change of the alarm probes of both blocks with its cycle, and
// the cycles of the OTL period and stopped-lane ticks, so that a test can set
// its predictions against them once the events have passed.

typedef struct {
  longint cycle;
  bit     value;
} sys_edge_t;

typedef enum int {
  FRAMER_OOF,
  FRAMER_LOF,
  FRAMER_OOM,
  FRAMER_LOM,
  OTL_ALIGNED,
  OTL_OOL,
  OTL_LOL,
  OTL_HIGH_SKEW,
  LANE_FIRST  // six lane alarms per position follow, in LANE_STATUS bit order
} sys_signal_e;

localparam int unsigned LANE_ALARMS = 6;
localparam int unsigned SYS_SIGNALS = int'(LANE_FIRST) + LANE_ALARMS * OTL_LANES;
localparam int LANE_OOF = 0;
localparam int LANE_LOF = 1;
localparam int LANE_OOR = 2;
localparam int LANE_LOR = 3;
localparam int LANE_OOLLM = 4;
localparam int LANE_OOMFAS = 5;

function automatic int lane_signal(input int position, input int alarm);
  return int'(LANE_FIRST) + LANE_ALARMS * position + alarm;
endfunction

function automatic string signal_name(input int id);
  string alarm_names[LANE_ALARMS] = '{"OOF", "LOF", "OOR", "LOR", "OOLLM", "OOMFAS"};
  if (id < int'(LANE_FIRST)) begin
    sys_signal_e value = sys_signal_e'(id);
    return value.name();
  end
  return $sformatf("position %0d %s", (id - int'(LANE_FIRST)) / LANE_ALARMS,
                   alarm_names[(id-int'(LANE_FIRST))%LANE_ALARMS]);
endfunction

class bdo_sys_recorder;
  sys_edge_t edges       [SYS_SIGNALS][$];
  bit        value       [SYS_SIGNALS];
  bit        primed;
  longint    period_ticks[$];
  longint    stop_ticks  [PHY_LANES][$];
  longint    client_sofs [$];  // framer frame boundaries, seen on client_rx
  longint    fas_errors  [OTL_LANES][$];  // FAS error pulses of each position

  function void clear();
    primed = 0;
    period_ticks.delete();
    client_sofs.delete();
    for (int id = 0; id < SYS_SIGNALS; id++) edges[id].delete();
    for (int p = 0; p < PHY_LANES; p++) stop_ticks[p].delete();
    for (int s = 0; s < OTL_LANES; s++) fas_errors[s].delete();
  endfunction

  function new();
    clear();
  endfunction

  function void sample(input longint cycle, input rx_align_t framer_align,
                       input otl_block_status_t block, input lane_status_t [OTL_LANES-1:0] lanes,
                       input lane_errors_t [OTL_LANES-1:0] errors, input logic period_tick,
                       input logic [PHY_LANES-1:0] stop_tick);
    bit now[SYS_SIGNALS];
    now[FRAMER_OOF]    = framer_align.oof;
    now[FRAMER_LOF]    = framer_align.lof;
    now[FRAMER_OOM]    = framer_align.oom;
    now[FRAMER_LOM]    = framer_align.lom;
    now[OTL_ALIGNED]   = block.aligned;
    now[OTL_OOL]       = block.ool;
    now[OTL_LOL]       = block.lol;
    now[OTL_HIGH_SKEW] = block.high_skew;
    for (int s = 0; s < OTL_LANES; s++) begin
      now[lane_signal(s, LANE_OOF)]    = lanes[s].oof;
      now[lane_signal(s, LANE_LOF)]    = lanes[s].lof;
      now[lane_signal(s, LANE_OOR)]    = lanes[s].oor;
      now[lane_signal(s, LANE_LOR)]    = lanes[s].lor;
      now[lane_signal(s, LANE_OOLLM)]  = lanes[s].oollm;
      now[lane_signal(s, LANE_OOMFAS)] = lanes[s].oomfas;
    end
    for (int id = 0; id < SYS_SIGNALS; id++) begin
      if (primed && now[id] != value[id]) edges[id].push_back('{cycle: cycle, value: now[id]});
      value[id] = now[id];
    end
    primed = 1;
    if (period_tick) period_ticks.push_back(cycle);
    for (int p = 0; p < PHY_LANES; p++) if (stop_tick[p]) stop_ticks[p].push_back(cycle);
    for (int s = 0; s < OTL_LANES; s++) if (errors[s].fas) fas_errors[s].push_back(cycle);
  endfunction

  // QUERIES
  // First edge to value at or after cycle from, or NEVER
  function longint first_edge(input int id, input bit to_value, input longint from);
    foreach (edges[id][i])
    if (edges[id][i].cycle >= from && edges[id][i].value == to_value) return edges[id][i].cycle;
    return NEVER;
  endfunction

  function int edge_count(input int id, input longint from, input longint to);
    int count = 0;
    foreach (edges[id][i]) if (edges[id][i].cycle >= from && edges[id][i].cycle <= to) count++;
    return count;
  endfunction

  // Value in cycle at, from the edges before it
  function bit value_at(input int id, input longint at, input bit initial_value);
    bit now = initial_value;
    foreach (edges[id][i]) if (edges[id][i].cycle <= at) now = edges[id][i].value;
    return now;
  endfunction

  function int fas_error_count(input int position, input longint from, input longint to);
    int count = 0;
    foreach (fas_errors[position][i])
    if (fas_errors[position][i] >= from && fas_errors[position][i] <= to) count++;
    return count;
  endfunction

  function int sof_count(input longint from, input longint to);
    int count = 0;
    foreach (client_sofs[i]) if (client_sofs[i] >= from && client_sofs[i] <= to) count++;
    return count;
  endfunction

  // The n-th period tick after cycle from (n = 1 is the first one later than from)
  function longint tick_after(input longint from, input int n);
    foreach (period_ticks[i]) begin
      if (period_ticks[i] <= from) continue;
      if (n == 1) return period_ticks[i];
      n--;
    end
    return NEVER;
  endfunction
endclass

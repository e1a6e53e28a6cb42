# Beidaihe-OTN

Beidaihe-OTN is an OTU4 framer and ODU4 overhead processor for both
directions of one client port, on a 320-bit word and one core clock of
2.5 ns. It is written in SystemVerilog for the ASAP7 flow.

This is release 1.0. It has every feature listed below, meets the area
target, and passes `make pnr` on ASAP7 with the default build placed and
routed whole. The known issues at the end are limitations, not data
corruption or hangs.

```
             +------------------------------- bdo_top ----------------------------------+
 line_rx --->| bdo_line_rx --> bdo_oh_extract --> bdo_trail_engine --> bdo_consequent    |
             |  FAS search,      BIP-8, row       SM, PM, TCM1-6      correlation, aAIS, |
             |  LOF/LOM,         buffer, slot     one pipeline,       backward info      |
             |  rotate,          sequencer, FEC   state in counter RAM   |       |       |
             |  descramble  \    counters     \-> bdo_oh_channels        |       |       |
             |               \                    PSI, FTFL, APS, GCC    |       |       |
             |                \--------------------------> bdo_rx_client <-+       |     |---> client_rx
 fec_sideband|                                             AIS, TCM removal, SF    |     |
             |                                                                     v     |
 client_tx <-| bdo_tx: token pipeline, ODU/OTU insertion, BIP-8, FEC area, scrambler    |---> line_tx
 line_tx_slot|          RAM staging                                                     |
             |                                                                          |
 apb <------>| bdo_regs: APB4 registers, sticky/mask/irq, RAM arbiter and clear walk,   |---> irq
             |           byte RAM (register-file macros) behind bdo_ram_rf/bdo_ram_sp   |
 gcc_rx/tx <>| GCC0/1/2 byte streams through 4-byte FIFOs in bdo_oh_channels            |
             +--------------------------------------------------------------------------+
```

## Features

- Frame alignment at all 40 byte offsets of an 80-byte window, OOF/IF with
  confirmation one frame later, dLOF and dLOM integrating timers counted in
  frames, multiframe alignment, one 40-way rotation and a parallel
  frame-synchronous descrambler. A stopped line runs into OOF and dLOF.
- One BIP-8 tree per direction, a one-row overhead buffer and a service-slot
  sequencer with one-second latching on one frame for every trail.
- One time-shared trail pipeline for SM, PM and TCM1-6: BIP-8 and BEI/BIAE
  counts, BDI, IAE and BIAE persistence, STAT acceptance (LCK, OCI, AIS, LTC,
  TCM IAE), TTI capture and acceptance in two RAM banks with masked dTIM, and
  25-bit saturating counters. Every per-level bit that only the level's slot
  reads (state, sticky, masks) sits in rows of one small counter RAM, so a TCM
  level costs little more than its RAM bytes. Each level is off, monitor or
  terminate.
- PSI with PT acceptance and dPLM, FTFL, APS/PCC per level, and GCC0/1/2 as
  ready/valid byte streams.
- Defect correlation, ODU-AIS and TCM removal toward the client, client signal
  fail, and backward BDI, BEI and BIAE sent once per report.
- Transmit pipeline with a fixed latency under any slot pattern, maintenance
  signals, overhead insertion for terminated levels, channel insertion with
  enables, FEC area zeroed or passed, and scrambling.
- APB4 register block with sticky, mask and summary registers, an interrupt,
  a RAM window, and a C header (`include/bdo_regs.h`).
- Three builds from one configuration struct: default (TCM1-6, FTFL, APS,
  GCC), SM/PM with TCM1-6, and SM/PM only.

## Documents

- `doc/specification.rst`: the rules the RTL and the reference model follow.
- `doc/interface.rst`: ports, reset, register map, RAM window and the outcome
  of colliding requests.
- `doc/design_review.rst`: review findings and the tests that cover them.

## Running

The test command is `.ci/run`. It runs `make lint elab`, then `make formal`,
every test of `make test` built once with coverage counters and the mutants
side by side (the mutants at the lowest CPU priority), and `make coverage` on
the data of those tests.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each of the three builds |
| `make elab` | Yosys reads each build and fails on latches, loops and bad drivers |
| `make formal` | SymbiYosys proofs of the aligner, the slot service and the RAM arbiter |
| `make test` | unit testbenches (line receiver, trail engine, scrambler), the formal harnesses in Verilator, the top-level testbench on `dv/tests/top.list`, and the mutants of the units named in `CI_MUTANT_UNITS` |
| `make coverage` | line, branch and cover-point coverage of every test, failing below 90% or on a cover point neither hit nor excluded |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make synth` | OpenROAD flow synthesis on ASAP7 for the three builds, with area and pre-placement timing |
| `make breakdown` | the two SM/PM builds synthesized with the hierarchy kept, for per-module areas |
| `make pnr` | placement and routing of the default build, whole, with the figures read by `syn/pnr_report.py` (outside CI) |
| `make netlist-sim` | the default build's netlist from `make synth` in Icarus, from an all-X start, in loopback (outside CI) |

Simulation uses Verilator 5.052 and Icarus Verilog 13. Synthesis and layout
use the OpenROAD flow named by `FLOW_HOME`. A test that fails because of the
design stays in its list and is named in `dv/tests/known_failures.txt` with
its reason.

## Results

| figure | value | measured by |
|---|---|---|
| receive latency, line word to client word | 6 cycles at all 40 offsets | `make test` (rx_align_offsets) |
| transmit latency, slot to line_tx | L + 3 cycles | `make test` (tx_latency_*) |
| total cell area, default build | 6,110.7 um2 (5,189.4 standard cells, 921.4 macros) | `make synth` |
| total cell area, SM/PM with TCM1-6 | 5,089.4 um2 (4,273.4 standard cells, 816.0 macros) | `make synth` |
| total cell area, SM/PM only | 4,450.5 um2 (4,090.9 standard cells, 359.6 macros) | `make synth` |
| TCM1-6 area ratio in total cell area, target at most 1.15 | 1.144, met | `make synth` |
| TCM1-6 area ratio in standard-cell area | 1.045 (reported beside the target, not instead of it) | `make synth` |
| worst setup slack at 2.5 ns, slow corner, before placement | +1,128.9 ps (default build); the released-reset data paths +1,681.4 ps | `make synth` |
| line coverage of rtl/, exclusions in dv/coverage/ | 99.7% (1,801 of 1,807) | `make coverage` |
| branch coverage of rtl/ | 99.8% (657 of 658) | `make coverage` |
| cover points hit | 185 of 185, none excluded | `make coverage` |
| mutants (deliberate test bugs), 30 rows, half in control logic | 27 killed, 2 proved equivalent with eqy, 1 waived with its reason (M027) | `make mutants` |
| layout of the default build, placed and routed whole | 40,610 standard cells, 39,437 nets routed, 0 unrouted, 0 router DRC violations | `make pnr` |
| worst setup and hold slack at 2.5 ns, slow corner (WC), after routing | +910.9 ps and +62.3 ps | `make pnr` |
| worst setup and hold slack at 2.5 ns, fast corner (BC), after routing | +1,431.4 ps and +12.5 ps | `make pnr` |
| total cell area of the default build after layout | 6,429.3 um2 (5,507.9 standard cells), 42.2% utilization | `make pnr` |
| layout run time and peak memory on 8 cores | 117 minutes, 16.0 GB | `make pnr` |
| netlist simulation of the default build, loopback from an all-X start | passes (30 transmit frames, every control output known from reset exit) | `make netlist-sim` |

The layout run takes the synthesis config and SDC, with separate minimum and
maximum delays on every port, counted from the clock as it reaches the
registers. The slack figures include the recovery and removal checks of the
asynchronous resets after clock-tree synthesis. The only timing exception is
the false path from the `rst_n` port, whose release is timed from the reset
synchronizer onward. The fast-corner hold margin is the smallest figure. Its
worst path ends at a register-file macro, whose clock pin sees more clock
delay than the flops that launch into it.

The area target is met by a small margin. Changes of a few cells move the
flat synthesis by about 20 um2 in either direction, which is about 0.005 of
the ratio.

The TCM1-6 increment over the SM/PM-only build is measured per step below.
The first column is the first synthesis (hierarchical run of the same flow,
module sums). The rework kept in flops only the per-level bits that logic
outside the level's slot reads every cycle, and moved the rest into rows of
the counter RAM.

| part | first synthesis (um2) | after the rework (um2) |
|---|---|---|
| byte RAM macros, LEF area | 526.7 (three 512x8) | 456.5 (two 128x64 register files and one 512x8, against one register file) |
| trail engine: state entries, then state, sticky and masks in counter-RAM rows | 168.1 | 21.6 |
| register block and RAM arbiter: mode, masks, sticky and previous-state bits | 291.0 | 57.0 |
| transmitter insertion and staging | 64.4 | 58.7 |
| consequent actions and top-level glue | 68.7 | 29.2 |
| slot sequencer (TCM slot tables) | in other | 10.1 |
| other | 2.7 | -3.7 (scrambler, synthesis noise) |
| sum | 1,121.6 | 629.4 |

The standard-cell figures of the second column are the module areas that
`make breakdown` reports (the same flow and config as `make synth`, with the
hierarchy kept), taken as the difference between the two SM/PM builds. The four steps (state in the counter RAM, sticky
and masks in RAM, register-file macros, transmitter and consequent actions)
were built side by side, so each row shows its step's effect on the final
design rather than a figure taken after each step in turn. The flat
synthesis increment is 638.9 um2.

## Known issues

- When the line stops in mid-frame for more than 1,024 cycles while the
  receiver stays in frame, the sequencer runs a pass of every trail in the
  gap, and the pass starts a new frame for it. The trails of the rows that
  arrive after the line resumes are then left out of their groups for that
  frame: their BIP-8 and BEI counts of that frame are not added, their BDI,
  IAE, BIAE and STAT are not sampled, and their TTI index is skipped, so the
  multiframe counts as incomplete. The pass runs with or without a pending
  one-second strobe. The specification states the rule as a limitation, and
  `rx_stop_periods_2` to `_4` and `review_pass_row3_counts` check it against
  the model. Running no pass when no strobe is pending would remove the common
  case, but it changes the RTL after the layout run, so it is left for a later
  release.
- A new client response latency written to `TX_CTRL` is taken only after
  L + 1 cycles without a transmit slot, so under a steady gapped slot pattern
  it waits for the line to stop. No status bit shows the latency in use.
  `doc/interface.rst` states the rule, and no test checks it.
- A counter read during a one-second latch with the line stopped holds APB
  for up to 1,104 cycles, as `doc/interface.rst` states. The testbench holds
  such a read only to 12 cycles after the latch ends, not to that figure.
- Testbench tolerances: client signal fail is not compared on the words in
  flight at a trail mode write, because the model takes the new mode a cycle
  or two after the block, and `tx_biae_take` accepts either order when a
  backward report and a transmit take fall in overlapping windows. The 2 s
  line stop of design review case R5 is simulated as a stop of a few
  thousand cycles.
- The cover run of the slot-service proof (`make formal`) reaches a latching
  no-frame pass and a row-3 group during it only from the state after a fixed
  1,026-cycle prefix simulated from reset, because the pass needs 1,024 idle
  cycles. A group captured just after a pass is shown by simulation sweeps of
  the harness (`formal_service/pass_row*`, `tail_row*`, `random_line`), not by
  a cover.
- The 32-bit FEC counters reach saturation only from a testbench deposit close
  to the limit (`chan_counter_saturation`). The 25-bit trail counters reach
  saturation only in the trail-engine unit testbench, by preloading the
  counter RAM.
- The scrambler's keystream matches a bit-serial generator written from the
  text of G.709 clause 11.2 (`scrambler/first_bytes`), but the register form
  was settled from the clause's text and the convention it shares with G.707,
  because the figure was not legible in the copy read. No published G.709
  keystream was found to compare.
- The line receiver and trail engine unit testbenches were written together
  with their RTL, so they share its reading of the specification. The
  top-level testbench, its model and the scrambler testbench were written
  separately.

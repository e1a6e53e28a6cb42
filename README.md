# Beidaihe-OTN

Beidaihe-OTN holds two blocks for one client port of a 100G muxponder, both in
SystemVerilog on one core clock of 2.5 ns and written for the ASAP7 flow:

- `bdo_top`, an OTU4 framer and ODU4 overhead processor for both directions
  on a 320-bit word.
- `bdo_otl_top`, an OTL4.4 multilane receiver and transmitter that carries
  the OTU4 over 20 logical lanes on four physical lanes.

The ID registers of both blocks read release 1.1. Release 1.1 is not closed:
the OTL block's reorder and transmitter units have not been routed to the
end (see the known issues).

Each block has its own package, configuration struct, register block and C
header. They share the reset synchronizer, clock-gate and RAM wrappers.

## OTU4 framer (`bdo_top`)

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

Features:

- Frame alignment at all 40 byte offsets of an 80-byte window, OOF/IF with
  confirmation one frame later, dLOF and dLOM integrating timers counted in
  frames, multiframe alignment, one 40-way rotation and a parallel
  frame-synchronous descrambler. A stopped line runs into OOF and dLOF.
- One BIP-8 tree per direction, a one-row overhead buffer and a service-slot
  sequencer with one-second latching on one frame for every trail. A line
  that stops and resumes in mid-frame costs no trail its frame.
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
- Transmit pipeline with a fixed latency under any slot pattern, a new client
  latency taken within one frame and shown in `TX_STATUS`, maintenance
  signals, overhead insertion for terminated levels, channel insertion with
  enables, FEC area zeroed or passed, and scrambling.
- APB4 register block with sticky, mask and summary registers, an interrupt,
  a RAM window, and a C header (`include/bdo_regs.h`).
- Three builds from one configuration struct: default (TCM1-6, FTFL, APS,
  GCC), SM/PM with TCM1-6, and SM/PM only.

## OTL4.4 multilane block (`bdo_otl_top`)

```
              +------------------------------ bdo_otl_top -----------------------------+
 lane_rx[4] ->| bdo_otl_rx_lane x20 ----> bdo_otl_rx_reorder ----> bdo_otl_rx_deskew  |--> otu_rx
              |  5:1 demultiplex, FAS      20 x 20 crossbar,        ten 64x64 banks,   |
              |  at 16 bit offsets,        chunk gathering and      start rule, read   |
              |  OOF/LOF, OOR/LOR,         one hold register        pacing, OOL/LOL,   |
              |  OOLLM, OOMFAS, LLM                                 skew, OA2 restore  |
              |  flywheel           bdo_otl_rx_timer: frame period, stopped lanes     |
 lane_tx_slot>| bdo_otl_tx: slot relay, response tokens, LLM insertion, two block     |--> otu_tx_slot
 lane_tx    <-|             rows, lane rotation, bit multiplexing onto four lanes     |<-- otu_tx
 apb       <->| bdo_otl_regs: APB4, status, sticky/mask/irq, error counters in RAM    |--> irq
              +------------------------------------------------------------------------+
```

Features:

- Receive: fixed 5:1 bit demultiplexing of each 80-bit physical lane word,
  lane FAS search at all 16 bit offsets with confirmation one lane frame
  later, lane FAS, LLM and MFAS errors, and the OTLk.n alarms OOF, LOF, OOR,
  LOR, OOLLM and OOMFAS per receive position. A stopped physical lane counts
  as lane frames with everything wrong. A lane number is accepted from two
  LLMs in sequence, and an LLM flywheel tags every lane word with its block
  index. Lane frames whose LLM differs from the flywheel withdraw the number,
  so a lane that lost whole lane frames, or accepted a wrong LLM, finds its
  place again within a stated bound.
- Reorder and deskew: any logical lane at any position and bit offset, a
  20 x 20 crossbar, chunks of 8 bytes in ten register-file banks, 128 lane
  bytes of usable skew with 32 lane bytes of gap difference between physical
  lanes, a start rule that releases no word of a frame it cannot finish, OOL,
  LOL, per-lane skew, high skew decided once per frame period on the skews
  of the whole period with one chunk of hysteresis, in-order words with `sof`
  and OA2 restored or the LLM passed.
- Transmit: the slot passed on to the FEC encoder, the word taken back a
  configured latency later with missing, unexpected and misplaced-`sof`
  errors, a new latency taken in traffic at the slot of a frame's word 0 as
  the framer takes its client latency, LLM insertion, striping over the 20 lanes in two block rows of
  buffer, and lockstep bit multiplexing onto four physical lanes.
- APB4 registers with per-position status, skew and latched error counters
  (two 64x20 RAM macros), sticky bits and masks for every alarm, one
  interrupt, a frame period that refuses 0, and a C header
  (`include/bdo_otl_regs.h`).

## Documents

- `doc/specification.rst`: the rules the RTL and the reference models follow,
  framer first and the OTL4.4 block after it.
- `doc/interface.rst`: ports, reset, register maps, RAM window and the outcome
  of colliding requests of both blocks.
- `doc/design_review.rst`: review findings of both plans with their tests,
  and the cases that those tests leave out.
- `doc/test_plan.rst`: testbenches, tests, proofs and coverage of both blocks.

## Running

The test command is `.ci/run`. It runs `make lint elab`, then `make formal`,
every test of `make test` built once with coverage counters and the mutants
side by side (the mutants at the lowest CPU priority), and `make coverage` on
the data of those tests.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three framer builds and the OTL block |
| `make elab` | Yosys reads each build and fails on latches, loops and bad drivers |
| `make formal` | SymbiYosys proofs of the framer's aligner, slot service and RAM arbiter, and of the OTL lane's in-frame rule and the deskew's chunk order |
| `make test` | unit testbenches, the formal harnesses in Verilator, the framer testbench on `dv/tests/top.list`, the OTL testbench on `dv/tests/otl.list` and, with 8-bit error counters, on `dv/tests/otl_narrow.list`, the system testbench on `dv/tests/system.list`, and the mutants of the units named in `CI_MUTANT_UNITS` |
| `make coverage` | line, branch and cover-point coverage of every test, failing when any RTL file or the whole is below 90% of its lines or branches, or on a cover point neither hit nor excluded |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make model` | the Rumur model of the OTL deskew (`dv/murphi`, Debian package rumur, outside CI) |
| `make synth` | OpenROAD flow synthesis on ASAP7 of the three framer builds and the OTL block, with area, the OTL area per unit and pre-placement timing |
| `make breakdown` | the two SM/PM builds and the OTL block synthesized with the hierarchy kept, for per-module areas |
| `make pnr` | placement and routing of the default framer build, whole, then of the OTL block unit by unit (`make pnr-otl`), with the figures of both read by `syn/pnr_report.py` (outside CI) |
| `make netlist-sim` | the netlists of the default framer build and of the OTL block from `make synth` in Icarus, each from an all-X start, the framer in loopback and the OTL block in loopback through lane skew (outside CI) |

Simulation uses Verilator 5.052 and Icarus Verilog 13. Synthesis and layout
use the OpenROAD flow named by `FLOW_HOME`. A test that fails because of the
design stays in its list and is named in `dv/tests/known_failures.txt` with
its reason.

## Results of the framer

| figure | value | measured by |
|---|---|---|
| receive latency, line word to client word | 6 cycles at all 40 offsets | `make test` (rx_align_offsets) |
| transmit latency, slot to line_tx | L + 3 cycles | `make test` (tx_latency_*) |
| total cell area, default build | 6,188.7 um2 (5,267.4 standard cells, 921.4 macros) | `make synth` |
| total cell area, SM/PM with TCM1-6 | 5,112.2 um2 (4,296.2 standard cells, 816.0 macros) | `make synth` |
| total cell area, SM/PM only | 4,497.7 um2 (4,138.1 standard cells, 359.6 macros) | `make synth` |
| TCM1-6 area ratio in total cell area, target at most 1.15 | 1.137, met | `make synth` |
| TCM1-6 area ratio in standard-cell area | 1.038 (reported beside the target, not instead of it) | `make synth` |
| worst setup slack at 2.5 ns, slow corner, before placement | +1,171.0 ps (default build), +1,173.9 ps and +1,294.8 ps (the SM/PM builds); the released-reset data paths +1,656.8 ps (default) | `make synth` |
| line coverage of rtl/, both blocks, exclusions in dv/coverage/ | 99.8% (2,895 of 2,902); every file at least 90%, the lowest `bdo_tx_stage.sv` at 91.5% | `make coverage` |
| branch coverage of rtl/, both blocks | 99.8% (1,095 of 1,097); every file at least 98.9% | `make coverage` |
| cover points hit, both blocks | 233 of 233 (188 of the framer, 45 of the OTL block), none excluded | `make coverage` |
| mutants (deliberate test bugs), 30 rows, half in control logic | 27 killed, 2 proved equivalent with eqy, 1 waived with its reason (M027) | `make mutants` |
| layout of the default build, placed and routed whole | 41,125 standard cells and 4 macros, 39,958 nets routed, 0 unrouted, 0 router DRC violations | `make pnr` |
| worst setup and hold slack at 2.5 ns, slow corner (WC), after routing | +751.1 ps and +55.6 ps | `make pnr` |
| worst setup and hold slack at 2.5 ns, fast corner (BC), after routing | +1,417.9 ps and +0.6 ps | `make pnr` |
| worst recovery and removal slack of the asynchronous resets after clock-tree synthesis | +1,524.8 ps and +124.4 ps (WC), +2,011.1 ps and +57.0 ps (BC) | `make pnr` |
| total cell area of the default build after layout | 6,504.3 um2 (5,583.0 standard cells), 42.1% utilization | `make pnr` |
| layout run time and peak memory on 8 cores, shared with other work | 161 minutes, 16.0 GB | `make pnr` |
| netlist simulation of the default build, loopback from an all-X start | passes (30 transmit frames in 13,649 cycles, every control output known from reset exit) | `make netlist-sim` (netlist-sim-framer) |

The layout took the synthesis config and SDC, with separate minimum and
maximum delays on every port, counted from the clock as it reaches the
registers. The recovery and removal checks of the asynchronous resets are
timed after clock-tree synthesis, are part of the setup and hold figures, and
are also given apart. The only timing exception is the false path from the
`rst_n` port, whose release is timed from the reset synchronizer onward. The
fast-corner hold margin is the smallest figure, and it is thin. Its worst path
ends at a register-file macro of the RAM arbiter, whose clock pin sees more
clock delay than the flops that launch into it, as in release 1.0 (+12.5 ps
then). The recovery and removal lines come from the flow's report step run
once more on the finished layout, because the final report script gained
them while the layout ran.

The area target is met by a small margin. Changes of a few cells move the
flat synthesis by 20 to 45 um2 in either direction (the new ID constant
alone moved the default build by 44 um2), which is up to about 0.01 of the
ratio.

The TCM1-6 increment over the SM/PM-only build, measured per step at release
1.0, is below. The first column is the first synthesis (hierarchical run of
the same flow, module sums). The rework kept in flops only the per-level bits
that logic outside the level's slot reads every cycle, and moved the rest into
rows of the counter RAM.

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
hierarchy kept), taken as the difference between the two SM/PM builds. The
four steps (state in the counter RAM, sticky and masks in RAM, register-file
macros, transmitter and consequent actions) were built side by side, so each
row shows its step's effect on the final design rather than a figure taken
after each step in turn.

## Results of the OTL4.4 block

| figure | value | measured by |
|---|---|---|
| lane words taken | every word in its cycle, each physical lane gapped on its own (random, clustered, back-to-back, mixed) up to 100 ppm fast | `make test` (otl/rx_ppm_*) |
| skew between logical lanes, target at least 126 lane bytes (180 ns) | the exact stream word for word with 126 to 128 lane bytes of skew in 15 of the sweep's 20 steps (each lane in turn leading or lagging) and random skews of at most 128 lane bytes in the other 5, random lane maps, bit offsets and gaps; 160 lane bytes from reset and 220 after a step while aligned in the capacity tests | `make test` (otl/rx_skew_sweep, otl/rx_skew_inside, otl/rx_skew_step_inside) |
| skew beyond the capacity | LOL, no alignment and no word over the 60 frames held; a step while aligned (otl/rx_skew_step_beyond) first gives exactly one alignment loss | `make test` (otl/rx_skew_beyond, otl/rx_skew_step_beyond) |
| receive latency, from the cycle in which the word and every earlier word have all their lane words, target under 40 cycles | 8 to 25 cycles over every word outside expected corruption in the otl/rx_* and otl/alarm_* tests | `make test` (otl/rx_* and otl/alarm_*, each such word checked) |
| transmit latency, lane_tx_slot to lane_tx | `TX_LATENCY` (`TX_CTRL.LATENCY`) + 3 cycles under every slot pattern, checked for every word against the latency in use | `make test` (otl/tx_striping_*, otl/tx_latency_sweep, otl/tx_latency_traffic) |
| realignment after a lane loses one or two whole lane frames, or accepts an LLM off by a multiple of 20, target within 7 lane frames and 2 frame periods (66,314 cycles at the nominal rate) | aligned within the target, then the exact stream word for word; an isolated errored LLM moves no data | `make test` (otl/alarm_flywheel_*) |
| high skew | at most one edge per frame period, each at the model's tick, with the skew held at, one chunk above and one chunk below the threshold, and after excursions shorter than a period | `make test` (otl/alarm_skew_ticks*, otl_deskew/high_skew_*) |
| a new `TX_LATENCY` in traffic, written together with the framer's `CLIENT_LATENCY` | taken at the slot of word 0 in both blocks; an increase loses nothing; a decrease drops exactly the predicted slots, and the far end realigns within the predicted bounds and then carries the exact stream | `make test` (otl/tx_latency_*, system/system_latency_*) |
| alarms and error counters | every lane and block alarm edge in the model's lane frame or frame period, every latched count equal to the model's outside the error-pulse tolerance, also with pulses of one kind on one position 3 to 203 cycles apart and the latch between them, counters saturating at all ones with 8-bit counters | `make test` (otl/alarm_*, otl_narrow/alarm_counter_saturation, otl_narrow/alarm_counter_latch_saturation) |
| framer transmit, FEC model, OTL transmit, skew, OTL receive, framer receive | zero errors and no defect in both blocks; a lane cut takes the framer into dLOF and this block into LOL in the predicted frames, and both recover | `make test` (system/*) |
| proofs at a small size | a lane never declares IF without its two good FAS (lane frame of 16 words, k-induction of length 4); no chunk is read before it is written or after it is overwritten, and every finished chunk is written within four cycles (3 block rows a frame, 2 blocks a lane, k-induction of depth 4) | `make formal` |
| deskew model | no read before write or after overwrite, frame order, no loss within the capacity; 5,740 states at 3 lanes, 4 blocks a lane | `make model` |
| total cell area | 16,822.1 um2 (14,362.1 standard cells, 2,460.0 macros), 111,622 cells | `make synth` |
| worst setup slack at 2.5 ns, slow corner, before placement | +1,077.8 ps; the released-reset data paths +1,561.4 ps | `make synth` |
| area per unit, hierarchy kept (macros at their Liberty area) | 20 receive lanes 4,846.2 um2 (38,553 cells); reorder 3,864.8 (33,435); deskew 3,925.4 with its ten 64x64 banks (15,238); transmitter 3,690.8 (22,468); registers 941.0 with the two 64x20 counter macros (5,992); frame timer 92.3 (648). These come from the run with the hierarchy kept, so they do not add up to the flat total above | `make synth` |
| line and branch coverage of the OTL units | rx_lane, rx_timer, rx_reorder, rx_deskew and tx 100% and 100%; regs 99.7% and 98.9% | `make coverage` |
| mutants (deliberate test bugs), 30 rows across the OTL units, 16 in control logic (two rows whose lines went with the transmit take rule and the pending-count change were replaced by a later draw) | 27 killed, 1 proved equivalent with eqy (M052), 2 waived with their reasons (M046, M059) | `make mutants` |
| netlist simulation of the current RTL, loopback through lane skew (delays of 37 to 3,960 bits on the four lanes, lanes swapped) from an all-X start | passes: 9,539 words received in 23 frames from frame 40 and compared word for word with `sof`, every lane in frame with its predicted number, `lane_tx` at `TX_LATENCY` + 3, zero error counts, every control output known from reset | `make netlist-sim` (netlist-sim-otl) |
| layout of the frame timer unit | 848 standard cells, 747 nets routed, 0 unrouted, 0 router DRC violations; setup and hold slack +1,270.5 and +50.4 ps (WC), +1,395.6 and +49.3 ps (BC); recovery and removal +1,270.5 and +59.5 ps (WC), +1,395.6 and +53.9 ps (BC); 99.6 um2 at 44.3% | `make pnr-otl OTL_UNITS=bdo_otl_rx_timer` |
| layout of one receive lane unit | 2,214 standard cells, 2,068 nets routed, 0 unrouted, 0 router DRC violations; setup and hold slack +1,317.7 and +56.9 ps (WC), +1,414.4 and +39.6 ps (BC); recovery and removal +1,317.7 and +56.9 ps (WC), +1,414.4 and +51.7 ps (BC); 254.4 um2 at 42.8% | `make pnr-otl OTL_UNITS=bdo_otl_rx_lane` |
| layout of the register unit with its two 64x20 macros | 7,956 standard cells and 2 macros, 7,998 nets routed, 0 unrouted, 0 router DRC violations; setup and hold slack +997.5 and +41.0 ps (WC), +1,251.3 and +29.0 ps (BC); recovery and removal +997.5 and +44.6 ps (WC), +1,251.3 and +47.9 ps (BC); 1,077.6 um2 (958.5 standard cells) at 45.0% | `make pnr-otl OTL_UNITS=bdo_otl_regs` |
| layout of the deskew unit with its ten 64x64 banks | 20,457 standard cells and 10 macros, 19,848 nets routed, 0 unrouted, 0 router DRC violations; setup and hold slack +512.5 and +45.1 ps (WC), +1,212.4 and +40.9 ps (BC); recovery and removal +931.1 and +45.1 ps (WC), +1,212.4 and +44.6 ps (BC); 4,235.0 um2 (1,894.2 standard cells) at 39.6% | `make pnr-otl OTL_UNITS=bdo_otl_rx_deskew` |

The reorder's area is the 20 x 20 crossbar of lane words with their tags and
the gather and hold flops of every lane. The transmitter's is its two block
rows of buffer (5,120 flops behind clock gates). In the register unit, the
4-bit counts of waiting error pulses and their carries (480 flops) cost
314 um2 over the single pending bit of the earlier RTL. The requirements set
no area target for the OTL block.

## Known issues

Framer:

- A lower client latency written while `line_tx` carries words drops up to
  the old L minus the new L words requested last before the take point,
  because `line_tx` carries one word per cycle. The frame that ends there is
  short on the line, and the far end can lose frame alignment. Stopping the
  slots for the old L cycles before the write avoids the loss, as
  `doc/interface.rst` states. A higher latency never loses a word.
- A trail switched off while the line is stopped, with no one-second strobe
  pending, is reset only at its next slot after the line resumes, because no
  slot runs in the stop.
- A counter read during a one-second latch with the line stopped holds APB
  for up to 1,136 cycles, as `doc/interface.rst` states. The testbench holds
  such a read only to 12 cycles after the latch ends, not to that figure.
- Testbench tolerances: client signal fail is not compared on the words in
  flight at a trail mode write, because the model takes the new mode a cycle
  or two after the block, and `tx_biae_take` accepts either order when a
  backward report and a transmit take fall in overlapping windows. A pass may
  start one cycle either side of the model's cycle, and a test fails rather
  than decide when the latch timer runs out within 81 cycles of a latching
  frame's row-3 capture, which the model cannot order. The 2 s line stop of
  design review case R5 is simulated as a stop of a few thousand cycles. No
  test writes a trail mode during a stopped line.
- The cover run of the slot-service proof (`make formal`) reaches a latching
  pass, and a group captured after it, only from the state after a fixed
  1,026-cycle prefix simulated from reset, because a pass needs 1,024 idle
  cycles.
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
- The fast-corner hold slack after layout is +0.6 ps, on a path into a
  register-file macro of the RAM arbiter. It is met, but a small change of
  the clock tree can take it negative.

Both blocks:

- `.ci/run` has not been timed on an idle machine. Its last full run here
  took 61 minutes on an 8-core machine that was also running a netlist
  simulation, two layouts for its first 35 minutes and other test builds,
  against the aim of half an hour. In that run `top/default/chan_counter_saturation`
  exceeded the 1,800-second test limit (`scripts/test_seconds.tsv` records
  885 seconds for it in an earlier coverage run), so `make coverage`
  reported its data as missing.

OTL4.4 block:

- The block is laid out unit by unit (`make pnr-otl`), one receive lane
  standing for the 20, because it synthesizes to about 112,000 cells. On the
  current RTL the frame timer, one receive lane, the register unit and the
  deskew unit are placed and routed with every check met. The reorder and
  transmitter units are not. Each was run twice on this RTL, on a machine
  shared with test runs and other layouts, and each run was stopped in
  detailed routing. Both were placed at 40% utilization, with the clock tree
  built and global routing done without overflow (22.6% and 13.5% of the
  routing resources). The best figures are below.

  | unit | WC setup slack after global routing | router violations when stopped |
  |---|---|---|
  | reorder (33,655 nets) | +995.8 ps | 5,932, at 90% of the second router iteration (16,366 after the first), after about one hour of detailed routing |
  | transmitter (23,061 nets) | +963.4 ps | 1,076, at 40% of the first router iteration |

  Hold slack, the fast corner and recovery and removal are reported only
  after routing, so they are not known for these two units. The unit budgets
  of 500 ps in and out do not add up to the clock period, so a path from one
  unit into the next is timed whole only before placement, and the top's
  wiring and reset synchronizer are not laid out.
- A lower `TX_LATENCY` taken in traffic drops up to the old minus the new
  latency of slots with their lane words, as the framer drops their words, so
  every logical lane slips at the far end, which is out of alignment for
  about seven lane frames (about 65,000 cycles). A lossless decrease, one step
  at each idle slot cycle, would need the framer to step in the same way.
  Stopping the slots for the old latency before the write avoids the loss.
- The framer and this block take a new latency at the same slot only under
  the conditions that `doc/interface.rst` gives (both writes decoded between
  the same two word-0 slots, and no slot gap of at least the framer's old
  client latency before word 0). A common take strobe would need a port on
  the framer, which is kept as released. The mismatched cases are not
  tested, and the block has no register that reads the latency in use.
- `LANE_SKEW` moves in steps of four lane words (one chunk), and a lane's
  reading swings by one chunk with the deskew's write rotation. High skew is
  decided on the readings of a whole frame period, so a lane whose true skew
  is within one chunk below `HIGH_SKEW` can keep it declared, and a
  `HIGH_SKEW` below 4 declares it on any link. The testbenches compare the
  skew only to that step.
- A lane error counter can hold up to 15 waiting pulses, against a largest
  burst of 10 that the lane rules allow within the scanner's service time.
  That burst was worked out by reasoning from the rules, not proved.
  `otl/alarm_counter_burst_max` gives one counter those 10 pulses within 163
  cycles at a `FRAME_CTRL` `PERIOD` of 1, and every one is counted.
- The deskew's receive latency share of 24 cycles is argued in the
  specification and seen in simulation (at most 22), not proved. The 110-word
  overflow point once aligned was measured with shared and back-to-back gaps
  only. Two word jumps inside one chunk that restore the word order are not
  detected.
- Testbench limits: no word latency is checked while the testbench expects
  corrupted data; only the default configuration and one with 8-bit error
  counters are simulated; the lane gap difference of the specification is
  read as the lag between lanes at any moment; a one-second latch that falls
  within the error-pulse tolerance of an error on a running lane (16 cycles
  before to 48 after the decision) is compared with the block's own pulses
  instead of the model; high skew is simulated at the reset `PERIOD` only,
  and stopped-period counts at a `PERIOD` of 1, 5 and the reset value; when
  one lane catches up at one word a cycle and the block aligns inside the
  start capacity, the model predicts no high skew where the rule may give it,
  which was not settled, and the tests avoid that case. The netlist
  simulation gives every physical lane the same gaps and at most about 49
  lane words of skew.
- The lane and deskew unit testbenches were written together with their RTL.
  The OTL, system and alarm testbenches and their models were written
  separately from the specification.

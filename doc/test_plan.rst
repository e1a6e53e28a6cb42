Test plan
=========

Beidaihe-OTN is verified in simulation by four testbenches, by SymbiYosys
proofs of three small units, and by a coverage run that ties the tests to the
code. Every test is self-checking. Expected values come from models written
from :doc:`specification`, never from the design.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - testbench
     - test list
     - what it drives and checks
   * - ``tb_line_rx``
     - ``dv/unit/line_rx/tests.list``
     - The line receiver alone, from a far-end source with gap patterns. A
       model predicts OOF, IF, OOM, IM, dLOF and dLOM frame by frame, and a
       scoreboard checks the aligned, descrambled words.
   * - ``tb_scrambler``
     - ``dv/unit/scrambler/tests.list``
     - The keystream module alone. A bit-serial generator, written from the
       scrambler rules of :doc:`specification` without the RTL or the other
       models, predicts every keystream byte. ``scrambler/first_bytes``
       compares the first 64 bytes from MFAS (lane 6 of word 0 onward) and
       checks that lanes 0 to 5 of word 0 (FAS) get no keystream.
       ``scrambler/frames`` compares three whole frames with random gaps, and
       ``scrambler/restart`` starts new frames in mid-frame. No published G.709 keystream was found, so no fixture
       from outside is compared.
   * - ``tb_trail_engine``
     - ``dv/unit/trail_engine/tests.list``
     - The trail engine with a RAM and arbiter model and the real counter RAM
       wrapper, in the slot sequence of the default build. A slot-by-slot
       model is compared after every row group (defects and interrupt
       summaries of all eight trails), on every backward report, on every
       counter read and on every slot-held register read.
   * - ``tb_top``
     - ``dv/tests/top.list``
     - The whole block in the default, SM/PM with TCM1-6 and SM/PM-only
       builds, with a far-end transmitter, a client mapper, an APB master and
       a reference model of the receive, trail, channel and transmit rules.
       The testbench also checks in every test the fixed receive latency, the
       transmit latency of each word (L + D with the L of its request), the
       APB protocol and quiet ports during reset.

The proofs in ``dv/formal`` cover the aligner evidence, the slot service and
the RAM arbiter (``make formal``). Each harness is also simulated in Verilator
with its properties as concurrent assertions. These runs are listed in
``dv/formal/*/tests.list`` and written here as ``formal_aligner/frames`` and
so on. They are part of ``make test`` and of the coverage figures, while the
proofs are not.

We run the tests with ``make test``. Every test runs with a fixed seed, taken
from ``+seed`` on its list line or 1 by default. Only ``rx_lof_default``,
``rx_lom_default``, ``line_rx/lof_default`` and ``line_rx/lom_default`` wait
for the reset integration count of 2,570 frames.

Rules and tests
---------------

Each row names the tests that exercise the rule and check its result, as read
from the test sources. A unit or harness test is written as ``unit/name``, and
a top-level test by its name in ``dv/tests/top.list``, where its builds are
given. Every test of the lists appears in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rule
     - tests
   * - Byte lanes, rows and columns of a word
     - ``rx_align_offsets``, ``tx_overhead``, ``tx_loopback``,
       ``line_rx/offsets``
   * - Scrambler and descrambler
     - ``scrambler/first_bytes``, ``scrambler/frames``,
       ``scrambler/restart``, ``tx_loopback``, ``tx_overhead``, every
       receive test through the far-end transmitter, ``line_rx/gaps_random``
   * - FEC neighbours (``sof`` on ``line_tx``, FEC area zeroed or passed)
     - ``tx_fec_modes``, ``tx_overhead``, and the ``sof`` check of every
       transmit test
   * - Frame search at all 40 positions, lowest position first
     - ``rx_align_offsets``, ``rx_hunt_fake_fas``, ``line_rx/offsets``,
       ``line_rx/false_fas``, ``formal_aligner/frames``,
       ``formal_aligner/noise``
   * - IF after a second FAS, OOF after five bad frames
     - ``rx_fas_corrupt_4``, ``rx_fas_corrupt_5``, ``rx_slip_insert``,
       ``rx_slip_delete``, ``line_rx/fas_corrupt_4``,
       ``line_rx/fas_corrupt_5``, ``line_rx/slip_insert``,
       ``line_rx/slip_delete``
   * - Line rate and gaps (100 ppm fast, clustered, back to back)
     - ``rx_ppm_fast_random``, ``rx_ppm_fast_clustered``,
       ``rx_ppm_fast_back_to_back``, ``rx_random_init_1``,
       ``rx_random_init_2``, ``rx_random_init_3``, ``line_rx/gaps_random``,
       ``line_rx/gaps_clustered``, ``line_rx/gaps_back_to_back``,
       ``line_rx/random_mix``
   * - Stopped line counted as bad frames every 467 cycles
     - ``rx_stopped_line``, ``review_stopped_line``,
       ``line_rx/stopped_line``, ``trail_latch_stopped``
   * - Flywheel and frame word counter held across an idle period, whose
       MFAS counts as wrong
     - ``rx_stop_periods_1``, ``rx_stop_periods_2``, ``rx_stop_periods_3``
       and ``rx_stop_periods_4`` in every build, each also with
       ``+frame_end`` and with ``+strobe_in_stop``. Each stops the line three
       times for that many idle periods plus a part period and compares every
       alignment and trail defect edge, the SM slot MFAS and the latched
       counts with the model. The first stop comes after the last trail slot
       of a frame, and so do the others with ``+frame_end``. Without it, the
       others come between the SM slot and the row-3 group, and every trail
       must still be served in that frame. With ``+strobe_in_stop`` the
       strobe comes early in the first two stops and late in the third, and
       the latch it starts is compared too. A stop of two periods or more in
       mid-frame then lasts until the pass has ended, so the pass latches
       while rows are still to come
   * - dLOF integration, declare and clear
     - ``rx_lof_default``, ``rx_lof_short``, ``line_rx/lof_default``,
       ``line_rx/lof_short``
   * - Multiframe alignment and dLOM
     - ``rx_mfas_jump``, ``rx_lom_default``, ``rx_lom_short``,
       ``line_rx/mfas_jump``, ``line_rx/lom_default``,
       ``line_rx/lom_short``
   * - Raw trail defects change only in their trail's slot
     - ``trail_state_in_slot``, and the state-row assertion of
       ``bdo_trail_engine`` in every test
   * - Service slots, candidate frames not served
     - ``rx_slip_insert``, ``rx_slip_delete``, ``trail_tim_slip``,
       ``formal_service/stream``, every ``trail_engine`` test (slot sequence
       of the default build)
   * - Slot order with a pass or tail: groups ahead of passes, every captured
       row served with overhead, also after its trails ran in a pass, and a
       second latch of such a trail before PM closes the latch
     - ``review_pass_row3``, ``review_pass_row3_counts`` (every build),
       ``review_pass_collision``, ``review_latch_timer``, the
       ``rx_stop_periods`` tests with ``+strobe_in_stop``, the slot rules of
       the trail tests (below), ``formal_service/pass_row1_latch``,
       ``formal_service/pass_row2_latch``,
       ``formal_service/pass_row3_latch``,
       ``formal_service/pass_row4_latch``,
       ``formal_service/strobe_in_stop_row2``,
       ``formal_service/strobe_in_stop_row3``,
       ``formal_service/tail_row2``, ``formal_service/tail_row3``,
       ``formal_service/random_line``
   * - Receive BIP-8 against frame N-2, near-end counts
     - ``rx_bip``, ``trail_bip``, ``rx_bip_scope`` (bit errors in the bytes
       on both sides of the OPU area), ``trail_engine/random``
   * - One-second latching, abandoned latching frame, a pass only for a
       pending strobe, counts split at a pass in mid-frame, latch end bounds
     - ``trail_latch_sweep``, ``trail_latch_stopped``, ``rx_stopped_line``,
       ``review_latch_timer``, ``review_realign_latch``,
       ``review_realign_latch_oof``, ``review_realign_latch_stop``,
       ``trail_strobe_in_latch`` (a strobe while a latching frame is served
       latches the next frame), the ``rx_stop_periods`` tests (no pass
       without a strobe, and with ``+strobe_in_stop`` the split counts),
       ``formal_service/idle_abandon``, ``formal_service/stop_row1`` to
       ``formal_service/stop_row4``, ``trail_engine/latch``,
       ``trail_engine/random``
   * - FEC accumulators and their latch
     - ``rx_fec``, ``rx_fec_boundary`` (events in the cycles around each
       latch, checked as the sum over all latches), ``rx_stopped_line``,
       ``chan_counter_saturation`` (saturation after a deposit close to the
       limit)
   * - Trail modes off, monitor and terminate, change at the next slot
     - ``trail_modes``, ``tx_overhead_modes``, ``trail_engine/modes``
   * - Far-end count from BEI, BIAE counted as 0, PM 1011
     - ``trail_bip``, ``trail_biae``, ``trail_engine/biae``
   * - dBIAE, dBDI and SM dIAE persistence
     - ``trail_biae``, ``trail_random_1``, ``trail_random_2``,
       ``trail_random_3``, ``trail_engine/biae``, ``trail_engine/stat``,
       ``trail_engine/random``, ``trail_engine/random_2``,
       ``trail_engine/random_3``
   * - STAT acceptance and STAT defects
     - ``trail_stat_alt``, ``chan_tsf_actions``, ``chan_defect_edges``,
       ``trail_engine/stat``
   * - TTI capture, banks, acceptance and dTIM
     - ``trail_tti_change``, ``trail_tim_single_error``, ``trail_tim_slip``,
       ``trail_tti_yyyxy``, ``trail_expected_rewrite``,
       ``trail_engine/tti_change``, ``trail_engine/tti_sapi_error``,
       ``trail_engine/tti_slip``, ``trail_engine/tti_flap``,
       ``trail_engine/expected_rewrite``
   * - Counter RAM, bank swap and saturation
     - ``trail_bip``, ``trail_saturation``, ``trail_engine/saturation``
       (the only test that reaches 2^25 - 1)
   * - Counter read held during a latch
     - ``trail_read_in_latch``, ``trail_engine`` tests with background reads
   * - Backward reports from the trail slots
     - every ``trail_engine`` test, ``tx_bei``
   * - PSI capture, PT acceptance, dPLM
     - ``chan_plm``, ``chan_defect_edges``, ``tx_r1_psi``,
       ``chan_psi_window`` (the receive PSI region read through the RAM
       window against the model)
   * - FTFL acceptance and events
     - ``chan_ftfl``
   * - APS/PCC per level
     - ``chan_aps``
   * - GCC receive and transmit FIFOs, overflow and underrun
     - ``chan_gcc_rx``, ``chan_gcc_tx``, ``chan_gcc_push_pop`` (transmit
       bytes offered around the cycle of the take),
       ``chan_counter_saturation`` (exact counts, then both counters of
       every channel held at 0xFFFF)
   * - Builds without FTFL, APS and GCC
     - ``chan_smpm_quiet``, ``tx_apb_map`` (SM/PM with TCM1-6 and SM/PM-only
       builds)
   * - SSF, TSF and correlated defects
     - ``chan_tsf_actions``, ``chan_defect_edges``, ``chan_lof_modes``,
       ``chan_lom_modes``, ``chan_server_fail_hold`` (raw defects of every
       level held and masked under dLOF alone, then dLOM alone)
   * - aAIS and ODU-AIS toward the client on whole frames
     - ``chan_lof_modes``, ``chan_lom_modes``, ``chan_ais_frames``,
       ``chan_tsf_actions``
   * - TCM removal toward the client
     - ``chan_tcm_remove``
   * - Client signal fail
     - ``chan_plm``, ``chan_lof_modes``, ``chan_tsf_actions``,
       ``rx_stopped_line``, ``review_stopped_line``
   * - Backward information (BEI once, BIAE, BDI)
     - ``tx_bei`` (also with ``+dense``), ``tx_bdi_biae``,
       ``tx_biae_take`` (dIAE declared and cleared on SM and one TCM level
       under BIP errors, so that BIAE bytes take unsent counts, with every
       BEI/BIAE nibble and BDI bit against the model),
       ``review_stopped_line``
   * - Backward-report rule at differing receive and transmit rates
     - ``review_bei_rates``, ``review_bei_rates_wide``,
       ``review_bei_rates_dense`` and ``tx_bei``, where the report rule
       model (``dv/model/bdo_bwd_model.svh``) predicts the BEI of every
       sourced level in every compared transmit frame (see below)
   * - Transmit latency L + D and the valid token
     - ``tx_latency_0``, ``tx_latency_4``, ``tx_latency_9``,
       ``tx_latency_15`` (each ends by raising the latency while the slots
       run, which must drop no word), the per-word latency check of
       ``tb_top``
   * - Latency take point, ``LATENCY`` in ``TX_STATUS``, words dropped at a
       lower latency and ``LATENCY_DROP``
     - ``tx_latency_change`` in every build, also with ``+answer_dropped``
       (below)
   * - Missing and unexpected client responses
     - ``tx_missing_rsp`` (both variants)
   * - Maintenance signals
     - ``tx_maint``
   * - ODU and OTU overhead insertion, channel insertion enables
     - ``tx_overhead``, ``tx_overhead_modes``, ``chan_gcc_tx``,
       ``review_pm_passthrough`` (PM in monitor mode with a client that
       computes its own PM BIP-8 and PT)
   * - Transmit BIP-8 after PSI insertion
     - ``tx_loopback``, ``tx_r1_psi``, ``review_pm_passthrough``
   * - Transmit staging entries refilled after their row
     - ``tx_r1_psi``
   * - Register map, reset values, masks and PSLVERR
     - ``tx_apb_map``, ``chan_smpm_quiet``
   * - Sticky bits, masks and ``irq``
     - ``chan_irq``, ``review_sticky_race``, ``review_reset_traffic``,
       ``mut_align_sticky`` (``ALIGN_STICKY`` against every change of the
       alignment status since reset), ``mut_action_sticky`` (the same for
       ``ACTION_STICKY``), ``mut_defect_sticky`` (PM ``DEFECT_STICKY`` kept
       through writes to other registers)
   * - Slot-held registers (``TIM_MASK``, ``DEFECT_STICKY``,
       ``DEFECT_MASK``): outcome against a slot, wait bounds, an access in
       the first cycle after reset
     - ``review_sticky_race``, ``tx_apb_map``, ``review_reset_traffic``,
       ``trail_engine/registers``, ``trail_engine/reg_sweep``
   * - Shared RAM arbitration and the clear walk
     - ``tx_apb_map`` (RAM collisions), ``apb_ram_after_reset`` (reads and
       writes whose access phase starts in cycle 0 or 1),
       ``formal_ram_arb/random``
   * - APB wait bounds
     - the APB monitor of ``tb_top`` (``dv/tb/bdo_apb_wait_check.sv``) in
       every test: each transfer's wait against the bound that
       :doc:`interface` gives for its kind of access and build, counted from
       the first access cycle, with the largest figure where the document
       gives a range. A counter read during a one-second latch is held only
       to 12 cycles after the latch ends, which is looser than the
       document's figure.
   * - Reset and quiet ports
     - ``rx_reset``, ``tx_reset``, ``reset_mid_traffic`` (reset values,
       RAM clear and FIFOs after a reset in traffic, and transfers on every
       port in the first cycle after it), ``line_rx/reset_mid_traffic``, the
       reset assertion of ``tb_top``
   * - Trail service from the first frame after reset (counter-RAM walk)
     - ``review_reset_traffic``

Design review cases
-------------------

The tests that cover each case of the design review, with their builds and
what they check, are listed in :doc:`design_review`. The three tests written
for the area rework work as follows.

* ``review_sticky_race`` runs the line at full rate, so that a trail's slot
  comes exactly 408 cycles after its last one. SM changes dIAE or dBDI in
  chosen frames, and PM and one TCM level (chosen by the seed) change dLCK or
  dAIS through STAT with a persistence of one frame. A sticky clear (of every
  bit, or of every bit but the slot's own), a ``DEFECT_MASK`` write and a
  ``TIM_MASK`` write each start at every cycle from 8 cycles before the
  slot's first cycle to 5 cycles after its last. The test takes the outcome
  of a clear from the cycles seen at the ports: a clear whose PREADY comes no
  later than the cycle in which the raw status changes was committed before
  the slot read its row, so the slot's bit reads 1, and a later one clears
  it. The model then gives the expected ``DEFECT_STICKY``, ``DEFECT_MASK``,
  ``TIM_MASK``, ``IRQ_SUMMARY``, ``DEFECT_STATUS`` and ``irq``, and a write
  after the slot that clears the last enabled bit must drop ``irq`` in the
  cycle after its PREADY. The test also fails if a clear of every bit, a
  mask write or a TIM-mask write was not raised as a slot-held request in
  every cycle from 2 before the slot's first cycle to 2 after its last.
  After each trail's sweep, the expected TTI is made to differ from the
  received one in one byte, and a ``TIM_MASK`` write that flips that byte's
  field is swept from 8 cycles before to 16 after the byte's slot, one trial
  per multiframe. dTIM must change only in the slot that ends the multiframe,
  and take the new mask exactly when PREADY came before the slot read its
  row, as the model predicts. Every ``irq`` edge is timed: one cycle after a
  register write's PREADY, and one cycle after the raw status change of a
  slot. It runs in all three builds.
* ``review_pass_row3`` holds each frame after its row-1 group, one word every
  466 cycles, and releases it at full rate so that row 3's word 0 arrives
  from 8 cycles before to 72 cycles after the timer runs out, once with a
  strobe pending, so that a pass runs, and once without, so that none does.
  PM and TCM1 to TCM3 receive no errors, so their counts and BEI must stay
  zero. Their STAT persistence is one frame, so a STAT 000 read from a stale
  buffer shows as dLTC, and the TTI byte of the held frame must be in the
  received bank. ``review_pass_row3_counts`` sends errors and BEI to the
  row-3 levels too, and runs in every build. Every row-3 trail is served
  with overhead in the held frame, and the latched counts show on which
  side of the pass its slot fell, which the model predicts from the split
  at the pass. A row-3 trail that the pass ran before its row must then be
  served with overhead, as often as the model has such trails.
* ``review_reset_traffic`` resets the block three times and starts the line
  at full rate, with BDI set and BIP errors, in the first cycle after reset.
  The strobe comes in that cycle too, so the first served frame latches,
  and so does an access that waits for the counter-RAM walk: a
  ``DEFECT_MASK`` write, a ``TIM_MASK`` read and a ``NEAR_END_COUNT`` read in
  the three rounds. Every defect edge, three latches and the sticky bits are
  compared with the model.

Backward-report rule
--------------------

The BEI tests check the transmitted BEI against a model of the report rule
(``dv/model/bdo_bwd_model.svh``) rather than against a rate bound. The model
is fed with the receive model's near-end count for every trail slot with
overhead of a terminated level, and it predicts the BEI nibble of every level
that each compared transmit frame sources.

The specification places a report in the second cycle of its trail slot and
a take at the insertion of the level's byte, somewhere between the response
to the row's word 0 and the end of the transmit pipeline. The model does not
use the report cycle. Each report gets a window from its slot start to
``TRAIL_SLOT_CYCLES`` + 2 cycles later, and each take a window from L to
L + D cycles after the request of the row's word 0. Where the two overlap,
both orders are followed, and the byte seen on the line keeps the orders that
give it. Everywhere else the prediction is a single value. A report of a frame
without a usable BIP-8 may carry any count. The tests print how many takes had
a report in their window.

Slot rules
----------

The trail tests that stop or hold the line (``rx_stop_periods``,
``review_realign_latch``, ``review_latch_timer``, ``review_pass_collision``
and ``review_pass_row3``) check every trail slot of the design against the
slot order and latch rules of :doc:`specification`.

* A trail is served with overhead at most once between two row-1 groups, and
  no row-1 group starts while a latch is open.
* Only SM opens a latch. Every trail slot latches while a latch is open and
  none does otherwise, and a slot without overhead always latches.
* PM latches last. A trail latches twice in one latch only when a pass or
  tail ran it and its row is then served with overhead.
* ``counters_latched`` comes within PM's latching slot, and within 105
  cycles of a pass start or 1,122 cycles of a latching frame's row-1
  capture.
* A pass matches a pass of the model. It starts where the model's timer ran
  out, counted like an unobstructed row-1 group from its capture, or after
  the slot running then. Its slots follow each other with no gap until a
  group slot comes between.

The specification does not give the cycle of a pass start to the cycle, so
the start is allowed one cycle either way. The row-1 capture is taken as the
cycle before the least SM slot start seen after the model's row-1 word 0.
A latching frame's latch stays open until PM's slot has written, which the
model does not time. A test fails if the timer runs out within 81 cycles
after such a frame's row-3 capture with a strobe pending, because the model
cannot tell whether a pass starts.

Latency changes
---------------

``tx_latency_change`` terminates every level, inserts every channel and
compares every ``line_tx`` byte with the model. It writes
``CLIENT_LATENCY`` ten times under each of three slot patterns (87% random,
bursts of 408 slots, a slot in every cycle), at a random point of the
frame, through 4, 9, 2, 15, 0, 7, 6, 13, 1, 15 and 4.

* The client mapper follows the take point of :doc:`interface`. It watches
  the PREADY of each ``TX_CTRL`` write, answers every request with the
  latency of its cycle, and leaves out the words that a lower latency drops.
* ``tb_top`` and the mapper check that each ``line_tx`` word comes L + D
  cycles after its slot with the L of its request, and that no word comes
  for a dropped one. The frame before the take is then short by those
  words, whose bytes are not compared and do not enter the BIP-8.
* ``LATENCY`` is read until it shows the new value. Each read must give the
  new value exactly when the take point came before the cycle in which the
  read is decoded.
* Once the words of the old latency are out, ``EVENT_STICKY`` must show
  ``LATENCY_DROP`` exactly when a word was dropped, and never
  ``MISSING_RSP``. With ``LATENCY_DROP`` unmasked, ``irq`` must rise three
  cycles after the first response due under the new value and fall after
  the clear. Mistimed ``irq`` edges are reported at the end of the test, so
  that the words are compared first.
* With a slot in every cycle and an old latency above 0, every take must
  come at word 0 of row 1.
* With ``+answer_dropped`` the mapper answers each dropped word anyway in
  its old cycle when no other word is due then, and ``UNEXPECTED_RSP`` must
  be set exactly when it did.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/tb/bdo_cover.sv``, bound into the design under ``tb_top``. Their names
are listed in ``dv/coverage/cover_points.txt``, and ``make coverage`` fails if
one of them is never hit by the top-level tests of all three builds together,
unless ``dv/coverage/exclusions.tsv`` excludes it with a reason. The names in
the table are relative to the bound instance ``u_cover`` of ``bdo_top``,
except where a path is given. Every cover point of the file is in the table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - event
   * - ``c_oof``, ``c_lof``, ``c_oom``, ``c_lom``, ``c_plm``, ``c_sm_tim``,
       ``c_sm_bdi``, ``c_sm_iae``, ``c_sm_biae``, ``c_pm_tim``,
       ``c_pm_bdi``, ``c_pm_lck``, ``c_pm_oci``, ``c_pm_ais``, each with
       ``_declared`` and ``_cleared``
     - A rising and a falling edge of the raw defect or alignment state
   * - ``c_tcm_tim``, ``c_tcm_bdi``, ``c_tcm_iae``, ``c_tcm_biae``,
       ``c_tcm_lck``, ``c_tcm_oci``, ``c_tcm_ais``, ``c_tcm_ltc``, each with
       ``_declared`` and ``_cleared``
     - A rising and a falling edge of the raw defect on any TCM level
   * - ``c_lof_masks_defect``, ``c_lom_masks_defect``
     - A raw defect held and hidden in the correlated set by dLOF without
       dLOM, and by dLOM without dLOF
   * - ``c_sm_tim_masks_bdi``, ``c_pm_ais_masks_tim``
     - A level's own defect masks its dBDI or dTIM
   * - ``c_client_ais_declared``, ``c_client_ais_cleared``,
       ``c_client_signal_fail_declared``, ``c_client_signal_fail_cleared``,
       ``c_tcm_removed``
     - aAIS and client signal fail raised and cleared, a TCM level removed
   * - ``g_slot[i].c_overhead``
     - A slot with overhead for each slot id ``i`` (0 to 12) of ``slot_id_e``
   * - ``g_slot[i].g_trail.c_latch_overhead``
     - A latching trail slot with overhead, for each trail slot id
   * - ``g_slot[i].g_trail.c_latch_without_overhead``
     - A latching trail slot from a tail or a pass, for each trail slot id
   * - ``c_slot_without_accept``
     - A slot with overhead while out of multiframe
   * - ``c_served_after_pass``, ``c_second_latch``
     - A trail that a pass or tail ran, served with overhead in the same
       frame after PM closed the latch, and before, when it latches again
   * - ``c_counters_latched``, ``c_one_second``
     - The latch pulse and the strobe
   * - ``c_fec_corrected``, ``c_fec_uncorrectable``
     - FEC sideband events of both kinds
   * - ``c_pt_change``, ``c_ftfl_change``, ``g_aps[l].c_change``
     - Channel events, APS/PCC for each level ``l`` (0 to 7)
   * - ``g_gcc[c].c_overflow``, ``g_gcc[c].c_underrun``
     - Overflow and underrun of each GCC channel ``c`` (0 to 2)
   * - ``c_maint_ais``, ``c_maint_lck``, ``c_maint_oci``
     - Each maintenance signal on ``line_tx``
   * - ``c_maint_with_pm_terminated``
     - A maintenance signal while PM is terminated (case S2)
   * - ``c_fec_pass``
     - The FEC area passed through
   * - ``c_missing_rsp``, ``c_unexpected_rsp``
     - Both client response errors
   * - ``c_latency_raised_in_traffic``, ``c_latency_lowered_in_traffic``
     - ``CLIENT_LATENCY`` raised and lowered while ``line_tx`` carries words.
       These follow the register, not the take point, which only the tests
       see
   * - ``c_irq_declared``, ``c_irq_cleared``
     - ``irq`` raised and cleared
   * - ``u_line_rx.u_cover.g_offset[p].c_in_frame``
     - IF entered with the frame at each window offset ``p`` (0 to 39)
   * - ``u_line_rx.u_cover.c_candidate_rejected``,
       ``u_line_rx.u_cover.c_in_frame_lost``
     - A candidate not confirmed, and OOF entered from IF
   * - ``u_line_rx.u_cover.c_stopped_frame``,
       ``u_line_rx.u_cover.c_stopped_frame_in_frame``
     - A stopped-line frame, also while IF
   * - ``u_oh_extract.u_cover.c_tail``
     - The remaining trail slots of an abandoned latching frame
   * - ``u_oh_extract.u_cover.c_pass_latch``
     - An idle pass, which always latches
   * - ``u_oh_extract.u_cover.c_strobe_while_latching``
     - A strobe that arrives while a latching frame is being served
   * - ``u_oh_channels.g_gcc.g_channel[c].u_rx_fifo.u_cover`` and
       ``u_tx_fifo.u_cover``: ``c_full``, ``c_drained``, ``c_push_pop``
     - Each of the six GCC FIFOs full, emptied, and pushed and popped in one
       cycle
   * - ``u_oh_channels.g_gcc.g_channel[c].u_tx_fifo.u_cover.g_pair.c_pop_two``
     - Two bytes popped at once from each transmit FIFO
   * - ``u_regs.u_cover.c_pslverr_ram_window``,
       ``u_regs.u_cover.c_pslverr_counter``,
       ``u_regs.u_cover.c_pslverr_register_read``,
       ``u_regs.u_cover.c_pslverr_register_write``
     - PSLVERR for a missing RAM macro, a counter of a missing trail, a
       register read and a register write

Coverage
--------

``make coverage`` ties the tests of ``make test`` to the code. The
testbenches (three unit testbenches, three formal harnesses and the
top-level testbench in three builds) are built with Verilator line and user
coverage (``--coverage-line --coverage-user --coverage-per-instance``) by
``scripts/run_tests.sh -c``, which gives every test its own data file. The
files of the passing tests are merged, and the report gives lines and branches
per file of ``rtl/*.sv``. The models in ``rtl/models`` and the testbench are
not counted.

By itself, ``make coverage`` builds and runs every test that way. With
``COVERAGE_RUN=DIR`` it reads the data of an earlier
``scripts/run_tests.sh -c -o DIR`` of every test instead. CI uses the second
form: its tests run once, with coverage counters, so nothing is built or run
twice.

The goal is 90% of lines and 90% of branches. The target fails in any of
these cases:

* lines or branches are below the goal;
* a cover point of ``dv/coverage/cover_points.txt`` is never hit and
  ``dv/coverage/exclusions.tsv`` does not exclude it with a reason;
* a test fails that ``dv/tests/known_failures.txt`` does not list, or the run
  holds fewer tests than the lists;
* the data file of a passing test is missing, or a line of it or of the merged
  file does not parse;
* an exclusion no longer matches the source, or names a cover point that is
  not planned.

A listed known failure does not fail the target, but its data is left out
and the report names it. The list holds the ``tx_latency_change`` tests,
whose BIP-8 after a frame shortened by dropped words is wrong. The figures
of the last run are in the results table of the README.

Verilator places one counter on every basic block. We count from these
counters as follows.

* Lines: every source line that holds a statement of a counted block. A line
  is covered when a block that contains it ran at least once, in any
  instance and any build.
* Branches: every arm of an ``if``, ``else if``, ``else``, ``case`` item and
  ``?:`` that Verilator instruments, summed over instances and builds. An
  ``if`` without ``else`` has an implicit ``else`` arm that counts too.

Verilator 5.052 gives no separate condition or expression coverage here, and
toggle coverage is not collected.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one row per source
range or cover point with its reason. A cover-point row has ``cover`` in the
file column, the point's name as its first text and ``-`` as its last. No
cover point is excluded at present. Source ranges are of four kinds:

* the assertion section at the end of each module, inside ``ifndef
  SYNTHESIS``;
* constant functions that only compute a localparam;
* functions whose arms leave by ``return``, which Verilator 5.052 does not
  count (a function run every cycle reads zero), eight functions and one
  ``return`` line;
* the ``default`` arm of the APB state machine, which only catches unused
  state encodings.

A range names its first and last line by their text, so that it follows the
source when lines move, and the report fails when the text is gone.

Known gaps
----------

* The specification does not give the BIP-8 of a frame that words dropped
  at a latency change have shortened. The model folds only the words sent,
  because a dropped word never passes the transmit steps, and the frames
  after it must carry the BIP-8 of frame N-2 as usual.
* Only ``tx_latency_change`` lowers the latency while ``line_tx`` carries
  words. While it is a known failure, ``make coverage`` leaves its data out
  and reports ``c_latency_lowered_in_traffic`` as never hit.
* No test writes a trail mode during a stopped line, so the rule that the
  mode reaches the trail at its next slot after the line resumes, or at the
  next latch, is not checked.
* The saturation arm of the STAT repeat count in the trail engine is never
  reached. The count is stored only while it is below ``stat_persist``, which
  is at most 15, and is cleared when the candidate is accepted, so it never
  holds all ones. The arm is not excluded, so it stays uncovered.
* The FEC accumulators reach saturation only from a deposit of 0xFFFFFFC0
  (``chan_counter_saturation``), because 2^32 events cannot be simulated. The
  GCC counters are driven the whole way, which makes that test about 13
  million cycles long.
* The report-rule model accepts either order of a report and a take whose
  windows overlap, so the exact cycle of each is not checked.
  ``tx_bdi_biae`` checks BIAE and BDI against fixed values only, so the
  specification's rule that a byte sent with BIAE takes and loses the unsent
  count is not checked by any test.
* ``tx_biae_take`` allows either order when a backward report and a take
  fall in overlapping windows, so the rule that a report in the cycle of a
  take is kept for the next byte is allowed rather than enforced.
* The client signal fail of words in flight at a trail mode write is not
  compared, because the model takes the new mode a cycle or two after the
  block does.
* ``review_sticky_race`` never puts the differing TTI byte at index 63, and
  its trails run in monitor mode, so the consequent actions of dTIM are not
  part of it.
* ``trail_latch_stopped`` stops the line for a few thousand cycles. The 2 s
  stop of design review case R5 is not simulated.
* The cover run of the slot-service proof (``make formal``) starts from the
  state after a fixed 1,026-cycle line simulated from reset, with the
  harness assumptions and assertions checked along it, because a pass needs
  1,024 idle cycles. Its covers of a latching pass and of a group during the
  pass therefore show reachability after that prefix only. No cover reaches a
  group captured just after a pass; the ``formal_service`` sweeps in
  simulation show that case.
* Function arms that end in ``return`` are not counted by Verilator 5.052, so
  the functions excluded for that reason are measured only through their
  callers.

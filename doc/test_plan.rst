=========
Test plan
=========

Beidaihe-OTN is tested in simulation by the testbenches of both blocks
(``make test``, run by ``.ci/run``), and checked by
SymbiYosys proofs of five units, by a Rumur model of the OTL deskew and by a
coverage run that ties the tests to the code. Every test is self-checking.
Expected values come from models written from :doc:`specification`, never
from the design.

We run the tests with ``make test``. Every test runs with a fixed seed, taken
from ``+seed`` on its list line or 1 by default.

*************************
OTU4 framer (``bdo_top``)
*************************

The framer is verified by four testbenches and by three proofs with their
harness simulations.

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

Only ``rx_lof_default``, ``rx_lom_default``, ``line_rx/lof_default`` and
``line_rx/lom_default`` wait for the reset integration count of 2,570 frames.

Proofs
------

``make formal`` runs each proof of ``dv/formal`` with the tasks ``prove`` and
``cover`` of its ``.sby`` file and the ``smtbmc`` engine. Every ``prove`` task
is a k-induction of the depth given below, so its properties hold on every
trace from reset and not only up to that depth. A ``cover`` task must reach
every cover statement of its harness within its depth. Each harness is also
simulated in Verilator with its properties as concurrent assertions. These
runs are listed in ``dv/formal/*/tests.list`` and written here as
``formal_aligner/frames`` and so on. They are part of ``make test`` and of the
coverage figures, while the proofs are not.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - harness
     - size and depth
     - properties
   * - ``dv/formal/aligner``
     - ``bdo_line_rx`` at full size (40 window positions, 408-word frames),
       with integrations of 3 frames. k-induction of depth 8, covers to
       depth 24.
     - IF is declared only when the search pattern (FAS bytes 2 to 5) was at
       the candidate and the check pattern (FAS bytes 3 to 5) at the same
       position 408 valid words later. Every candidate has the search
       pattern, no lower position of the same word has one, and a hunting
       aligner with a hit takes a candidate. The line words are free.
       ``formal_aligner/frames`` and ``formal_aligner/noise`` drive line words
       with random gaps.
   * - ``dv/formal/service``
     - The slot sequencer of ``bdo_oh_extract`` in all three builds side by
       side on one input stream, with whole 408-word frames. k-induction of
       depth 3, covers to depth 76 from the state after a fixed line of 1,026
       cycles simulated from reset (see `Known gaps`_).
     - A slot starts only after the one before it has run its 12, 8 or 4
       cycles, and only slots of the build start. A slot without overhead is
       a trail slot and latches, and a trail runs without overhead at most
       once between two SM slots. Every trail slot that starts while a latch
       is open latches, SM opens a latch only when none is open, and PM closes
       it last. Every slot that a captured row owes starts with overhead
       within its service bound of :doc:`specification`, while the row buffer
       holds that row, and a pass or tail never runs a trail whose row waits
       for it. The words count 0 to 407 and restart at 0 with a candidate,
       and ``oh_valid`` is set while the receiver is not OOF. The
       ``formal_service`` tests sweep line stops, passes and tails across
       every row.
   * - ``dv/formal/ram_arb``
     - ``bdo_ram_arb`` in the default and SM/PM with TCM1-6 builds on the same
       requests of its four requesters. k-induction of depth 4, covers to
       depth 520.
     - At most one grant per cycle and only to a requester, APB never while an
       engine requests, and a grant whenever the RAM is ready and a request
       waits. Read data returns two cycles after each granted read. The RAM
       becomes ready when the clear walk of 128 or 512 cycles has written
       every macro word, and nothing is granted before. An access to a present
       region enables exactly one macro, and one to an absent region none.
       ``formal_ram_arb/random`` compares every read with a reference memory.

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
   * - BIP-8 of a frame shortened by dropped words, carried by frame N+2
     - ``tx_latency_change`` in every build (every BIP-8 byte against the
       model), and the assertion of ``bdo_tx`` in every test that each
       BIP-8 byte sent is the fold of the words sent in frame N-2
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
  words, whose bytes are not compared. Its BIP-8 covers only the words
  sent, as transmitter step 4 of :doc:`specification` states, and frame
  N+2 must carry it in every level's BIP-8 byte.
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
* The test counts the takes from the end of its setup, so the take of the
  starting latency is left out, and it must see exactly one take for each
  of its 30 writes.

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

Known gaps
----------

* Only ``tx_latency_change`` lowers the latency while ``line_tx`` carries
  words.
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

****************************************
OTL4.4 multilane block (``bdo_otl_top``)
****************************************

The OTL4.4 block (``bdo_otl_top``) is tested by its own testbench in two
builds, two unit testbenches, two SymbiYosys proofs with their harness
simulations, and a system testbench that runs it with the framer. A Rumur
model of the deskew is run outside CI. Expected values come from models
written from the OTL part of :doc:`specification`, and every test is
self-checking.

A test is written as its testbench or unit followed by its name in the list,
for example ``otl/rx_smoke``, ``system/system_lane_cut`` or
``otl_deskew/start_beyond``. These are also the ids that
``scripts/run_tests.sh`` takes. A test of the narrow-counter build of
``tb_otl`` carries the bench name ``otl_narrow``, as in
``otl_narrow/alarm_regs``. A name that its list gives with several seeds
runs once per seed, and the seeds are left out below. The OTL tests run in
``make test`` and count toward the line and branch figures of
``make coverage``, which include ``rtl/bdo_otl_*.sv``. Its cover points
are listed in `OTL cover points`_.

OTL testbenches
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - testbench
     - test list
     - what it drives and checks
   * - ``tb_otl``
     - ``dv/tests/otl.list``
     - ``bdo_otl_top`` with a far-end OTL4.4 transmitter model that stripes a
       seeded OTU4 stream over the 20 logical lanes and inserts the LLM. Each
       logical lane has its own delay in bits and can sit at any receive
       position, and each physical lane has its own gap pattern (random,
       clustered, back to back, even or drained, up to 100 ppm fast). The far
       end can corrupt FAS, LLM and MFAS bytes, stick, stop, pause or hold a
       lane, step its delay by bits and put one lane on two positions. A
       receive scoreboard compares every ``otu_rx`` word with the sent
       stream. A transmit lane model gives the expected ``lane_tx`` word of
       every slot, and in loopback the far end carries ``lane_tx`` back into
       the receiver. The testbench reads every ``TX_CTRL`` write off the APB
       bus and follows the take rule of :doc:`interface`, so each slot has
       the latency in use in its cycle, and a slot dropped at a decrease
       expects no word. A stand-in for the framer answers each slot that
       latency later and takes a new value at its own word-0 slot, as the
       framer would. The ``lane_tx`` word of a slot must come its latency
       plus 3 cycles after the slot. In every test the testbench also
       asserts the slot pass-through, quiet outputs in reset and the APB
       protocol.
   * - ``tb_otl``, built as ``otl_narrow``
     - ``dv/tests/otl_narrow.list``
     - The same testbench built with ``+define+BDO_OTL_TB_COUNT_BITS=8``,
       which gives ``bdo_otl_top`` 8-bit error counters and every other
       field of the configuration struct at its default. The testbench
       passes this configuration to the design and to the tests, and the
       alarm model, the checker and the register checks take the counter
       width from it.
   * - ``tb_otl_rx_lane``
     - ``dv/unit/otl_rx_lane/tests.list``
     - The frame-period timer and the five receive positions of one physical
       lane, each fed by its own far-end lane source. A lane model applies the
       lane rules per lane word and predicts the status, the error pulses and
       each aligned word with its tags. They are compared in every cycle, and
       so are the period and stop ticks. Every word passed must leave
       exactly 3 cycles after the cycle in which the lane word that holds its
       last bit was at ``lane_rx``. A word that starts on a true lane word
       boundary is also compared with the far end.
   * - ``tb_otl_deskew``
     - ``dv/unit/otl_deskew/tests.list``
     - The reorder and deskew units, fed with tagged lane words and with a
       lane status that the test drives. Skew is set in lane words. The
       physical lanes share one gap pattern, hold back up to 7 words each (a
       gap difference of up to 16 lane words) or run back to back, at the
       nominal rate or 100 ppm fast. A physical lane can also hold its words
       for a number of cycles and then send those it owes back to back.
       Every ``otu_rx`` word is compared with the far-end stream, and the
       start rule is checked at every alignment.
   * - ``tb_system``
     - ``dv/tests/system.list``
     - Framer transmit, a FEC pass-through model, OTL transmit, a skew model
       (the far-end model in loopback), OTL receive, a second FEC model and
       framer receive, in the default builds of both blocks with
       integrations of 12 frames or periods. ``otu_rx`` is compared with
       ``line_tx``, ``lane_tx`` with the striping of ``otu_tx``, and the
       client payload with what was sent. ``dv/system/tb/README.md`` lists
       its checks and the predictions of the lane cut.

The receive scoreboard of ``tb_otl`` accepts the first word after an
alignment only if it carries ``sof`` and starts a frame later than every
frame already passed. Every later word must follow the sent stream, and no
word may leave while the block is not aligned. The latency of a word is
counted from the cycle in which it and every earlier word of the run had all
their lane words at the ports, and for the start row from no earlier than the
cycle in which every lane had its first chunk of that row. It must be under
40 cycles, and a word whose lane words are all in must leave within 40
cycles. ``tb_otl_deskew`` applies the same rule from its own inputs and
allows at most 24 cycles.

The alarm, counter, register and reset tests (``otl/alarm_*``) add an alarm
model that runs on the port inputs of every cycle. It predicts each edge of
the six lane alarms of every position, of OOL, LOL and high skew, of the lane
map and of the duplicate flag, and every FAS, LLM and MFAS error pulse. From
the status and pulses so checked, the checker keeps the sticky bits, the
interrupt summary and the latched counters that the registers must show, and
the tests read them back. Their register reads and writes are held to the
wait bounds of :doc:`interface`.

OTL proofs and model
--------------------

``make formal`` runs the two OTL proofs with the framer's, each with the
tasks ``prove`` and ``cover``. Each harness is also simulated in Verilator
with its properties as concurrent assertions, as ``formal_otl_lane/*`` and
``formal_otl_deskew/*``.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - harness
     - size and depth
     - properties
   * - ``dv/formal/otl_lane``
     - ``bdo_otl_rx_lane`` at position 2 with a lane frame of 16 lane words.
       k-induction of length 4, covers to depth 30.
     - IF is declared only when the search pattern was at the candidate and
       the check pattern at the same offset 16 lane words later, with no
       stopped period in between. Every candidate has the search pattern, no
       lower offset of the same word has one, and a searching lane with a hit
       takes a candidate. The aligned word put out for a lane word is the 16
       bits that end in that lane word at the offset in force, so no word
       waits for a later lane word (``a_aligned_word_latest``). The lane
       words are free, and a stop tick may come only after three idle
       cycles. In simulation ``frames`` must reach IF
       on a framed stream with gaps, ``noise`` must take candidates on planted
       patterns and never declare IF, and ``stops`` must reach IF after 80
       short bursts, each ended by a stop tick.
   * - ``dv/formal/otl_deskew``
     - ``bdo_otl_rx_deskew`` with 3 block rows a frame, 2 blocks per lane
       and a start lead of 3 chunks, behind hold registers as in the
       reorder. k-induction of length 4, covers to depth 24.
     - A held chunk is taken within four cycles and written to its lane's
       bank row with its data. A bank word that is read holds the chunk last
       written to it, of the frame and block row being read and from the
       expected lane, and it is not written in the same cycle. The banks read
       in a cycle are exactly those of the word's five chunks, at their
       addresses. The bank macros are stubs with free read data, and the lane
       status and period tick are tied off, so the proof covers tags and
       addresses but not the data or the alarms. In simulation
       ``aligned_stream`` must give words and read the probed bank word,
       ``beyond_start`` (one lane 5 chunks ahead) must never align, and
       ``impaired`` (skipped and repeated chunks, lane map drops) must
       restart and give words.

``make model`` runs the Rumur model ``dv/murphi/otl_deskew.m``. It is not
part of CI. It needs the Debian package ``rumur``, and the target fails if
the model runs past five minutes. The model is small: 3 logical lanes, 4 blocks per
lane, 2 block rows a frame and 4 LLM values, with no lane more than 3 blocks
ahead of the slowest. It checks these properties:

* a block is never read before it is written or after it is overwritten
* reads follow frame order
* an aligned block never loses alignment while every lane's lead stays
  within the capacity, which is the bank depth less one row for the hold
  register and the read pipeline
* the reader never trails a lane by more than the rows stored

The target also fails if a cover (aligned, or a whole frame read) is never
hit. With the margin set to zero in a copy of the model, the start rule
accepts a lane whose lead equals the bank depth, and the model reports an
alignment loss. That is the case that the tests just beyond the capacity
cover (``otl/rx_skew_beyond``, ``otl_deskew/start_beyond`` and
``formal_otl_deskew/beyond_start``). The model leaves out the bank write
schedule, the chunk halves, the lane alarms and the data.

OTL rules and tests
-------------------

Each row names the tests that exercise the rule of the OTL part of
:doc:`specification` and check its result, as read from the test sources.
Every test of the OTL, system, unit and harness lists appears in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rule
     - tests
   * - Striping of blocks over the logical lanes by the LLM, chunk order in
       a word
     - ``otl/rx_smoke`` and every receive test through the far-end model,
       ``otl/tx_striping``, ``otl_deskew/stream_zero_skew``,
       ``system/system_clean``
   * - LLM wrap, with ``B mod 16`` running on
     - ``otl/rx_llm_wrap`` (frames from before to after LLM 239),
       ``otl/tx_striping_llm_wrap`` (245 frames), ``otl_deskew/llm_wrap``,
       ``otl_rx_lane/gaps_random``, ``otl_rx_lane/gaps_clustered`` and
       ``otl_rx_lane/gaps_back_to_back`` (a wrap in lane frame 1)
   * - Bit order of a physical lane, any logical lane at any position and
       bit offset
     - ``otl_rx_lane/offsets`` (all 16 offsets), the random lane maps and
       bit delays of ``otl/rx_skew_sweep``, the ``otl/rx_ppm_*`` tests and
       ``otl/tx_loopback``, ``system/system_clean_skew`` and
       ``system/system_lane_cut`` (physical lanes permuted and rotated)
   * - Frame period and its tick
     - every ``otl_rx_lane`` test (the tick at every period from reset, and
       a test fails in the cycle in which a tick is due and missing, the
       first one included), the alarm tests (one fixed offset to the model's
       tick), ``otl/alarm_frame_ctrl`` (ticks every ``PERIOD`` cycles from
       the first tick after a new value, and stop ticks every 20 periods)
   * - Lane FAS search at 16 offsets, candidate, confirmation 8,160 lane
       words later
     - ``otl_rx_lane/offsets``, ``otl_rx_lane/false_fas`` (a planted pattern
       is the first candidate and fails), ``formal_otl_lane/frames``,
       ``formal_otl_lane/noise``, and the proof of ``make formal``
   * - FAS errors in IF and OOF after five, check of FAS bytes 3 to 5 only
     - ``otl_rx_lane/fas_corrupt_4``, ``otl_rx_lane/fas_corrupt_5``,
       ``otl_rx_lane/search_byte`` (an error in byte 1 alone is no FAS
       error), ``otl/alarm_fas``, ``otl_narrow/alarm_fas``
   * - Decision points of a lane frame, search resumed after OOF so that the
       LLM and MFAS are still read
     - every ``otl_rx_lane`` test, at fixed delays from the deciding word
       (see `OTL tolerances and readings`_), in particular
       ``otl_rx_lane/fas_corrupt_5``, ``otl_rx_lane/slip_delete``,
       ``otl_rx_lane/slip_insert``, ``otl_rx_lane/slip_start_delete`` and
       ``otl_rx_lane/slip_start_insert`` (a lane frame at bit offset 0,
       whose search resumes after OOF with the word that holds the LLM), and
       ``otl_rx_lane/slip_word_edge`` (an inserted bit moves the search
       pattern from the last bit of a lane word into the next word, which
       arrives before its MFAS word and must not become a candidate)
   * - Stopped physical lane counted as a lane frame with FAS, LLM and MFAS
       wrong, flywheel held
     - ``otl_rx_lane/stopped_pause`` (three periods, three errors of each
       kind, no OOF, lanes resume in place), ``otl_rx_lane/stopped_long``
       (OOF, OOR, OOLLM and OOMFAS with the fifth period),
       ``otl_rx_lane/lof_default`` (a dead lane from reset counts no error),
       ``otl_rx_lane/random_mix``, ``formal_otl_lane/stops``,
       ``otl/alarm_stop``, ``otl/alarm_stop_default``,
       ``otl/alarm_latch_stop`` (five stopped periods one lane frame period
       apart, before the fifth takes the lane out of frame),
       ``system/system_lane_cut``
   * - LLM and MFAS errors of counted lane frames, LLM of 240 or more
     - ``otl_rx_lane/llm_errors`` (an LLM of 250 and the one after it),
       ``otl_rx_lane/mfas_errors``, ``otl_rx_lane/number_change``,
       ``otl/alarm_llm``, ``otl/alarm_mfas``, ``otl/alarm_flywheel_isolated``
       (an LLM of 240 to 255 among its single errors)
   * - LOF and LOR integration on frame periods
     - ``otl_rx_lane/lof_default`` (2,570 periods, declared and cleared),
       ``otl_rx_lane/stopped_long``, ``otl_rx_lane/random_mix``,
       ``otl/alarm_stuck``, ``otl/alarm_stop``, ``otl/alarm_stop_default``,
       ``system/system_lane_cut``
   * - Lane number accepted in OOR only from an LLM below 240 that is the
       previous lane frame's plus 20, none accepted by a lane frame that
       withdraws a number
     - ``otl_rx_lane/offsets``, ``otl_rx_lane/number_change``,
       ``otl_rx_lane/llm_errors``, ``otl_rx_lane/llm_confirm_error`` (LLM 43
       of the confirming lane frame read as 63, so lane frames 2 and 3 accept
       nothing, lane frame 4 accepts with its first word tagged 83, and four
       LLMs off the flywheel right after it leave the number in place),
       ``otl/alarm_llm_off`` and ``otl/rx_llm_insert_off`` (with the LLM
       not inserted no position accepts a number, so every position is OOR
       and OOLLM, the block is OOL and LOL with no map and no duplicate, and
       no word leaves), the accepted number against the model in every alarm
       test and against the far end in the clean system runs
   * - Lane number checked against the flywheel in IR and withdrawn after
       five counted lane frames that differ (a stopped period is one), then
       accepted again, and the block aligned again within the recovery
       bound of :doc:`specification`
     - ``otl_rx_lane/lost_frames_1`` and ``otl_rx_lane/lost_frames_2`` (one
       or two whole lane frames lost while the physical lane holds, with no
       stopped period and no OOLLM), ``otl_rx_lane/llm_offset_lock``
       (candidate and confirming LLMs 20 k off, OOR in lane frame 7 and IR
       in 8, then a lone LLM 20 j off that costs one count and two LLM
       errors and moves no word), ``otl/alarm_flywheel_lost_one`` and
       ``otl/alarm_flywheel_lost_two`` (one physical lane drops one or two
       lane frames of words), ``otl/alarm_flywheel_wrong_accept`` (lane 17
       sends its candidate and confirming lane frames from reset with LLMs
       off by the same multiple of 20, and one LLM error is latched),
       ``otl/alarm_flywheel_isolated`` (six single errored LLMs on one lane,
       each followed by two clean lane frames and costing one count and two
       latched LLM errors, with no OOR and no alignment loss). In the lost
       and wrong-number tests the positions concerned stay IF and keep their
       number until OOR at the fifth counted lane frame (less the stopped
       periods in ``tb_otl``) and accept their number with their own LLM at
       the next. No other position moves. The ``tb_otl`` tests then require
       the block aligned within the bound, counted from the cycle in which
       every lane carries clean lane frames, and 12 frames word for word.
   * - OOLLM and OOMFAS, kept through OOF
     - ``otl_rx_lane/llm_errors``, ``otl_rx_lane/mfas_errors``, the five
       ``otl_rx_lane/slip_*`` tests (OOLLM with OOF in lane frame 9, cleared
       in lane frame 12),
       ``otl_rx_lane/stopped_long``, ``otl/alarm_llm``, ``otl/alarm_mfas``,
       ``otl/alarm_stuck``, ``otl/alarm_slip_delete``,
       ``otl/alarm_slip_insert``, ``otl/alarm_irq``
   * - LLM flywheel, word tags, words passed only in IF and IR
     - every ``otl_rx_lane`` test (``otl_rx_lane/number_change`` and
       ``otl_rx_lane/random_mix`` compare the LLM tag with the model only),
       ``otl/rx_llm_restore_on`` and ``otl/rx_llm_restore_off`` (errored
       FAS, LLM and MFAS bytes in two lane frames move no data)
   * - A passed word 3 cycles after the lane word that holds its last bit,
       whatever the gaps
     - the per-word check of every ``otl_rx_lane`` test,
       ``otl_rx_lane/latency_hold`` (positions 0 and 1 at bit offset 0, the
       physical lane held for 30 cycles after at least 100 words that end a
       chunk), ``a_aligned_word_latest`` in the proof of ``make formal`` for
       ``dv/formal/otl_lane`` and in every ``formal_otl_lane`` test
   * - Lane map and duplicate number
     - ``otl_deskew/map_lane_lost``, ``otl_deskew/map_duplicate``,
       ``otl/rx_duplicate_lane``, ``otl/alarm_duplicate``
   * - Chunk gathering, a word out of place drops its chunk
     - ``otl_deskew/word_slip`` (one lane one lane word ahead)
   * - Bank writes within four cycles, reads of five banks, read only after
       write
     - the proof of ``make formal`` for ``dv/formal/otl_deskew``,
       ``formal_otl_deskew/aligned_stream``,
       ``otl_deskew/stream_back_to_back`` (a word every cycle), and every
       receive scoreboard (a word may not leave before its lane words)
   * - Start rule
     - ``otl_deskew/start_inside`` (a lead of 80 lane words),
       ``otl_deskew/start_beyond`` (87), ``otl/rx_skew_inside``,
       ``otl/rx_skew_beyond``, ``formal_otl_deskew/beyond_start``,
       ``make model``, and the start check of every ``otl_deskew`` test
   * - Alignment loss (map, a chunk out of order, overflow), banks
       discarded, next word a frame start
     - ``otl_deskew/map_lane_lost``, ``otl_deskew/map_duplicate``,
       ``otl_deskew/block_jump``, ``otl_deskew/word_slip``,
       ``otl_deskew/overflow_stop``, ``otl/rx_slip`` (one loss and one gain),
       ``otl/rx_skew_step_beyond``, ``formal_otl_deskew/impaired``, and the
       first-word check of every receive scoreboard
   * - Words in order with ``sof`` on word 0, none while not aligned
     - every receive scoreboard (``tb_otl``, ``tb_otl_deskew``,
       ``tb_system``)
   * - OA2 restore
     - ``otl/rx_llm_restore_on``, ``otl/rx_llm_restore_off``,
       ``otl_deskew/restore_off``, ``otl/tx_loopback_no_restore``, the
       framer's FAS check in the system tests
   * - Usable skew of 64 lane words with a gap difference of 16
     - ``otl/rx_skew_sweep`` (in 15 of its 20 steps one logical lane in
       turn lags the least delayed lane, or leads every other lane, by 126
       to 128 lane bytes, and every fourth step gives the other lanes random
       delays of at most 128 lane bytes instead, with mixed gaps up to 100
       ppm),
       ``otl/rx_ppm_random``, ``otl/rx_ppm_clustered``,
       ``otl/rx_ppm_back_to_back``, ``otl/rx_ppm_even``,
       ``otl/rx_ppm_drain`` and ``otl/rx_ppm_mixed`` (delays up to 64 lane
       words, 100 ppm fast, 40 frames), ``otl_deskew/stream_skew_shared``,
       ``otl_deskew/stream_skew_jitter``, ``otl_deskew/stream_skew_fast``,
       ``otl/tx_loopback``, ``system/system_clean_skew`` (up to 100 lane
       bytes)
   * - Capacity: start at 80 lane words and never at 87, no overflow while
       aligned up to 110
     - ``otl/rx_skew_inside``, ``otl/rx_skew_beyond``,
       ``otl/rx_skew_step_inside`` (110 lane words added while aligned, 60
       frames), ``otl/rx_skew_step_beyond`` (132 added, one loss),
       ``otl_deskew/start_inside``, ``otl_deskew/start_beyond``,
       ``otl_deskew/skew_step_inside``, ``otl_deskew/overflow_stop``
   * - LOL from a duplicate number, OOLLM or the integrating timer
     - ``otl_deskew/lol_timer``, ``otl_deskew/lol_oollm``,
       ``otl_deskew/map_duplicate``, ``otl/alarm_lol_default`` (2,570
       periods), ``otl/alarm_llm_off`` and ``otl/rx_llm_insert_off`` (OOLLM
       on every position), ``otl/alarm_duplicate``, ``otl/alarm_stop``,
       ``otl/rx_skew_beyond``, ``system/system_lane_cut``,
       ``system/system_latency_change``
   * - Skew of each lane
     - ``otl_deskew/skew_measure`` (a lead of 40 lane words, every skew
       within 8 lane words, high skew at threshold 31, and none at 48 from
       the second tick after the change), zero skew while not aligned in
       every ``otl_deskew`` test, ``otl/alarm_high_skew_small`` (``LANE_SKEW``
       and thresholds from 6 to 46 lane words), ``otl/alarm_high_skew``
       (one lane 40 and then 72 lane words behind, thresholds 10 lane words
       either side of the skew, each read after the second tick from its
       write, and the reset threshold of 63 with the skew below it and then
       above it)
   * - High skew decided at each period tick on the skews of every cycle
       since the previous tick, with one chunk of hysteresis, shown in the
       cycle after the tick, and cleared when the block leaves alignment
     - the high-skew check of every ``otl_deskew`` test (the rule applied in
       every cycle to the deskew's own skew outputs, and no change other
       than in the cycle after a tick while aligned),
       ``otl_deskew/high_skew_edges`` (the five lanes of one physical lane
       lead by the threshold of 40 lane words, then by one chunk more, one
       less, two less and the threshold again, so high skew is declared,
       held one chunk either way, cleared two chunks below and declared
       again), ``otl_deskew/high_skew_edges_jitter`` (the same leads with
       jitter, the rule alone), ``otl_deskew/high_skew_swing`` and
       ``otl_deskew/high_skew_swing_jitter`` (a lead of 58 lane words that
       reads above and below the reset threshold of 63 in every period,
       declared once and never cleared), ``otl_deskew/high_skew_excursion``
       (a lead of 48 lane words and an excursion above 63 of under 100
       cycles inside one period, declared in the cycle after the next tick
       and cleared at the tick after), ``otl/alarm_skew_ticks`` (one lane
       24 to 48 lane words behind with random gaps up to 100 ppm, where a
       threshold at the lag declares at the next tick and holds with
       readings across it in every period, one chunk either way holds, two
       chunks below clears, an excursion of four chunks inside one period
       declares and then clears, and two moves of three chunks up and back
       declare and clear),
       ``otl/alarm_skew_ticks_low`` (thresholds below one chunk declare on a
       link without lane skew and hold with even gaps and with skews of one
       and two chunks, a threshold of one chunk holds and one of two chunks
       clears), ``otl/alarm_high_skew`` (the clear when alignment is lost).
       Both ``alarm_skew_ticks`` tests compare every edge and the sticky bit
       with the model at each period.
   * - A ``FRAME_CTRL`` write that would leave ``PERIOD`` at 0 refused with
       PSLVERR, ``FRAME_CTRL`` unchanged
     - ``otl/alarm_frame_ctrl``, ``otl/alarm_regs`` and
       ``otl_narrow/alarm_regs`` (random writes with every byte strobe).
       ``otl/alarm_frame_ctrl`` writes with full and partial byte strobes at
       five values of ``PERIOD``. Each write must be refused exactly when
       ``PERIOD`` would be 0, return ``prdata`` zero and meet the register
       wait bound, and ``FRAME_CTRL`` is read back after it. The other
       configuration registers must stay as written, the period tick and the
       stop ticks of a stopped lane must keep their spacing across refused
       writes, and a new reset must bring back the reset value.
   * - Receive latency
     - every ``otl_deskew`` test (24 cycles), every receive test of
       ``tb_otl`` (40 cycles from the ports), ``otl/rx_lane_hold_short``
       and ``otl/rx_lane_hold`` (the physical lane of a lane 20 lane words
       behind held for 18 or 30 cycles, 12 times), ``otl/alarm_high_skew``
       (a lane 40 and then 72 lane words behind), ``otl_deskew/lane_hold``
       (the same 30-cycle holds at the reorder input),
       ``otl_deskew/lagging_lane`` and ``otl_deskew/lagging_lane_far`` (one
       lane 40 or 64 lane words behind all others, whose largest latency
       must reach 19 cycles, so that a frame end waits on that lane),
       ``otl_rx_lane/latency_hold``
   * - Transmit slot, response latency, missing and unexpected words
     - the slot assertion of ``tb_otl``, ``otl/tx_striping_latency_0``,
       ``otl/tx_striping_latency_63``, ``otl/tx_missing_word`` (five words
       missing, striped as all-ones) and ``otl/tx_unexpected_word`` (five
       words without a slot). The last two expect their sticky bit alone and
       one event pulse per error.
   * - Transmit frame count from the first ``sof``, LLM insertion,
       misplaced ``sof``
     - every transmit test (the source starts in mid-frame),
       ``otl/tx_striping_no_insert``, ``otl/tx_sof_early`` and
       ``otl/tx_sof_late`` (a ``sof`` 5 words early and 3 words late),
       ``otl/tx_sof_row_early`` and ``otl/tx_sof_row_late`` (8 words early
       and late, on a block-row boundary). Each of the four expects one
       misplaced ``sof`` in the model, its sticky bit alone and one event
       pulse.
   * - Transmit striping, lanes sent without skew, all-zero words until the
       first full block row and after a row that a misplaced ``sof`` cut
       short
     - ``otl/tx_striping`` (also ``otl/tx_striping_bursts`` with bursts of
       64 slots and ``otl/tx_striping_ppm``), ``otl/tx_loopback``, the
       system tests, and the four misplaced-``sof`` tests, which compare
       every ``lane_tx`` word. After the cut row of ``otl/tx_sof_early`` and
       ``otl/tx_sof_late`` the 8 slots of the next row must carry all-zero
       words. ``otl/tx_sof_row_early`` and ``otl/tx_sof_row_late`` cut no
       row, so the row before the ``sof`` is sent and no slot takes all-zero
       words.
   * - ``lane_tx`` exactly ``TX_LATENCY`` (``TX_CTRL.LATENCY``) + 3 cycles
       after its slot
     - ``otl/tx_latency_sweep`` (a constant depth at latencies 0, 1, 17, 63
       and 5), ``otl/tx_latency_traffic``, the per-word check of ``tb_otl``
       with the latency in use for each slot, the system tests
       (``TX_LATENCY`` + 3 on every word, at 13 and, in the latency tests,
       also at 16, 19 and 22)
   * - A new ``TX_LATENCY`` taken in the first cycle after its decode in
       which no earlier slot awaits its word, words on their way keeping the
       old latency, and a decrease without loss with the slots stopped
     - ``otl/tx_latency_traffic``. From 4 it writes 9 early in a frame, 2
       while the slots stop for the old latency plus 12 cycles, 0 early in a
       frame, 63 (taken in the cycle of the write, because no word waits at
       latency 0), 17 and then 1 before a take (only 1 is taken), 5, and 4
       with the slots stopped. After a slot gap one cycle shorter than the
       latency in use nothing may be taken, and after a gap of exactly that
       latency the new value is taken at the next slot. It ends with 12 and
       6 taken at word-0 slots. The testbench must count one take for each
       of the nine changes, the model may predict no missing or unexpected
       word, and the event pulses and transmit sticky bits must match the
       model. ``otl/tx_latency_down_stopped`` takes 8 from 17 while the
       slots stop for the old latency plus 12 cycles, and 11 from 20 at the
       slot after a gap of exactly the old latency, each with no slot
       dropped. ``system/system_latency_lossless`` lowers both latencies
       with the slots stopped.
   * - A new ``TX_LATENCY`` taken at the next word-0 slot, counted from the
       last ``sof`` taken
     - ``otl/tx_latency_up`` (8 to 9, 15 and 24, each written mid-frame in
       traffic), ``otl/tx_latency_after_sof`` (a ``sof`` 5 words early and
       later one 3 words late, each followed by a take at the word 0 counted
       from it), the word-0 changes of ``otl/tx_latency_traffic`` and
       ``otl/tx_latency_down_stopped``, and the three decrease tests below.
       Each take must be at a word-0 slot, in the same cycle as the
       stand-in's, which must drop the same answers. An increase drops no
       slot and sets no event. The values of the word-0 tests are 8 or
       more, because random slot gaps leave at most three empty cycles, so
       only a word-0 slot or a forced gap can take.
   * - A decrease at a word-0 slot drops the slots whose words would be due
       with or after the take slot's word, at most the old minus the new
       latency. No word is expected and no ``lane_tx`` word sent for them,
       the frame that the take ends is short, and the take slot's ``sof`` is
       misplaced.
     - ``otl/tx_latency_down`` (24 to 15, 9, 8, 16 and 8, with a slot in
       every cycle before word 0, so exactly the old minus the new latency
       of slots drop at each of the four decreases),
       ``otl/tx_latency_down_gaps`` (the same values with random slot gaps,
       at most that many dropped), ``otl/tx_latency_down_stray`` (as
       ``otl/tx_latency_down``, with the stand-in still answering a dropped
       slot in every cycle in which no other answer is due, and at least one
       such answer an unexpected word), and the change from 12 to 6 of
       ``otl/tx_latency_traffic``. After each take the model must have a
       misplaced ``sof`` exactly when slots were dropped, and all-zero lane
       words exactly for the 8 slots of the block row after one that the
       short frame cut. The event pulses and transmit sticky bits must match
       the model, and every ``lane_tx`` word is compared.
   * - ``TX_LATENCY`` and the framer's ``CLIENT_LATENCY`` taken at the same
       slot when both writes decode between the same two word-0 slots
     - ``system/system_latency_change`` (both registers written in the same
       cycle early in a frame: 4 to 10 in a clean run, 10 to 4 in traffic,
       4 to 13 in a clean run and 13 to 7 in traffic). Both blocks must take
       each change at the same word-0 slot and drop the same slots, from 1
       to the old minus the new latency on a decrease. After a decrease the
       framer must set ``LATENCY_DROP`` and the OTL block ``TX_SOF_ERROR``,
       ``TX_STATUS`` must read the new value, and the far end's slip and
       recovery are predicted edge by edge (`OTL tolerances and
       readings`_). ``system/system_latency_lossless`` (10 to 4 and 13 to 7
       with the slots stopped, 4 to 13 in traffic, each in a clean run with
       both event bits clear).
   * - Register map, reset values, access types, PSLVERR and ``pstrb``
     - ``otl/alarm_regs``, ``otl_narrow/alarm_regs`` (``BUILD`` reads
       0x00000308)
   * - Sticky bits, masks, ``IRQ_SUMMARY`` and ``irq``
     - ``otl/alarm_irq`` (``irq`` two cycles after an OOMFAS edge and in the
       cycle after the PREADY of a clear or mask write that removes the last
       bit), ``otl/alarm_regs``, and the sticky bits read back in every
       alarm test
   * - APB wait bounds
     - the register accesses of the alarm tests, each against its bound,
       ``otl/alarm_reset`` (a counter read from cycle 0 completes in cycle
       66)
   * - Error counters latched on ``one_second``
     - ``otl/alarm_fas``, ``otl/alarm_llm``, ``otl/alarm_mfas``,
       ``otl/alarm_stop`` (one error of each kind per stopped period),
       ``otl/alarm_reset`` (a strobe in cycle 0 latches in the first cycle
       after the walk), ``otl/alarm_irq``, ``otl/mut_counter_carry`` (latch
       cycles two cycles after, in the cycle of and one cycle before the error
       pulses of a stopped lane), ``otl/alarm_latch_stop`` (two physical lanes
       stopped in turn, with latches from two cycles before to two cycles
       after the error pulses of each of five stopped periods), and every
       strobe of the clean system runs (all counts zero). Every latch of
       ``otl/mut_counter_carry`` and ``otl/alarm_latch_stop`` must also equal
       the model's.
   * - Every error pulse counted, also when pulses of one kind on one
       position come a few cycles apart
     - ``otl/alarm_counter_burst_resume`` (one physical lane held for one
       stopped period and resumed so that an errored lane frame of one of
       its positions is decided 203 down to 3 cycles after it, at the reset
       ``PERIOD``), ``otl/alarm_counter_burst_period`` (``PERIOD`` of 5, so
       stopped periods 100 cycles apart, three of them before or after an
       errored lane frame, and five after one, which take the lane out of
       frame), ``otl/alarm_counter_burst_all`` (the same with all four
       physical lanes held, so that every counter has a pulse in each
       stopped period), ``otl/alarm_counter_burst_max`` (``PERIOD`` of 1,
       so stopped periods 20 cycles apart: four of them, a lane frame with
       a good FAS and its LLM and MFAS wrong, and five more, which take the
       lanes out of frame, on each position of one physical lane in turn and
       then on one position with all four held). That is 10 LLM and 10 MFAS
       pulses and 9 FAS pulses on one position within 184 cycles, the most
       that the lane rules allow, and 5 of each on the other held positions.
       Each latch is placed away from the pulses and must equal the model's
       latch on every counter.
   * - Two error pulses of one kind on one position close together, with the
       latch cycle between them, before them, after them or held by the
       clear walk
     - ``otl/alarm_counter_latch`` and ``otl/alarm_counter_latch_walk``. All
       four physical lanes are held for one stopped period 8 lane words before
       the decision of a lane frame with a FAS error on one position, and
       their held words then come back to back, so the block stays aligned.
       ``otl/alarm_counter_latch`` places the latch 2 cycles after the stopped
       period's pulses and 20 before the decision, 3 cycles before the pulses,
       and 50 cycles after the decision. The stopped period's pulses come 22,
       17 and 12 cycles before the decision in these three cases, and 15 and
       83 cycles before it in the walk cases. ``otl/alarm_counter_latch_walk``
       repeats the first case and then latches 2 cycles before the pulses and
       strobes in the walk that follows, so that the held latch falls in the
       last cycle of the decision's pulse window or 20 cycles before the
       decision. The latch before the walk is read back only on the three
       counters of the position, during the walk, because the held latch
       replaces it 65 cycles later. Each latch is placed outside the pulse
       window of the lane frame's error, so every counter must read the
       model's latch as well as the checked pulses, and the model's latch must
       match the stimulus.
   * - Error counters saturate at all ones, and each latch counts from zero
     - ``otl_narrow/alarm_counter_saturation``. Four logical lanes get errors
       between two strobes. Three of them end with 254, 255 and 256 errors,
       each count in a different kind on each lane, and the fourth has an LLM
       and an MFAS error in every one of 319 lane frames and 256 FAS errors
       (four in every five lane frames, since five in a row enter OOF).
       Every counter of every position must read the model's latch, the
       count of the checked error pulses and the planned count saturated at
       255, and nine of them must read all ones. In the next interval the
       same lanes get 0 to 6 errors of each kind, which must read exactly.
       ``otl_narrow/alarm_counter_latch_saturation`` gives one position 253
       LLM and 254 MFAS errors, then the close pair of
       ``otl/alarm_counter_latch``, 12 cycles apart, with all three kinds in
       both pulses, so that the LLM counter reaches 255 with the second pulse
       and the MFAS counter saturates on it. The errors are filled at a
       ``PERIOD`` of 1. The first 54 lane frames of the position have a good
       FAS and give 53 LLM and 54 MFAS errors. All four physical lanes are
       held for four stopped periods after word 0 of each of the first 50,
       so each of these gives 5 LLM and 5 MFAS errors without OOF, and every
       counter of every position gets 200 errors from the holds. ``PERIOD``
       is set back to its reset value before the pair. The latch after the
       pair and the next one, which holds the LLM and MFAS errors of the lane
       frame after the pair, must equal the model's.
   * - Reset and quiet ports
     - the reset assertion of ``tb_otl``, ``otl/alarm_reset`` (three resets
       in traffic with every input active and an APB access in cycle 0),
       the cycle-0 status check of every alarm test,
       ``otl_rx_lane/reset_mid_traffic``
   * - Framer behind a block that is not aligned (stopped-line rule)
     - ``system/system_lane_cut``, ``system/system_latency_change`` (framer
       OOF, dLOF and dLOM while the far end realigns)

OTL design review cases
-----------------------

The cases L1 to L6 of the OTL4.4 plan review and F1 to F6 of the review of the
OTL4.4 fixes, with their tests, are listed in :doc:`design_review`. The skew
capacity tests (``otl/rx_skew_inside``, ``otl/rx_skew_beyond``,
``otl/rx_skew_step_inside`` and ``otl/rx_skew_step_beyond``) give every
physical lane even gaps, so the skew is exactly the one applied. The lagging
lane has its skew from reset, or one physical lane pauses while the block is
aligned, so its five lanes fall back by the stated number of lane words.
Inside the capacity 60 frames must pass without an alignment loss. Beyond it
the block must show LOL, no alignment and no word for 60 frames, keep every
lane number accepted, and set none of the block sticky bits.
``otl/alarm_stop`` and ``otl/alarm_stop_default`` stop one physical lane for
three and a half lane frame periods, and then for 140 frame periods more than
the integration count. Every alarm edge and the latched counts are compared
with the model, and the rebuilt stream must be correct after the last
realignment.

OTL tolerances and readings
---------------------------

The testbenches allow the margins below, where the specification gives no
cycle or where a reading moves in steps.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - check
     - allowed
     - reason
   * - Alarm edges and error pulses in the alarm tests
     - from 16 cycles before to 48 cycles after the model's decision
     - The model decides a lane frame on the word that completes its MFAS
       byte, and the design may decide up to two lane words earlier.
   * - Period tick in the alarm tests
     - one fixed offset, from 4 cycles before to 5 after the model's tick
     - The specification gives no phase for the tick.
   * - An input change in the cycle of a period tick
     - an integration edge that only one of the two readings gives is
       optional
     - Whether the tick counts the change is not stated.
   * - Alignment loss by overflow in the alarm model
     - at a lead between 80 and 128 lane words
     - The point depends on where the chunks fall in the write schedule.
   * - Start rule in ``tb_otl_deskew``
     - a lane up to 22 chunks and 8 lane words past the start row
     - The testbench sees lane words at its inputs, not chunks written.
   * - ``LANE_SKEW`` and the deskew's skew output
     - 8 lane words either way of the model
     - The reading moves in steps of four lane words, and the gaps move the
       lanes a few words apart.
   * - High-skew threshold in ``otl/alarm_high_skew``
     - set 10 lane words above or below the skew, read after the second tick
       from the write
     - As above, and the first tick after a write still judges the cycles
       before it with the old threshold.
   * - High-skew edges in the alarm tests
     - from 4 cycles before to 9 cycles after the model's tick, and an edge
       that only some timing candidates give is optional
     - The specification gives neither the phase of the write rotation
       against the model's cycles nor the delay from ``lane_rx`` to the
       compares. The model decides each tick for every candidate: the four
       slot phases, a collected window that ends from 20 cycles before to 2
       cycles after the tick and is within 2 cycles of the period in length,
       and a threshold compare from 8 cycles before to 28 cycles after the
       model's cycle.
   * - High-skew clear in ``otl/alarm_skew_ticks``
     - from the first period that some slot phase reads at or below the
       clear level to the first that every phase does, or one tick later
       when that tick is in doubt
     - A reading that only some phases give leaves the period in doubt. In
       the steady stretches no tick may be in doubt and no edge may come.
   * - Skew readings in the ``otl_deskew`` high-skew tests
     - one chunk either way of the lead with shared gaps (two chunks when
       the lead is not a multiple of 4 lane words), five chunks with jitter
     - The write rotation swings a reading by one chunk, and jitter moves
       the lanes further apart. With jitter only the rule is checked, and
       the edges are not counted.
   * - LOL after a duplicate number or OOLLM (``tb_otl_deskew``)
     - within 3 cycles
     - The specification gives two cycles and one.
   * - ``irq`` in the alarm checker
     - 3 cycles, and a sticky bit set during a clear may read either way
     - ``irq`` follows a status change by two cycles, which the checker does
       not model. ``otl/alarm_irq`` times its edges exactly.
   * - Latched counters against the alarm model
     - compared unless the pulse window of an error (16 cycles before to 48
       after its decision) straddles the latch or the latch before it
     - The model counts each error by the cycle of its pulse, and an error
       in such a window could fall on either side of the latch. The
       specification gives no delay for the errors of a stopped period, so
       their pulses, of every kind and position, are held to one fixed
       offset to the model's period, taken from the first one seen. Their
       cycle is then exact and no window applies to them. Every latch is
       also compared with the block's own checked pulses.
   * - OOR in ``otl/alarm_flywheel_lost_one`` and
       ``otl/alarm_flywheel_lost_two``
     - at the fifth counted lane frame after the restore, less the stopped
       periods of the lane up to its first word after the restore
     - The idle run of the lane lasts until its first word, so a stopped
       period can still end after the restore, and each stopped period
       counts toward OOR as one lane frame.
   * - Period tick after a new ``PERIOD`` in ``otl/alarm_counter_burst_period``
       and ``otl/alarm_counter_burst_all``
     - not compared from the write to the design's first tick, which must
       come within 2,048 cycles. The model restarts its period there, and
       the offset is learned again within the usual bound.
     - The specification gives no phase for the first tick after a write.
   * - Realignment in the flywheel tests
     - within the recovery bound of :doc:`specification`, counted from the
       cycle after the last dropped word, or from the wrong acceptance in
       ``otl/alarm_flywheel_wrong_accept``
     - From those cycles every lane carries clean lane frames.
   * - Period tick after a new ``PERIOD`` in ``otl/alarm_frame_ctrl``
     - the first tick within 2,048 cycles at any count, the next three
       exactly ``PERIOD`` apart, with the alarm checker off from the first
       new value
     - A new ``PERIOD`` moves the tick away from the model's, and the
       specification gives no phase for the first tick after a write.
   * - Lane cut in ``tb_system``
     - the bounds of ``dv/system/tb/README.md``
     - The bank fill at the cut is not known.
   * - Far end after a lossy decrease in ``tb_system``
     - the bounds of ``dv/system/tb/README.md``. OOF of each position from
       the arrival of lane word d + 1 of its fifth slipped FAS frame to that
       of word d + 3, plus 4 cycles, where d is the number of dropped slots,
       and the block aligned within two frame periods of the last IR.
     - The check of a slipped lane frame falls on lane word d + 2 or d + 3,
       and the start row follows within the skew spread. Each position must
       count exactly five FAS errors up to its OOF. Its LLM and MFAS errors,
       OOLLM and OOMFAS are not predicted, and neither is the far-end framer
       until its line stops.

Four readings of the specification were chosen by the testbenches.

* ``tb_otl_rx_lane`` expects the status and error pulses of each decision a
  fixed number of cycles after the cycle in which the deciding lane word is
  at ``lane_rx``: 3 for the FAS check, 4 for the LLM and MFAS, and 2 after
  the idle cycle that completes a stopped period. The specification names
  the deciding word and gives the 3 cycles of a passed word, but not the
  delays of the decisions.
* The receive scoreboard of ``tb_otl`` takes no latency for the words that
  leave while a test expects corruption, which lasts from an impairment
  that feeds a position with other bits (a duplicate or stuck lane, a slip,
  the skew step of ``otl/alarm_high_skew``) to the next alignment loss.
  Such words may be built from other bits than those sent, so the latency,
  counted from the sent lane words, is not defined for them. Their data may
  differ from the sent stream too.
* ``tb_system`` reads the framer's dLOF count as starting with the stopped
  period that declares OOF, as the framer's reference model does, and it
  accepts both readings of a tick in the cycle of the edge that starts an
  integration.
* The take tracker of ``tb_otl`` holds a written ``TX_LATENCY`` from the
  cycle of the write's PREADY, drops the latest slots first, and counts
  word 0 from the last ``sof`` taken. A ``sof`` taken in the cycle of a
  slot that decides a pending take fails the test when the two readings of
  its count would take at different slots. No test makes the two meet on
  one slot. The stand-in counts word 0 by its own frame index, and every
  word-0 take must fall in the same cycle in both.

OTL cover points
----------------

The cover points of the OTL block are ``cover property`` statements in
``dv/otl/tb/bdo_otl_cover.sv``, bound into ``bdo_otl_top`` as ``u_otl_cover``
by ``tb_otl``. They look only at the ports of ``bdo_otl_top`` and at the nets
between its units, so they do not depend on how the units are built. Their names are
listed after the framer's in ``dv/coverage/cover_points.txt`` with the prefix
``u_otl_cover.``, and the report reads them below ``tb_otl.u_dut``.
``make coverage`` fails if one of them is hit by no test of
``dv/tests/otl.list`` or ``dv/tests/otl_narrow.list`` and
``dv/coverage/exclusions.tsv`` does not exclude it with a reason.
``tb_system`` does not bind them.

Lane alarm edges count on any receive position. Leaving the reset state
(OOF and OOR on every position, OOL) is not counted as an edge. The latch of
the error counters and the clear walk are not visible at the top, so the
cover module follows them from ``one_second`` with the latch rules of
:doc:`interface` (OTL error counters).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - event
   * - ``c_oof``, ``c_lof``, ``c_oor``, ``c_lor``, ``c_oollm``, ``c_oomfas``,
       each with ``_declared`` and ``_cleared``
     - A rising and a falling edge of the lane alarm on any position
   * - ``c_number_withdrawn_in_frame``
     - OOR entered by a position that stays in frame, which withdraws its
       lane number
   * - ``c_fas_error``, ``c_llm_error``, ``c_mfas_error``
     - An error pulse of each kind on any position
   * - ``c_stopped_period``, ``c_stopped_period_in_frame``
     - A stopped period of any physical lane, and one while a position of
       that lane is in frame
   * - ``c_duplicate``
     - A duplicate lane number raised
   * - ``c_ool``, ``c_lol``, ``c_high_skew``, each with ``_declared`` and
       ``_cleared``
     - A rising and a falling edge of the block alarm
   * - ``c_lol_by_duplicate``, ``c_lol_by_oollm``, ``c_lol_by_timer``
     - LOL with a duplicate, with OOLLM on a position and no duplicate, and
       with neither for the last two cycles (the integrating timer alone)
   * - ``c_llm_restore_off``, ``c_llm_insert_off``
     - Word 0 of a frame on ``otu_rx`` with ``RESTORE`` clear, and on
       ``otu_tx`` with ``INSERT`` clear
   * - ``c_tx_missing``, ``c_tx_unexpected``, ``c_tx_sof_error``
     - A missing word, an unexpected word and a misplaced ``sof`` on
       ``otu_tx``
   * - ``c_counters_latched``
     - A latch cycle of the error counters
   * - ``c_strobe_held_by_walk``
     - A ``one_second`` strobe that waits for a clear walk, after reset or
       after a latch
   * - ``c_error_in_latch_cycle``
     - A lane error pulse in a latch cycle, which that latch counts
   * - ``c_counter_read_saturated``
     - A counter read that returns all ones, reached in the narrow build
   * - ``c_pslverr_unmapped_read``, ``c_pslverr_unmapped_write``,
       ``c_pslverr_position_beyond``, ``c_pslverr_read_only_write``
     - PSLVERR for a read and for a write of an offset outside the map, for
       positions 20 to 31 of a per-position array, and for a write to an RO
       register
   * - ``c_irq_declared``, ``c_irq_cleared``
     - ``irq`` raised and cleared
   * - ``c_reset_in_traffic``
     - ``rst_n`` asserted while the block is aligned and ``lane_tx`` has
       carried a word in the last 16 cycles
   * - ``c_access_in_cycle_0``
     - An APB access phase in cycle 0 after a reset

A 16-bit counter of the default build reaches all ones only after 65,535
errors. One error a lane frame takes about 535 million cycles at one lane
word a cycle. Four stopped periods before each good FAS give at most five
LLM and MFAS errors a lane frame, which still leaves about 107 million
cycles.
``c_counter_read_saturated`` is therefore reached in the narrow build, where
all ones is 255 (``otl_narrow/alarm_counter_saturation``).

OTL known gaps
--------------

The following checks are not made.

* The latency of the words that leave while corruption is expected is not
  checked (see `OTL tolerances and readings`_).
* The close pairs of ``otl/alarm_counter_latch``,
  ``otl/alarm_counter_latch_walk`` and
  ``otl_narrow/alarm_counter_latch_saturation`` end with an error on a
  running lane, so no latch falls closer to that error than 17 cycles
  before or 48 cycles after the model's decision. A closer latch would be
  compared with the pulses only.
* The capacity points (80 and 87 lane words at the start row, 110 and 132
  added while aligned) are tested with no gap difference between the
  physical lanes. Skews of 81 to 86 lane words at the start row, where the
  outcome depends on the write schedule, are not tested.
* A missing word is never word 0, and each ``sof`` test moves one ``sof``.
* Only the default configuration and the narrow build with 8-bit error
  counters are simulated. The 16-bit counters of the default build never
  reach all ones in simulation, no other counter width is simulated, and
  ``RESTORE`` and ``INSERT`` are simulated only with their default reset
  values.
* ``irq`` after a mask write that enables a sticky bit already set is
  checked only within 12 cycles of the write (``otl/alarm_irq``) and after 4
  cycles (``otl/alarm_regs``), not in the cycle after its PREADY.
* The integrations are simulated at their reset count of 2,570 periods only
  in ``otl_rx_lane/lof_default``, ``otl/alarm_stop_default`` and
  ``otl/alarm_lol_default``. The system tests use 12 frames and periods.
* The FEC models of ``tb_system`` never correct or report anything, and
  ``tb_system`` prints ``LANE_SKEW`` without comparing it.
* Counts from stopped periods are compared at a ``PERIOD`` of 1, 5 and the
  reset value only. The model decides a lane frame with its MFAS byte, so
  no test holds a lane between the FAS check and the LLM read of one lane
  frame, where OOF would come before that LLM and MFAS are read.
* High skew is tested at the reset ``PERIOD`` only. At a ``PERIOD`` of 1 or
  2 the model's allowance of two collected cycles either way leaves windows
  with no reading, so any clear there is taken as optional. The tests at
  short periods keep ``HIGH_SKEW`` at 255.
* The proofs run at a small size. The deskew proof leaves the bank read data
  free, and neither proof covers the alarms or the integrations. The
  harnesses read the RTL with ``SYNTHESIS`` defined, so the assertions of
  ``bdo_otl_rx_lane`` on acceptance from an LLM in sequence are checked in
  simulation only.
* ``otl_rx_lane/lost_frames_1``, ``otl_rx_lane/lost_frames_2``,
  ``otl_rx_lane/llm_offset_lock`` and ``otl_rx_lane/llm_confirm_error`` were
  written together with the RTL that they test.
* In ``tb_otl`` every lost-lane-frame case includes stopped periods. A lane
  that loses whole lane frames with no stopped period is covered only by
  ``otl_rx_lane/lost_frames_1`` and ``otl_rx_lane/lost_frames_2``.
* The recovery bound is checked only in the reset configuration at the
  nominal rate, with random gaps and up to 20 lane words of skew, and each
  flywheel test runs one listed seed. Five consecutive LLMs of 240 or more
  in IR, LLM errors mixed with FAS errors during recovery, and errors on
  several lanes at once are not tested.
* The transmitter and the stand-in follow one model of the take rule. No
  test decodes a write in or just before a word-0 slot, takes at word 0
  with an old latency below 4, lowers the latency to 0 at word 0, or puts a
  ``sof`` and a take on the same slot. Transmit events are compared with the
  model by count, not by cycle.
* In the system tests the far-end framer is not predicted between the slip
  and OTL OOL, and ``client_rx`` is not checked until the chain has settled
  after the realignment. Only slips of 5 and 6 lane words are run, and the
  cases in which the framer takes a new latency alone are not tested.
* The edge window and timing candidates of the high-skew model are wide.
  In ``tb_otl`` the clear of high skew on an alignment loss is exercised
  only by ``otl/alarm_high_skew``, and ``otl/alarm_frame_ctrl`` holds the
  first period after a legal ``PERIOD`` write only to a 2,048-cycle
  bound.

********
Coverage
********

``make coverage`` ties the tests of ``make test`` to the code of both
blocks. Every testbench (the unit testbenches, the formal harnesses,
``tb_top`` in three builds, ``tb_otl`` in two and ``tb_system``) is built
with Verilator line and user coverage
(``--coverage-line --coverage-user --coverage-per-instance``) by
``scripts/run_tests.sh -c``, which gives every test its own data file. The
files of the passing tests are merged, and the report gives lines and branches
per file of ``rtl/*.sv``. The models in ``rtl/models`` and the testbenches are
not counted.

By itself, ``make coverage`` builds and runs every test that way. With
``COVERAGE_RUN=DIR`` it reads the data of an earlier
``scripts/run_tests.sh -c -o DIR`` of every test instead. CI uses the second
form: its tests run once, with coverage counters, so nothing is built or run
twice.

The goal is 90% of lines and 90% of branches. The target fails in any of
these cases:

* the lines or the branches of any one file of ``rtl/*.sv``, or of all of
  them together, are below the goal;
* a cover point of ``dv/coverage/cover_points.txt`` is never hit and
  ``dv/coverage/exclusions.tsv`` does not exclude it with a reason;
* a test fails that ``dv/tests/known_failures.txt`` does not list, or the run
  holds fewer tests than the lists;
* the data file of a passing test is missing, or a line of it or of the merged
  file does not parse;
* an exclusion no longer matches the source, or names a cover point that is
  not planned.

A listed known failure does not fail the target, but its data is left out
and the report names it. The list is empty at present. The figures of the
last run are in the results table of the README.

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

* the assertion section at the end of a module, inside ``ifndef
  SYNTHESIS``;
* constant functions that only compute a localparam;
* functions whose arms leave by ``return``, which Verilator 5.052 does not
  count (a function run every cycle reads zero), eight functions and one
  ``return`` line;
* the ``default`` arm of the APB state machine, which only catches unused
  state encodings.

A range names its first and last line by their text, so that it follows the
source when lines move, and the report fails when the text is gone.

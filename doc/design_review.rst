=============
Design review
=============

Each plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show, and the plan was fixed before the RTL was written.
Later work that changed the architecture was reviewed in the same way.

Each row gives the failing case, its severity, the fix or the reason for none,
and the test or run that covers it. Where the test is narrower than the case,
the row says so.

*************************
OTU4 framer (``bdo_top``)
*************************

The framer's plan was reviewed first, with the faults R1 to R8. The table
also keeps cases S1 to S6, further faults of the plan with their fixes, and
the area rework had a review of its own (A1 to A3). A top-level test is named
as in ``dv/tests/top.list`` with its builds, a unit or harness test as
``unit/name`` from its ``tests.list``, and a run by its make target.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - id
     - severity
     - failing case
     - fix
     - test
   * - R1
     - high
     - The transmit prefetch for frame N+1 was issued at f = 204 and overwrote
       frame N's PSI staging byte before f = 306. Every frame then sent
       PSI[m+1], so PT was accepted from PSI[1] in loopback and dPLM rose. The
       row-3 TTI bytes flipped between indices m and m+1.
     - Each staging entry is refilled for the next frame only after its own
       row's word 0 has passed insertion.
     - ``tx_r1_psi`` (default and SM/PM with TCM1-6 builds): loopback with
       PSI[1] unlike PSI[0] and a distinct TTI per level, at three receive
       phases against the transmit frame. Every transmitted overhead byte is
       compared with the model, and the accepted PT, the absence of dPLM and
       dTIM, and the sent TTI in a received bank are checked. ``tx_overhead``
       (three builds) compares every transmitted TTI and PSI byte.
   * - R2
     - high
     - dTIM came from each multiframe's raw received bytes. One bit error in a
       SAPI byte raised dTIM for 64 frames and brought ODU-AIS and BDI. A TTI
       change in mid-multiframe raised dTIM 192 frames before acceptance.
       Garbage bytes written during the five frames before OOF after a slip
       did the same.
     - dTIM follows the accepted TTI. At a bank swap it takes the accepted
       multiframe's received mismatch, and at every other multiframe end the
       accepted-versus-expected mismatch.
     - ``trail_tim_single_error`` (default, SM/PM with TCM1-6) and
       ``trail_tim_slip`` (default, SM/PM only), with the TIM action on every
       level: no dTIM, and the transmitted BDI compared with the model.
       ``trail_tti_change`` (three builds): a change at index 20 gives dTIM in
       the model's frame. Unit tests ``trail_engine/tti_sapi_error``,
       ``trail_engine/tti_slip`` and ``trail_engine/tti_change``.
   * - R3
     - medium
     - After a swap the received bank still held the TTI from two versions
       back, so the sequence Y, Y, Y, X, Y accepted X after one multiframe and
       then Y again.
     - A just-swapped bit makes the first multiframe after a swap compare
       against the accepted bank.
     - ``trail_tti_yyyxy`` (default, SM/PM only): exactly one acceptance.
       Unit test ``trail_engine/tti_flap`` starts with X accepted, so the
       received bank holds X from two versions back as in the case.
   * - R4
     - high
     - Transmit stages advanced only on line_tx_slot, so latency varied with
       the slot pattern and responses in slot-less cycles were lost. A receive
       pipeline enabled by valid had the same fault.
     - Both directions are per-cycle pipelines with valid tokens. Only the
       frame counters and the receive window register advance on slot or
       valid.
     - ``tx_latency_0`` and ``tx_latency_4`` (default), ``tx_latency_15``
       (default, SM/PM with TCM1-6) and ``tx_latency_9`` (SM/PM only) under
       random, clustered and back-to-back slots. ``rx_align_offsets`` (three
       builds), ``rx_ppm_fast_random``, ``rx_ppm_fast_clustered`` and
       ``rx_ppm_fast_back_to_back``. The
       testbench asserts both latencies in every top-level test. Unit tests
       ``line_rx/offsets``, ``line_rx/gaps_random``,
       ``line_rx/gaps_clustered`` and ``line_rx/gaps_back_to_back``.
   * - R5
     - medium
     - A one_second strobe in mid-round latched some trails on frame N and
       others on frame N+1. With the line stopped nothing latched.
     - The strobe is held pending and sampled at the row-1 group, so every
       trail and the FEC counters latch on one frame. After 1,024 cycles
       without a group a pass without overhead runs.
     - ``trail_latch_sweep`` (default, SM/PM with TCM1-6): the strobe at
       every 16th cycle of a frame and at every cycle near the frame boundary,
       with BIP errors, and the latched counts compared each time.
       ``trail_latch_stopped`` (default, SM/PM only): strobes during a stop of
       a few thousand cycles, not the 2 s of the case. Unit test
       ``trail_engine/latch``, and the service proof of ``make formal``.
   * - R6
     - medium
     - aAIS was raised for dLOF or dLOM only when SM was terminated, so a fibre
       cut with SM in monitor or off sent noise to the client.
     - dLOF and dLOM raise aAIS in every SM mode. Only SM dTIM is gated by
       terminate mode and its action enable.
     - ``chan_lof_modes`` (default, SM/PM only) and ``chan_lom_modes``
       (default, SM/PM with TCM1-6): SM off, monitor and terminate, with
       ODU-AIS and signal fail checked on every client frame between the
       defect edges.
   * - R7
     - high
     - Adding TCM1-6 was estimated at about 35% of the SM/PM-only area against
       a 15% limit, from per-level counters in flops, overhead buffers, read
       multiplexers and insertion logic.
     - Trails are served per row with no per-level buffering, the counters
       move to one counter RAM macro, the state entry is lean and insertion is
       shared. The three extra RAM macros remain, because exact TTI
       acceptance needs them, so the target is decided by measurement. The
       first synthesis missed it, which led to the area rework below.
     - ``make synth`` for the SM/PM-only and SM/PM with TCM1-6 builds, with
       ``make breakdown`` for the per-level parts. The measured figures are in
       the README.
   * - R8
     - low
     - The APB RAM-window wait bound ignored the clear walk after reset, which
       took 3,072 cycles in the default build.
     - All macros are cleared in parallel, one word per cycle (now 128 cycles,
       or 512 in the SM/PM build with TCM1-6, whose last region is a 512x8
       macro), and the bound after reset is the clear plus the normal wait.
     - ``apb_ram_after_reset`` (all three builds): a RAM-window read in the
       first cycle after reset, three times. It waits for the 128-cycle walk
       in the default and SM/PM-only builds and for the 512-cycle walk in
       the SM/PM build with TCM1-6.
   * - S1
     - high
     - With the line stopped no frame boundary comes, so OOF and dLOF were
       never declared, no slot ran and the transmitter repeated the last BEI
       (up to 8 per frame) with BDI clear. Client signal fail waited for a
       client frame start that never came.
     - Every 467 cycles without a valid word count as a frame with FAS and
       MFAS wrong, so OOF and then dLOF follow. Reports are sent once and BEI
       is 0 without a new report, BDI follows dLOF, and client signal fail
       rises at once and clears only at a frame start.
     - ``rx_stopped_line`` (default, SM/PM with TCM1-6),
       ``review_stopped_line`` (three builds) and unit test
       ``line_rx/stopped_line``.
   * - S2
     - high
     - With PM terminated and LCK selected, PM and PSI insertion overwrote the
       0x55 pattern with a normal STAT and payload type, so the far end saw no
       dLCK and took the pattern as payload. OCI and AIS failed the same way.
     - While a maintenance signal is selected, PM and PSI insertion are
       suppressed, and FTFL insertion too for LCK and OCI.
     - ``tx_maint`` (three builds): each signal decoded from ``line_tx`` as
       the far end sees it, with PM terminated.
   * - S3
     - medium
     - After a one-byte insertion the fifth FAS failure entered OOF and the
       true FAS matched one word later, so the row buffer was captured again
       within one cycle, during the SM slot. A latch begun at row 1 was never
       completed by the other trails.
     - A candidate frame's overhead is not served, so the row buffer is only
       captured for confirmed frames. A latching frame that is abandoned runs
       its remaining trail slots at once without overhead, and a trail served
       that way is not served again in the same frame.
     - ``review_realign_latch``, ``review_realign_latch_oof`` and
       ``review_realign_latch_stop`` (default, the last also SM/PM only),
       ``review_latch_timer`` (default, SM/PM with TCM1-6) and
       ``review_pass_collision`` (default). Harness test
       ``formal_service/idle_abandon``, and the service proof of
       ``make formal`` (each trail served once per frame).
   * - S4
     - medium
     - With PM in monitor mode, PSI, FTFL, APS and GCC insertion still changed
       OPU and overhead bytes after the client computed its PM BIP-8, giving 3
       false PM violations every 256 frames and a wrong payload type.
     - PSI is inserted only when PM is terminated. FTFL, APS, GCC1 and GCC2
       insertion each have an enable, and the client's bytes pass when it is
       clear.
     - ``review_pm_passthrough`` (default twice, SM/PM only): a client that
       computes its own PM BIP-8 and PT in loopback with PM in monitor mode,
       zero PM violations over 300 frames and one injected error counted
       once. ``tx_overhead_modes`` (default) with random modes.
   * - S5
     - medium
     - Receive and transmit frames run at different rates, so a BEI report
       could be sent twice or never, and the plan did not say which.
     - Each report is sent once and BEI is 0 without a new one. A zero report
       never replaces an unsent nonzero one, and of two nonzero reports the
       older is dropped.
     - ``review_bei_rates`` (default, SM/PM with TCM1-6),
       ``review_bei_rates_wide`` (default, SM/PM only),
       ``review_bei_rates_dense`` (default) and ``tx_bei`` (default, also
       with ``+dense``, and SM/PM only), against the report-rule model.
   * - S6
     - high
     - G.709 computes FEC parity over unscrambled data, but the block handed a
       scrambled frame to the external encoder without a frame marker, so a
       standard far end could not decode it.
     - line_tx carries a start-of-frame marker, and the FEC neighbours are
       specified to descramble, compute or check parity, and scramble again,
       on both sides.
     - The ``line_tx`` monitor of every transmit test fails a frame without
       ``sof`` or with ``sof`` out of place, and ``tx_fec_modes`` (three
       builds) checks the FEC area in both modes. The neighbours themselves are
       outside the block.

The first reviewers also raised four points outside their faults.

* The STAT clear rules are stated in :doc:`specification` and pinned by the
  STAT-alternating tests ``trail_stat_alt`` and ``trail_engine/stat``.
* The priority encoder of the FAS search is written as a tree.
* The trail engine registers the row it reads and the popcount before the
  saturating add.
* The 2,570-frame LOF and LOM defaults are used only by their own directed
  tests (see :doc:`test_plan`).

Review of the area rework
-------------------------

The area rework moves the trail state, the TIM mask and the sticky and mask
bits of the trail defects into the counter RAM, and the byte RAM onto
register-file macros. It was reviewed in the same way before design work, with
the requirements and the plan and its area-rework section.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - id
     - severity
     - failing case
     - fix
     - test
   * - A1
     - high
     - Software writes 0x80 to SM's sticky register. Its read-modify-write
       reads the trail's row, SM's slot then reads the same row, declares
       dBDI and writes sticky 0xC0, and the APB write lands last with 0x00.
       The dBDI sticky bit and its interrupt are lost while the status shows
       dBDI. In the other order the slot's write-back undoes a clear that was
       already acknowledged, and a whole-row write also rewrites the trail's
       BDI count and bank pointer outside its slot.
     - Sticky, mask and TIM mask have a row of their own. APB posts a
       one-entry request that the trail engine commits in a counter-RAM cycle
       outside every slot's row accesses, never between a slot's read and its
       write-back. Slots only set sticky bits. The summary flop is recomputed
       at the commit, and PREADY follows it.
     - ``review_sticky_race`` (all three builds): a sticky clear, a mask
       write and a TIM-mask write swept over every cycle of a slot that
       changes a defect, then a TIM-mask write swept across the slot that
       decides dTIM, with dTIM and every ``irq`` edge compared with the
       model. Unit test ``trail_engine/reg_sweep`` checks dTIM too. The
       assertions of ``bdo_trail_engine`` check that state rows are written
       only in their trail's slot and that no commit falls between a slot's
       read of the row and its write-back, in every test.
   * - A2
     - high
     - With ten-cycle slots a pass without a frame (or the flush of an
       abandoned latching frame) takes 80 cycles. A row-3 capture right after
       it starts waits, and PM runs after row 4's word 0 has overwritten the
       row buffer. PM then reads reserved zeros: false BIP violations, STAT
       000, a zero TTI byte and a wrong BEI.
     - Pass and flush slots change no state and touch only counter rows. A
       captured row group goes ahead of pass slots that have not started, and
       the service bound covers a pass followed by a group.
     - ``review_pass_row3`` (default) and ``review_pass_row3_counts`` (every
       build): row 3 captured from 8 cycles before to 72 after a pass is due,
       with and without a strobe. The service proof of ``make formal``, whose
       cover run reaches a latching pass and a group captured after it from a
       1,026-cycle simulated prefix, and the harness sweeps
       ``formal_service/stop_row1`` to ``stop_row4``,
       ``formal_service/pass_row1_latch`` to ``pass_row4_latch``,
       ``formal_service/strobe_in_stop_row2``, ``strobe_in_stop_row3``,
       ``formal_service/tail_row2``, ``formal_service/tail_row3`` and
       ``formal_service/random_line``. A pass runs only for a pending strobe,
       so the case arises only with a strobe in a stop.
   * - A3
     - medium
     - After reset the first row-1 group can start about 412 cycles in,
       inside the 512-cycle byte-RAM clear. If the trail state lives in the
       counter RAM and the engines skip RAM work until the clear ends, the
       first served frame is skipped and dBDI declares one frame late. If the
       slot runs, the walk overwrites its update.
     - The counter RAM has its own short walk over its rows, with reset
       values, finished long before the first group and independent of the
       byte-RAM clear.
     - ``review_reset_traffic`` (three builds): line at full rate with BDI and
       BIP errors from the first cycle after reset, and every defect edge,
       three latches and the sticky bits compared with the model.

****************************************
OTL4.4 multilane block (``bdo_otl_top``)
****************************************

Review of the OTL4.4 plan
-------------------------

The OTL4.4 plan was reviewed in the same way before design work, with the
requirements, the plan and the framer's conventions and ports. The bank
arithmetic was checked by reasoning in the review, and at 3 block rows a frame
and 2 blocks a lane by the deskew proof of ``make formal``. The five chunks of
every output word fall in
five different banks, also at block-row and frame boundaries and at the LLM
wrap, and each bank takes 0.5 writes per cycle. ``B mod 16`` runs on at the
wrap because 12,240 is 765 x 16. The plan now includes the fixes of L1 to
L4. L5 and L6 were answered from the framer's specification, which the
review did not have.

Tests of the OTL testbench are named ``otl/name``, those of the system
testbench ``system/name``, and unit and harness tests ``unit/name``, as in
:doc:`test_plan`. They run in the default configuration, except
``otl_narrow/name``, which is a test of the build with 8-bit error counters.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - id
     - severity
     - failing case
     - fix or reason for none
     - test
   * - L1
     - high
     - Physical lane 2 stops delivering words. Its five positions check the
       FAS only at the expected position, which is counted in lane words, so
       with no words there is no FAS error, no OOF and no LOF, and the lane
       numbers stay accepted.
     - Every 20 x 467 cycles without a word on a physical lane count, for
       each of its positions, as a lane frame with the FAS, LLM and MFAS
       wrong. Such a period does not advance the flywheel, so a lane that
       only paused keeps its place. This is the framer's stopped-line rule
       applied to lanes.
     - ``otl/alarm_stop_default``: a physical lane stopped for three and a
       half lane frame periods (its positions stay in frame, with one FAS,
       LLM and MFAS error each per stopped period), then for 2,710 frame
       periods, past the
       2,570-period integrations, then resumed. Every lane alarm, OOL and LOL
       edge is compared with the alarm model, and the rebuilt stream is
       checked after realignment. ``otl/alarm_stop`` does the same with
       40-period integrations, and ``system/system_lane_cut`` predicts the
       stopped periods, the lane alarms, OOL, LOL and the framer's defects of
       a cut with 12-period integrations. Unit tests
       ``otl_rx_lane/stopped_pause``, ``otl_rx_lane/stopped_long`` and
       ``otl_rx_lane/lof_default``, and harness test
       ``formal_otl_lane/stops``.
   * - L2
     - high
     - Lane 7 lags by 300 bytes, beyond the capacity. The reader starts at a
       frame boundary and releases words 0 and 1, which need only early
       lanes, then overflows, restarts at the next boundary and releases two
       more words. Every frame gives an alignment loss and a two-word
       fragment with a FAS, and the framer behind can declare in-frame on
       spliced frames.
     - The reader starts, and the block declares itself aligned, only when
       every lane has written the first chunk of a common start row and no
       lane is more than 21 chunks past it. No word leaves before that, so a
       skew beyond the capacity gives one alignment loss and no fragment.
     - ``otl/rx_skew_beyond``: one lane 87 lane words (174 lane bytes)
       behind from reset, the least skew the start rule must refuse, held for
       60 frames. The block must show LOL, no alignment and no word, and set
       none of the block sticky bits that raise ``irq``.
       ``otl/rx_skew_step_beyond``: 132 lane words added while aligned give
       exactly one alignment loss, then the same. ``otl/rx_skew_inside`` (80
       lane words) and ``otl/rx_skew_step_inside`` (110 added) keep a correct
       stream for 60 frames. These tests use the same even gaps on every
       physical lane, and the 300-byte skew of the case is not simulated. Unit tests
       ``otl_deskew/start_inside``, ``otl_deskew/start_beyond`` and
       ``otl_deskew/overflow_stop``, harness test
       ``formal_otl_deskew/beyond_start``, and ``make model``.
   * - L3
     - medium
     - Lane 0 lags by 126 bytes. Word 8b+1 needs only lanes 2 to 4, whose
       data arrived about 68 cycles before lane 0's data for word 8b. Words
       leave in order, so word 8b+1 waits for word 8b, and a bound of 40
       cycles from the last lane word that a word needs fails from about 50
       bytes of skew.
     - The receive latency is counted from the cycle in which the word and
       every word before it have all their lane words.
     - The scoreboard of ``tb_otl`` measures this latency on every word of
       every receive test and requires under 40 cycles, and
       ``tb_otl_deskew`` requires at most 24 cycles from its inputs.
       ``otl/rx_skew_sweep`` takes each logical lane in turn in 20 steps.
       In 15 of them that lane lags the least delayed lane, or leads every
       other lane, by 126 to 128 lane bytes. Every fourth step gives the
       other lanes random delays of at most 128 lane bytes instead.
       ``otl/rx_lane_hold`` holds the
       physical lane of a lagging lane for 30 cycles, and
       ``otl/alarm_high_skew`` puts one lane 40 and then 72 lane words
       behind. At the reorder input, unit tests ``otl_deskew/lagging_lane``
       and ``otl_deskew/lagging_lane_far`` put one lane 40 or 64 lane words
       behind, and ``otl_deskew/lane_hold`` holds a lagging lane's physical
       lane for 30 cycles. ``otl_rx_lane/latency_hold`` holds a physical lane
       with two positions at bit offset 0, and every word must leave 3
       cycles after its last lane word. Words that leave while a test
       expects corruption are given no latency (see :doc:`test_plan`).
   * - L4
     - medium
     - The plan withdrew a lane number after five bad LLMs but had no OOR or
       LOR, no OOLLM, no OOMFAS, no lane error counts and no high-skew alarm,
       although "OTN Overhead Bytes" lists them all under OTLk.n errors and
       alarms. A far end with LLM insertion off showed only LOL.
     - The FAS, LLM and MFAS errors of every position are counted and
       latched on ``one_second``. OOF, LOF, OOR, LOR, OOLLM and OOMFAS per
       position, and OOL, LOL and high skew for the block, have status,
       sticky and mask bits.
     - The alarm tests compare every alarm edge and error pulse with the
       alarm model and read the status, sticky bits and latched counters
       back: ``otl/alarm_fas``, ``otl/alarm_llm`` and ``otl/alarm_mfas`` (a
       run of errors too short for the alarm, then one that declares and
       clears it), ``otl/alarm_llm_off``, ``otl/alarm_duplicate``,
       ``otl/alarm_stuck``, ``otl/alarm_slip_delete``,
       ``otl/alarm_slip_insert``, ``otl/alarm_stop``,
       ``otl/alarm_lol_default``, ``otl/alarm_high_skew_small``,
       ``otl/alarm_high_skew``, ``otl/alarm_regs`` and ``otl/alarm_irq``.
       High skew is checked at thresholds of 6 to 82 lane words and at its
       reset value of 63. ``otl/alarm_latch_stop`` places latches from 2
       cycles before to 2 cycles after the error pulses of a stopped lane,
       and ``otl/mut_counter_carry`` from 1 cycle before to 2 cycles after.
       Each of their latches must equal the model's, and the model's latch
       must be exact. ``otl_narrow/alarm_counter_saturation`` gives error
       counts one below, at and one above all ones (255) in one interval,
       and the counts of the next interval must start from zero.
   * - L5
     - rejected
     - While not aligned, ``otu_rx`` carries no words, so the framer behind
       was expected to stay in frame, with no LOF and no consequent actions.
     - None needed. The framer counts every 467 cycles without a word as a
       frame with a wrong FAS, so it enters OOF after five periods and dLOF
       after its integration. The plan now says so.
     - ``system/system_lane_cut``: framer OOF and OOM 5 periods after its
       last ``line_rx`` word, dLOF and dLOM 4 + 12 periods after it, and the
       block's LOL at the 12th period tick after OOL. The integrations are 12
       frames and periods, not 3 ms.
   * - L6
     - rejected
     - ``otu_tx`` ``sof`` was expected to have no source, because the framer
       ports listed in the architecture show no ``sof`` on ``line_tx``.
     - None needed. ``line_tx`` carries ``sof``, and the FEC encoder model
       delays it with its word. The plan now names the source, and a ``sof``
       that is not 408 words after the previous one sets a sticky error and
       restarts the block-row count.
     - The system tests, which compare ``lane_tx`` with the striping of the
       ``otu_tx`` words and their ``sof`` from the FEC model.
       ``otl/tx_sof_early`` and ``otl/tx_sof_late`` send one ``sof`` 5 words
       early or 3 words late and expect ``TX_SOF_ERROR`` alone with one event
       pulse. Every ``lane_tx`` word of these tests is compared with the
       model, and after the row that the early or late ``sof`` cuts short
       the model must give exactly the 8 slots of the next block row
       all-zero words.

The review also raised three points that :doc:`specification` now states.

* The usable skew includes the difference between the physical lanes' gap
  patterns, because a gearbox that holds one lane's words longer adds to that
  lane's skew. The specification gives 128 lane bytes with a gap difference
  of up to 32 lane bytes. ``otl/rx_skew_sweep`` applies that skew in 15 of
  its 20 steps, with gap bursts that keep the physical lanes within the gap
  difference.
* The transmit drain is fixed relative to the slot only as the response
  latency plus a constant, which the specification gives as 3 cycles.
  ``otl/tx_latency_sweep`` finds the same constant at five latencies, and
  the system tests check ``TX_LATENCY`` (``TX_CTRL.LATENCY``) + 3 on every
  word.
* It was not settled whether a far end's FEC covers OA2 or the LLM in the
  sixth FAS byte, so restoring OA2 is a configuration bit (``RESTORE`` of
  ``LLM_CTRL``). ``otl/rx_llm_restore_on``, ``otl/rx_llm_restore_off``,
  ``otl_deskew/restore_off`` and ``otl/tx_loopback_no_restore`` test both
  settings.

Review of the OTL4.4 fixes
--------------------------

The four rule changes (the lane number checked against the flywheel, high
skew decided once per period, the guarded frame period and the transmit
latency taken at the frame start) were reviewed in the same way before
release, with the requirements and the rule text. F7 is a fault of the
register unit's error counters that a test found after that review. Its
bound was worked out again from the lane rules alone, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - id
     - severity
     - failing case
     - fix or reason for none
     - test
   * - F1
     - high
     - The framer and the OTL block take a new latency at different slots
       when the framer alone takes by its first case before the word-0 slot
       (a client latency of 0, or a slot that comes more than the old client
       latency but at most the old ``TX_LATENCY`` after the slot before it),
       or when the two writes straddle a word-0 slot. Even an increase then
       garbles a frame or slips the far end's lanes.
     - None in the OTL block alone. A common take strobe needs a port on the
       framer, and the framer's ports are kept as they are. The conditions
       for a common take are stated in :doc:`interface`.
     - ``system/system_latency_change`` and
       ``system/system_latency_lossless`` start both register writes in the
       same cycle, with client latencies of 4, 7, 10 and 13. In traffic the
       writes start once the framer's slots have passed a random word from
       20 to 300 of the frame's 408, and otherwise the slots are stopped
       for more than the old ``TX_LATENCY``. The mismatched cases are not
       tested.
   * - F2
     - medium
     - A lower ``TX_LATENCY`` in traffic drops up to as many slots as the
       old minus the new latency, with their lane words. Every far-end lane
       slips, and the far end is out of alignment for about seven lane
       frames (about 65,000 cycles), against about 3,300 cycles for the
       framer alone. A lossless stepped decrease, one step per idle slot
       cycle, would need the framer to step the same way.
     - None. The loss is documented, with the lossless procedure of
       stopping the slots.
     - ``otl/tx_latency_down``, ``otl/tx_latency_down_gaps``,
       ``otl/tx_latency_down_stray`` and ``otl/tx_latency_down_stopped``.
       ``system/system_latency_change`` predicts and checks the far end's
       slip and recovery.
   * - F3
     - medium
     - High skew decided on the skews of the tick's cycle alone still
       chatters. The write rotation swings a lane's skew reading by one
       chunk, and successive ticks sample every phase of it, because 467 mod
       4 is 3.
     - The decision uses the skews of every cycle of the period.
     - ``otl_deskew/high_skew_swing``,
       ``otl_deskew/high_skew_swing_jitter``, ``otl/alarm_skew_ticks`` and
       ``otl/alarm_skew_ticks_low``.
   * - F4
     - low
     - A skew excursion above the threshold shorter than a period was
       missed. A step beyond the capacity overflows within about 70 cycles.
     - As F3.
     - ``otl_deskew/high_skew_excursion``. That a step beyond the capacity
       overflows within about 70 cycles is reasoned, not tested.
       ``otl/rx_skew_step_beyond`` and ``otl_deskew/overflow_stop`` only
       require exactly one alignment loss after such a step.
   * - F5
     - low
     - A two-bit error in the accepting lane frame's LLM that keeps the lane
       number (43 read as 63) was accepted and loaded the flywheel 20 off.
       The lane's words then carried tags 1,020 blocks off for about six
       lane frames.
     - Acceptance needs an LLM in sequence with the previous one.
     - ``otl_rx_lane/llm_confirm_error``, and the assertion
       ``a_accept_in_sequence`` of ``bdo_otl_rx_lane`` that every acceptance
       has an LLM in sequence.
   * - F6
     - low
     - ``PERIOD`` written byte by byte, high byte first, from 256 to 255.
       The first write is refused and the second makes 511.
     - None in the RTL. :doc:`interface` says to write both bytes in one
       access.
     - ``otl/alarm_frame_ctrl``, which makes such writes with full and
       partial byte strobes (among them the high byte of 256 written as 0),
       and the random writes of ``otl/alarm_regs``. The assertions
       ``a_zero_period_refused`` and ``a_frame_write_nonzero`` of
       ``bdo_otl_regs`` also check in every simulation of the block that
       a write that would leave ``PERIOD`` at 0 is refused with PSLVERR and
       leaves ``FRAME_CTRL`` unchanged.
   * - F7
     - high
     - Two error pulses of one kind on one position within the counter
       scanner's service time (a pass over 60 waiting rows, or a latch and
       its clear walk, at most 184 cycles). A stopped period ends in IF and
       the first counted lane frame after the lane resumes is errored a few
       cycles later. The register unit held one pending bit per counter, so
       the second pulse was lost and the latched count was one short.
     - Each counter keeps a 4-bit count of waiting pulses, which the scanner
       adds in one read-modify-write and the latch moves to the carry. The
       largest burst that the lane rules allow within the service time is
       10 pulses (four stopped periods before a good FAS, five after it until
       OOF, and the LLM and MFAS of that lane frame, still read after OOF),
       worked out by reasoning from the lane rules. The assertion ``a_pending_no_overflow`` of ``bdo_otl_regs``
       checks in every simulation that no pulse meets a full count.
     - ``otl/alarm_counter_burst_resume`` (an errored lane frame decided 203
       down to 3 cycles after a stopped period), ``otl/alarm_counter_burst_period``
       and ``otl/alarm_counter_burst_all`` (stopped periods 100 cycles apart
       at a ``PERIOD`` of 5, on one lane and on all four),
       ``otl/alarm_counter_latch`` and ``otl/alarm_counter_latch_walk`` (the
       latch between, before and after such a pair, and held by the walk),
       and ``otl_narrow/alarm_counter_latch_saturation`` (the pair meeting
       saturation). Each failed on the one-bit RTL and compares every latched
       counter with the model. ``otl/alarm_counter_burst_max`` gives one
       counter the 10 pulses of the case above within 163 cycles at a
       ``PERIOD`` of 1, on each position of one physical lane and on all
       four lanes at once.

The review also found points that the rule text left unstated. The take
point in :doc:`interface` now states that a slot whose word is due in the
current cycle still awaits it, that a second write before a take replaces
the first, that ``TX_SOF_ERROR`` is not set at a take that drops no slot,
what a stray answer in a dropped slot's cycle is, what the gearbox sees on
``lane_tx``, and that the FEC encoder's delay is assumed constant.
:doc:`specification` states what a tick does when the block leaves alignment
in the same cycle (LOL and skew), and that the count of lane frames that
differ from the flywheel starts at zero at acceptance (lane alarms).

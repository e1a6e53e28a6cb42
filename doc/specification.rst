==========================
Beidaihe-OTN specification
==========================

Beidaihe-OTN holds two blocks for one client port of a 100G muxponder, on one
core clock. The OTU4 framer and ODU4 overhead processor (``bdo_top``)
terminates one OTU4 and processes the ODU4 overhead in both directions. The
OTL4.4 multilane block (``bdo_otl_top``) carries that OTU4 over four physical
lanes between the SerDes gearbox and the RS FEC. This document states every
rule that the RTL and the reference models of both blocks follow. What is seen
at the ports and in the registers is given in :doc:`interface`.

The reference document "OTN Overhead Bytes" is the specification wherever it
speaks. G.709 supplies the frame geometry, the lane format, the scrambler and
the BIP scope, and G.798 fills in what the two leave open. Where a rule below
settles a point that none of them states, it says so.

*************************
OTU4 framer (``bdo_top``)
*************************

The overhead byte map, the TTI layout, the BEI/BIAE table, the STAT codes, the
FTFL layout, the payload types and the declare and clear criteria of the
framer come from "OTN Overhead Bytes": the byte map and the TTI layout from
its "Basic OTN Frame Structure" section, the payload types from "Payload
Types", and the BEI/BIAE table, the STAT codes, the FTFL layout (ODU-FTFL) and
the defect criteria from "Errors and Alarms".

Words and frames
----------------

An OTU4 frame has 4 rows of 4,080 bytes. The line and client sides move
320-bit words of 40 bytes, so a frame is 408 words and a row is 102 words.

* Byte lane 0 is the first byte on the line and sits in bits [319:312].
* After alignment, frame word ``f`` (0 to 407) belongs to row ``f / 102``, and
  its word in row is ``w = f mod 102``. Lane ``b`` of that word holds column
  ``40 w + b + 1``.
* Word 0 of each row carries overhead columns 1 to 16 in lanes 0 to 15.
* The OPU area is columns 15 to 3824: lanes 14 to 39 of word 0, all of words 1
  to 94, and lanes 0 to 23 of word 95. Every BIP-8 covers exactly this area.
* The FEC area is lanes 24 to 39 of word 95 and all of words 96 to 101.
* Rows and columns below are 1-based, as in G.709. Bit 1 of a byte is its most
  significant bit.

The overhead columns used by the block are these.

======  =======  ==========================================================
row     columns  content
======  =======  ==========================================================
1       1-6      FAS: OA1 (0xF6) three times, OA2 (0x28) three times
1       7        MFAS
1       8-10     SM: TTI, BIP-8, BEI/BIAE (bits 1-4), BDI (5), IAE (6)
1       11-12    GCC0
1       13-14    reserved, sent as zero
2       5-7      TCM6: TTI, BIP-8, BEI/BIAE-BDI-STAT
2       8-10     TCM5
2       11-13    TCM4
2       14       FTFL
3       1-3      TCM3
3       4-6      TCM2
3       7-9      TCM1
3       10-12    PM: TTI, BIP-8, BEI-BDI-STAT
4       1-2      GCC1
4       3-4      GCC2
4       5-8      APS/PCC
4       15       PSI
======  =======  ==========================================================

The third byte of PM and of each TCM carries BEI (bits 1-4), BDI (bit 5) and
STAT (bits 6-8). The SM third byte carries BEI/BIAE (bits 1-4), BDI (bit 5),
IAE (bit 6) and two reserved bits.

We use one trail index throughout: 0 is SM, 1 is PM, and 2 to 7 are TCM1 to
TCM6. A build with ``n`` TCM levels has TCM1 to TCMn.

Scrambler
---------

The scrambler is the frame synchronous scrambler of ITU-T G.709, clause 11.2
(Scrambling), with generating polynomial 1 + x + x^3 + x^12 + x^16 and a
sequence length of 65,535 bits. The transmitter adds the keystream modulo 2 to
every bit of the frame except the six FAS bytes, and the receiver adds the same
keystream to the same bits.

* The register has 16 stages in the Fibonacci form. Stage 1 takes the modulo-2
  sum of the outputs of stages 1, 3, 12 and 16, every other stage takes the
  output of the stage before it, and the keystream is the output of stage 16
  (the clause's "x^16 position"). A term x^k of the polynomial names the output
  of stage k.
* Every stage is set to one ("FFFF") while the most significant bit of the MFAS
  byte (row 1, column 7) passes. That bit is added to the stage-16 output of the
  all-ones register, so the first 16 keystream bits are ones, and the register
  first shifts at the end of that bit.
* Bits are taken in transmission order, MSB (bit 1) first within a byte and
  byte lane 0 first within a word. The register runs on through the whole frame
  and is set again at the next MFAS.
* Key byte ``k`` (0 at MFAS) therefore covers frame byte ``k + 6`` (0-based,
  in transmission order), which is
  lane ``(k + 6) mod 40`` of frame word ``(k + 6) / 40``. Lanes 0 to 5 of word 0
  get no keystream. The keystream starts FF FF 4E 91 05 D2 13 1F.

The clause fixes the polynomial, the seed, the bit at which the seed applies and
the output stage in its text, but it does not say in words where the feedback
taps sit. Its figure (Figure 11-3 of the 12/2012 edition, Frame synchronous
scrambler) draws 16 flip-flops on the OTUk clock with their set inputs on the
"OTUk MSB of MFAS byte" line. The copy we read had lost the gate symbols, so we
settled the form from the text and from the ITU convention it shares with the
SONET/SDH scrambler of ITU-T G.707 (1 + x^6 + x^7). That scrambler is specified
in the same words (reset to 1111111, output from the x^7 position), and its
published sequence begins 1111111 0000001, the seed followed by the Fibonacci
recurrence. A Galois register with the same taps, seed and output stage would
not begin with 16 ones.

No published G.709 keystream was found, so the unit test of the scrambler
checks the RTL against a bit-serial generator written from these rules (see
:doc:`test_plan`).

FEC neighbours
--------------

The RS FEC lives outside the block. G.709 computes the parity over unscrambled
data, so we fix the order on both sides.

* Transmit: ``line_tx`` carries the scrambled frame with ``sof`` on word 0, and
  the FEC area zeroed or passed through from the client. The encoder finds the
  frame with ``sof``, descrambles the row, computes the parity, inserts it and
  scrambles the FEC area again.
* Receive: ``line_rx`` carries a scrambled frame in which the decoder has
  already corrected what it could, having descrambled, decoded and scrambled
  again. It reports its work on ``fec_sideband``. The receiver ignores the FEC
  area.

Frame alignment
---------------

The line receiver looks at an 80-byte window made of the previous and the
current valid words. A frame start may lie at window positions 1 to 40, so
every aligned word is complete when the line word that finishes it arrives.

* In the out-of-frame state (OOF), every valid word is searched at all 40
  positions for the 4-byte subset OA1 OA1 OA2 OA2 (FAS bytes 2 to 5), which is
  the G.798 search pattern that we choose. The lowest matching position becomes
  the candidate and restarts the frame word counter there. The first valid
  word after reset has no previous word and is not searched.
* In-frame (IF) is declared when OA1 OA2 OA2 (FAS bytes 3 to 5) is found again
  at the candidate position 408 words later. Otherwise the search resumes with
  the next valid word. No new candidate is taken while one waits for its
  confirmation.
* In IF, only the presumed position is checked, with OA1 OA2 OA2. OOF is
  entered after 5 consecutive frames with that pattern wrong. The word whose
  check enters OOF is not searched. The search starts with the next valid
  word.
* The frame word counter keeps running through OOF, so frame timing is kept
  until a new candidate is confirmed or replaces it. After reset the counter
  starts at word 0 with the first valid word, so frame boundaries count before
  any candidate, and a line that never shows a FAS still runs into dLOF and
  dLOM.
* A frame whose start was set by a candidate in OOF is a candidate frame. Its
  overhead is not served (see the service slots), because the candidate may
  turn out wrong.

While the line is stopped, the receiver counts time instead of frames. Every
467 consecutive cycles without a valid word count as one frame in which the FAS
and the MFAS are both wrong. Such a period counts for the alignment states and
the integrations only, and a candidate that waits for confirmation is rejected
by it. It advances neither the frame word counter nor the flywheel MFAS, so
data that merely paused keeps its frame and multiframe position. A stopped
line therefore enters OOF after five such periods and runs into dLOF and dLOM
as a line that carries noise would. G.798 does not cover a stopped gearbox,
and this rule is ours.

Loss of frame
~~~~~~~~~~~~~

dLOF uses the integrating timer of G.798, counted in frames. The count
``lof_frames`` is a register field that resets to 2,570 frames (the first whole
number of OTU4 frames at or past 3 ms).

* A counter of OOF frames advances at every frame boundary spent in OOF. A
  stopped-line period is a frame boundary here too.
* A counter of IF frames advances at every frame boundary spent in IF, and is
  cleared by any OOF frame. Both counters stop at 4,095.
* The frame boundary at which OOF is entered or IF declared counts in the new
  state.
* dLOF is declared in the frame in which the OOF counter is at least
  ``lof_frames``.
* When the IF counter is at least ``lof_frames``, the OOF counter is cleared
  and dLOF, if declared, is cleared in that frame. Short IF periods therefore
  do not restart the integration.

Multiframe alignment
--------------------

The multiframe process runs on the descrambled MFAS byte of every frame against
a flywheel MFAS counter that advances once per frame.

* In-multiframe (IM): out-of-multiframe (OOM) is entered when the received MFAS
  differs from the counter in 5 consecutive frames. A received MFAS never
  corrects the counter while IM holds.
* OOM: when two consecutive frames carry MFAS values ``m`` and ``m + 1``
  (mod 256), the counter is set to follow them and IM is entered.
* MFAS is checked only in frames that are IF from their word 0. A candidate
  frame, an OOF frame and a stopped-line period count as an MFAS mismatch.
* dLOM uses the same integrating timer as dLOF, on OOM and IM, with its own
  count ``lom_frames`` that resets to 2,570. The frame boundary at which OOM
  is entered or IM declared counts in the new state.

Overhead extraction and service slots
-------------------------------------

The overhead columns 1 to 16 of a row are captured into one row buffer when
word 0 of the row passes. The capture starts that row's service group, a fixed
sequence of slots. A slot takes what it needs from the row buffer in its first
cycle (the GCC slots in their first two), and every slot of a group must start
before the next row's word 0 can overwrite the buffer, which is at least 102
cycles after the capture.

================================  ======  =========================================
slot                              cycles  package constant
================================  ======  =========================================
trail slot with overhead          12      ``TRAIL_SLOT_CYCLES``
trail slot without overhead       8       ``PASS_SLOT_CYCLES`` (pass or tail)
channel slot                      4       ``SLOT_CYCLES``
================================  ======  =========================================

A slot's ``start`` flag is set in its first cycle, and its other fields are
stable until it ends. Slots never overlap, and the next one can start in the
cycle after the last cycle of the previous one.

=====  ==========================================================
row    slots in order
=====  ==========================================================
1      SM, GCC0
2      TCM6, TCM5, TCM4, FTFL
3      TCM3, TCM2, TCM1, PM
4      PSI, APS/PCC, GCC1 and GCC2
=====  ==========================================================

Slots of levels and channels that the build lacks are left out. Each slot
carries the frame's flywheel MFAS, the BIP-8 computed over frame N-2 and three
flags. A pass or tail slot carries the MFAS and BIP-8 of the last group, and
no rule uses them there.

* ``overhead``: the row buffer holds this frame's bytes. It is set in every
  group slot and clear in every pass or tail slot.
* ``accept``: the receiver was IF and IM when the row's word 0 passed. TTI,
  PSI, FTFL and APS/PCC bytes are captured only then. For row 1, IM is the
  state after that frame's MFAS check.
* ``latch``: the slot latches the one-second counters, because it starts
  while a latch is open (see one-second latching).

A group starts only for a frame that is not a candidate frame. Groups are not
started while the receiver is OOF, because the row buffer would hold noise, but
BIP and counters still see an ``overhead`` clear pass when needed (below).

Slot order
~~~~~~~~~~

For the sequencer a frame runs from one row-1 group to the next. Each trail
starts at most once with overhead in a frame. Passes and tails (see one-second
latching) run trail slots without overhead for a latch only. They neither
start a frame nor use up the slot of a trail whose row is still to come. At
each slot boundary the sequencer starts, in this order of priority:

1. the next slot of the running group;
2. a captured group that is waiting;
3. the next slot that a pass or tail still owes, lowest slot id first (SM,
   TCM6, TCM5, TCM4, TCM3, TCM2, TCM1, PM);
4. a new pass.

A captured group therefore goes ahead of every pass or tail slot that has not
started. The following rules complete the order.

* A row-2, row-3 or row-4 group runs every trail of its row with overhead,
  also a trail that a pass or tail has already run in this frame. It takes
  over the trails of its row that a pass or tail still owes, so the pass or
  tail does not run them.
* A row-1 group starts a new frame. While a latch is open it waits until the
  latching frame, pass or tail has run its last slot.
* PM closes a latch, so while a latch is open PM starts only after every
  other trail has latched. When a row-3 group goes ahead of a pass or tail,
  its PM slot waits for the row-2 trails that the pass or tail still owes.

A line that stops in mid-frame and resumes while the receiver stays IF
therefore costs no trail its frame. Every trail whose row is captured gets its
slot with overhead in that frame, whatever ran during the stop.

Service bound
~~~~~~~~~~~~~

Each trail is served once per frame, and its slot starts at most N cycles after
the capture of its row's word 0. N is 69 cycles in the default build and in the
SM/PM with TCM1-6 build, and 16 cycles in the SM/PM-only build. The bound is
counted from the capture cycle to the slot's ``start`` cycle, and it includes
these worst cases.

* A row-2, row-3 or row-4 group finds a pass or tail slot launched in the
  capture cycle, so its first slot starts 1 + 8 = 9 cycles after the capture.
* A row-1 group finds a latching pass of every trail launched one cycle
  before the capture, so SM starts 8 x 8 = 64 cycles after it (16 in the
  SM/PM-only build).
* PM starts after TCM3, TCM2 and TCM1 and, in a pass or tail, after the
  three row-2 trails that it still owes, 9 + 36 + 24 = 69 cycles after the
  capture.

The table gives the worst start of every slot with overhead, in cycles after
its row's capture. The largest, 76 cycles for GCC0, leaves the second GCC0 byte
read 25 cycles before the next row's word 0 can arrive. The RTL computes the
same figures from the build's slot tables and fails elaboration when one
reaches 102.

=====  ================  =============  ==================  ==========
row    slot              default build  SM/PM with TCM1-6   SM/PM only
=====  ================  =============  ==================  ==========
1      SM                64             64                  16
1      GCC0              76
2      TCM6, TCM5, TCM4  9, 21, 33      9, 21, 33
2      FTFL              45
3      TCM3, TCM2, TCM1  9, 21, 33      9, 21, 33
3      PM                69             69                  9
4      PSI, APS, GCC1/2  9, 13, 17      9                   9
=====  ================  =============  ==================  ==========

BIP-8
~~~~~

One XOR tree folds the OPU lanes of each aligned, descrambled word into the
running BIP-8 of the frame. The BIP-8 byte received in frame N is compared with
the BIP-8 computed over frame N-2, so the last two completed frame values are
kept.

One-second latching
~~~~~~~~~~~~~~~~~~~

The ``one_second`` strobe sets a pending flag. The flag is sampled when word 0
of row 1 is captured. If it is set, that frame is a latching frame: the FEC
counters latch at the capture, the flag clears, and a latch opens with the
frame's SM slot. A strobe arriving while a latch is open stays pending for the
next latch. A strobe in the capture cycle itself counts for the next row-1
capture or pass. Every trail slot that starts while a latch is open latches,
and the latch closes when PM, the last trail to latch, has written its counts.

* If a latching frame is abandoned before all its trails latched (the
  receiver restarted on a candidate or entered OOF, the next frame started, or
  the 1,024-cycle timer below ran out), the trails it still owes run without
  overhead as a tail, so that every trail latches. Only captured groups go
  ahead of them. A frame whose row-1 group waited for an open latch is also
  abandoned when the receiver restarted or entered OOF during the wait.
* If no word 0 of row 1 is captured for 1,024 cycles (the line has stopped or
  is out of frame) and the flag is set, the sequencer runs a pass. The pass
  takes the flag, latches the FEC counters at its start, opens a latch and
  runs every trail without overhead. The timer restarts when it runs out, so
  while none is captured it runs out every 1,024 cycles, and a strobe that
  arrives during a stop is latched at the next run-out. With the flag clear
  no pass runs. When the timer runs out while a latch is open, no pass is
  started and the open latch is abandoned instead (above). A pass waits for a
  running group, and a row-1 capture cancels a pass that has not started.
* Neither a pass nor a tail starts a frame. When the line resumes in the
  same frame, each row that is captured is served with overhead ahead of the
  pass or tail (see the slot order above). Its trails that the pass or tail
  has not started latch in their slots with overhead. Its trails that the
  pass or tail has already run are served with overhead too, and latch a
  second time if PM has not yet closed the latch (see counters).
* ``counters_latched`` is raised once PM, the last trail slot of a latching
  frame, tail or pass, has written its counts.

When a pass opens a latch in mid-frame, the frame's counts are split at the
pass. The trails served with overhead before the pass started count the frame
in the interval that the latch closes, and the others count it in the next
interval. A latching frame counts wholly in the next interval, also when a
tail ran in it.

Without a pending strobe a stopped line gives no trail a slot, so a mode
change written during the stop reaches the trail at its next slot after the
line resumes, or at the next latch.

FEC counters
~~~~~~~~~~~~

The FEC sideband reports events with a corrected-error count and an
uncorrectable flag. Two 32-bit accumulators, which saturate at their full
value, sum the corrected counts and count the events with the uncorrectable
flag. When word 0 of row 1 of a latching frame is captured, or a latching pass
starts, their values are copied to the latched registers and they restart from
the events of that cycle.

Trail monitoring
----------------

One pipeline serves the SM, PM and TCM trails, one slot each per frame. A trail
changes its state only in its own slot. Each level has a mode.

* Off: every slot of the trail writes the reset state, clear defects and zero
  counts, and no TTI byte is read or captured.
* Monitor: defects are detected and counts are kept, but the trail drives no
  consequent action and no backward information.
* Terminate: as monitor, and the trail also drives the consequent actions and
  the backward information.

A mode change reaches the trail's state, defects and counters in the level's
next slot. The consequent actions, the backward information and the transmit
insertion follow the mode register at once. Every rule below applies only in
slots with ``overhead`` set, except where it says otherwise. What a slot
without overhead does is given with the slot schedule below.

"Consecutive frames" in the persistence rules below means consecutive slots
with overhead of the trail. Frames that give the trail no such slot (OOF and
candidate frames), and the slots of passes and tails, neither break nor extend
a run.

BIP-8 and BEI
~~~~~~~~~~~~~

* The near-end count of a frame is the number of bits that differ between the
  received BIP-8 byte and the BIP-8 computed over frame N-2 (0 to 8).
* The far-end count is the BEI value when it is 0 to 8, and 0 for 9 to 15.
* For SM and TCM, BEI/BIAE = 1011 is a BIAE indication and counts 0. PM has no
  BIAE, so PM treats 1011 as 0 errors like the other values above 8.
* dBIAE (SM and TCM) is declared after 3 consecutive frames with 1011 and
  cleared after 3 consecutive frames without it.

Persistent bits
~~~~~~~~~~~~~~~

* dBDI is declared after 5 consecutive frames with BDI = 1 and cleared after 5
  consecutive frames with BDI = 0.
* SM dIAE is declared after 5 consecutive frames with IAE = 1 and cleared after
  5 consecutive frames with IAE = 0.

STAT
~~~~

STAT (PM and TCM) goes through acceptance first. A received value that differs
from the accepted STAT becomes the candidate. The candidate is accepted when it
has been received in ``stat_persist`` consecutive frames, a register field that
resets to 3, the count of the reference document's STAT defects. The defects
are then functions of the accepted value alone.

============  ================  =======================================
defect        levels            declared while the accepted STAT is
============  ================  =======================================
dLCK          PM, TCM           101
dOCI          PM, TCM           110
dAIS          PM, TCM           111
dLTC          TCM               000
dIAE          TCM               010
============  ================  =======================================

The reference document clears a PM defect on "normal STAT = 001" and a TCM
defect on "STAT other than the code", with no count. We clear each defect when
a different STAT value has been accepted, so the clear takes the same
persistence as the declare. A frame that carries the accepted value clears
the candidate count, and a frame with another value starts a new candidate at
a count of 1. STAT alternating between 101 and 111 every frame therefore
changes nothing: from a normal state no defect is declared, and after dLCK it
stays declared. The accepted STAT resets to 001. SM has no STAT field.

TTI
~~~

Each trail receives one TTI byte per frame, at index ``MFAS mod 64``. Bytes 0
to 15 are the SAPI, 16 to 31 the DAPI and 32 to 63 the operator-specific field.
The expected TTI and two received banks of each trail are kept in the shared
RAM, and a pointer bit says which bank is accepted.

* A slot with overhead of a trail that is not off handles the byte at its
  index once the byte RAM clear has finished. It reads the expected, accepted
  and received bytes at the index.
* The new byte is captured, that is written into the received (not accepted)
  bank, only when the slot's ``accept`` flag is set.
* Four flags are kept over the multiframe:

  - changed: the byte differs from the previous multiframe's byte. That byte
    is in the received bank, except in the first multiframe after a swap, when
    it is in the accepted bank (a just-swapped bit);
  - differs: the byte differs from the accepted byte;
  - received mismatch: the byte differs from the expected byte in a compared
    field;
  - accepted mismatch: the accepted byte differs from the expected byte in a
    compared field.

* The TIM mask of a level selects which of SAPI, DAPI and the operator field
  are compared.
* A multiframe is complete when its 64 indexes were handled in consecutive
  slots of the trail and every byte was captured. A byte handled without
  capture makes it incomplete. A skipped index (no slot handled it, for
  example in an OOF frame or during the byte RAM clear) makes it incomplete
  too, and at the first slot after the skip the stability count restarts at 0
  and the just-swapped bit is cleared.
* At the end of each multiframe (the slot of index 63), a complete unchanged
  multiframe advances the stability count (it stops at 15), a complete changed
  one restarts it at 1, and an incomplete one sets it to 0.
* When the stability count is at least ``tti_persist`` (a register field that
  resets to 3, counted in multiframes) and differs is set, the banks swap by
  flipping the pointer bit, the just-swapped bit is set, and dTIM takes the
  received mismatch of that multiframe.
* At every other multiframe end, dTIM takes the accepted mismatch, unless an
  index of that multiframe was skipped, in which case dTIM keeps its value.
  dTIM therefore always describes the accepted TTI, and follows a software
  change of the expected TTI or the mask by the end of the first whole
  multiframe after it.
* A multiframe whose index-63 slot does not run has no end. Its flags are
  dropped at the next index 0.

A single errored byte, a one-multiframe flap, or the bytes received during the
five frames before OOF after a slip never reach dTIM.

Counters
~~~~~~~~

Near-end and far-end counts of every trail accumulate in a counter RAM of
25-bit words that saturate at 2^25 - 1. Each trail has two banks. A trail slot
that latches writes the frame's counts into the idle bank instead of adding,
and the bank roles swap once every trail has latched, at PM's write. The
latched bank is what software reads. A trail that latched without overhead in
a pass or tail and is then served with overhead before PM's write latches a
second time. Its frame counts then replace the zeros of its first write, which
gives the same bank contents as adding them after the swap. A read is held from the start of the
first latching trail slot until PM has written its far-end count and the banks
have swapped, so a read never returns a half-latched set.

State storage
~~~~~~~~~~~~~

A trail's raw defects (dTIM, dBDI, dBIAE, SM dIAE and the accepted STAT) sit in
flops, because the consequent actions and the status registers read them in
every cycle. SM keeps its IAE bit in place of a STAT, so a level has at most
six of these flops, and one more for its interrupt summary. Everything else
that a trail keeps from frame to frame sits in the counter RAM, one 64x25
macro in every build, next to the counters.

=============  ===============================================================
row            content
=============  ===============================================================
0 to 31        counters, row {bank, trail, far-end}
32 + 2t        state row 0 of trail t: BIAE and BDI persistence counts, bank
               pointer, just-swapped, stability count, the four multiframe
               flags, missing, gap and the last TTI index
33 + 2t        state row 1 of trail t: STAT candidate and its count (SM counts
               its IAE persistence here)
48 + 2t        configuration row of trail t: sticky [7:0], interrupt mask
               [15:8], TIM mask [18:16] and a copy of the raw defects [24:19]
=============  ===============================================================

Rows 49 + 2t are not used. Each state and configuration row is stored as the
exclusive OR of its value with its reset value, so a row of zeros holds the
reset entry. The copy of the raw defects lets a slot find the old defects in
the row it reads anyway, with no multiplexer over the flops of eight levels.
The flops of a level sit behind one clock gate and load the copy and the
summary from every write of the level's configuration row.
Only the slots of a trail write its state rows. Its configuration row is also
written by committed register writes (below), which rewrite the copy unchanged.

Slot schedule
~~~~~~~~~~~~~

The counter RAM has one port, and read data comes back in the next cycle. A
slot takes the trail's bytes from the row buffer, the mode, the persistence
counts and the near-end and far-end counts in its first cycle, so the next row
may overwrite the buffer while the slot runs. Read data is registered before
the next-state logic and the saturating add use it.

=====  ==========================  =====================  ========================
cycle  counter RAM, with overhead  byte RAM               counter RAM, no overhead
=====  ==========================  =====================  ========================
0      read state row 0                                   read configuration row
1      read state row 1            read expected byte     write near-end count
2      read configuration row      read accepted byte     write far-end count
3      read near-end count         read received byte     write state row 0
4      read far-end count          write received byte    write state row 1
5      write near-end count                               write configuration row
6      write far-end count                                free
7      write state row 0                                  free
8      write state row 1
9      write configuration row
10     free
11     free
=====  ==========================  =====================  ========================

* A slot with overhead makes all ten accesses. Its byte RAM accesses need the
  bank pointer, so they wait for state row 0, and they are made only when the
  trail is not off and the byte RAM clear has finished.
* A slot without overhead (a pass or the tail of an abandoned latching frame)
  always latches. It writes the two counts (zero) and changes no state of a
  trail that is not off.
* A slot of an off trail writes zero counts and the reset entry, and sets the
  sticky bits of the defects that clear.
* The raw defect flops, the sticky bits and the interrupt summary change at the
  configuration write, the slot's write-back. The sticky bits that a slot sets
  are those of the raw defects that differ between the copy it read and the
  value it writes.
* A latching slot writes the frame's counts into the idle bank. The banks swap
  at PM's far-end write (cycle 6, or 2 without overhead), and counter reads
  are held off from the first latching slot until then.

The last two cycles of every trail slot, and every cycle outside a trail slot,
are free for the register block.

Slot-held registers
~~~~~~~~~~~~~~~~~~~

The sticky bits, interrupt mask and TIM mask of a trail live in its
configuration row. The register block passes each access as one request and
holds it until the trail engine reports it done. The engine serves the request
only in free cycles. In a free cycle the second cycle of a register write comes
first, then a waiting APB counter read, then a new register request.

* A read takes one free cycle and is done in the next cycle, with the data.
* A write reads the row in one free cycle and writes it in the next, merging
  the named bits, and is done in the write cycle. If a slot starts in that
  second cycle, the write is dropped and made again in the next two free
  cycles. A write therefore never lands between a slot's read of the row and
  its write-back, and no update of either is lost.
* A sticky clear committed before the slot reads the row is overridden when
  the slot sets the same bit. A clear committed after the slot's write-back
  clears it. Slots only ever set sticky bits.
* A TIM-mask write takes effect in the trail's next slot. A mask write
  changes the interrupt summary at its commit.
* The interrupt summary of the trail is recomputed at every write of the row,
  by a slot or by a commit.

A request is done at most 12 cycles after it is raised, once the counter RAM
walk below has finished. The worst case is a write whose second cycle meets the
start of the next slot.

Counter RAM walk
~~~~~~~~~~~~~~~~

The counter macro powers up with random contents. From the first cycle after
reset the engine writes zeros into all 64 rows, one per cycle, which clears
every counter and puts every state and configuration row at its reset entry.
The walk ends 64 cycles after reset, long before the first row-1 group can
start (about 412 cycles), and does not wait for the byte RAM clear. Register
requests and counter reads wait for it. The byte RAM clear gates only the TTI
byte accesses, so slots that run during it still count, filter and latch.

Backward information
~~~~~~~~~~~~~~~~~~~~

Each slot with overhead of a terminated trail reports the frame's near-end
violation count to the consequent-action unit in the second cycle of the slot.
That unit keeps one 4-bit count per level for the transmitter (see backward
information below). Slots without overhead report nothing that is kept.

Payload and fault channels
--------------------------

* PSI: the PSI byte (row 4, column 15) is written to the receive PSI region at
  index MFAS when ``accept`` is set. PT is PSI[0]. A PT value is accepted when
  it has been seen in ``pt_persist`` consecutive captures of PSI[0], one per
  multiframe (register field, reset value 3). A multiframe without a capture
  neither breaks nor extends the run. dPLM is declared while the accepted PT
  differs from the expected PT register. The accepted PT resets to the expected PT reset
  value, so dPLM is clear after reset.
* FTFL: the FTFL byte (row 2, column 14) is written to the receive FTFL region
  at index MFAS when ``accept`` is set. The forward field (byte 0) and the
  backward field (byte 128) are each accepted after ``ftfl_persist``
  consecutive identical captures, one per multiframe (reset value 3), and each
  accepted change raises an event.
* APS/PCC: the four bytes (row 4, columns 5 to 8) belong to the level that MFAS
  bits 6 to 8 (the three least significant) select: 0 is the ODU path, 1 to 6
  are TCM1 to TCM6 and 7 is ODU SNC/I. A level's value is accepted after
  ``aps_persist`` consecutive identical values of that level (reset value 3),
  and each accepted change raises an event for the level.
* GCC: GCC0 (row 1, columns 11 and 12), GCC1 (row 4, columns 1 and 2) and GCC2
  (row 4, columns 3 and 4) deliver two bytes per frame each, in column order,
  from every group slot, in IM or not. Each channel has a four-byte receive
  FIFO. A byte that finds the FIFO full is dropped and counted as an overflow.
  Each channel also has a four-byte transmit FIFO, from which the transmitter
  takes the channel's two bytes of a frame at once. Each byte that the FIFO
  cannot supply is sent as the idle byte register and counted as an underrun.
  The overflow and underrun counters are 16 bits and saturate.

A build without FTFL, APS or GCC keeps the ports and drives the outputs of the
missing feature to zero, so it never asserts ``gcc_tx_ready``. The registers
of the feature return PSLVERR, and its bits in shared registers read zero (see
:doc:`interface`).

Consequent actions
------------------

Server signal fail (SSF) is dLOF or dLOM. For each level of the build we
define its trail signal fail (TSF) from the raw defects.

* SM: TSF = SSF, or dTIM when SM's TIM action is enabled.
* PM and TCM: TSF = SSF, dAIS, dLCK, dOCI, dLTC (TCM only), or dTIM when the
  level's TIM action is enabled.

Correlated defects are the raw defects with those masked that a
server-layer failure explains. They follow the raw defects, so a level
switched off shows clear correlated defects from its next slot on, like its
raw defects.

* Every defect of every level is masked by SSF.
* dBDI, dBIAE and dIAE of a level are also masked by the level's own dAIS,
  dLCK, dOCI, dLTC and dTIM.
* dTIM of a PM or TCM level is also masked by the level's own dAIS, dLCK, dOCI
  and dLTC.

Consequent actions follow G.798.

* aAIS (ODU-AIS toward the client) is raised by dLOF and dLOM in every SM mode,
  because they are server-layer failures. SM dTIM raises it only when SM is
  terminated and its TIM action is enabled. The TSF of a terminated TCM level
  raises it too.
* A terminated TCM level has its three bytes replaced by zeros toward the
  client, except under aAIS, when they are all-ones like the rest of ODU-AIS.
* Client signal fail is aAIS, or the TSF of PM when PM is terminated, or dPLM.
* ODU-AIS is all-ones over the ODU overhead (rows 2 to 4, columns 1 to 14)
  except the FTFL byte, and over the OPU (columns 15 to 3824). The FA OH, the
  OTU OH and the FEC area pass unchanged.
* The client stage samples aAIS and the TCM removal at each client frame start,
  so they apply to whole frames. The client actions are registered once, so
  ``client_rx.signal_fail`` rises two cycles after the defect that raises it
  changes in the status registers. It is cleared only with a client frame
  start whose actions no longer raise it, so a stopped line still reports it.

Backward information
~~~~~~~~~~~~~~~~~~~~

For each terminated level the consequent unit offers the transmitter a BEI/BIAE
nibble and a BDI bit. BDI is the level's TSF. BIAE (1011) is sent for SM and
TCM while the level's raw dIAE is declared. Otherwise BEI carries the level's
unsent count, a 4-bit mailbox filled by the near-end reports of its slots.

* A nonzero report replaces the count. A zero report leaves it, so a zero
  report never replaces an unsent nonzero one, and of two nonzero reports the
  older is dropped.
* The transmitter takes the count when it inserts the level's byte, which
  empties the mailbox. Each count is therefore sent at most once, and a byte
  with no unsent count carries BEI = 0. A report that arrives in the cycle of
  a take is kept for the next byte.
* A byte sent with BIAE also takes the count, which is then lost.
* A level that is not terminated has an empty mailbox. The transmitter sources
  its byte only for SM, whose OTU overhead is always sent, with BEI = 0 and
  BDI = 0.

Receive and transmit frames are not locked to each other. A report can wait
up to one transmit frame for its take, and a nonzero report that a newer one
replaces first is never sent.

Transmitter
-----------

The transmitter is a per-cycle pipeline with a valid token. Every
``line_tx_slot`` pulse launches one word: it advances the transmit frame word
counter and MFAS, which run freely from reset starting at word 0 and MFAS 0,
and it issues ``client_tx_req`` with the word's markers in the same cycle. The
response must arrive exactly L cycles later, where L is the client latency in
use when the request was issued. ``line_tx`` is valid exactly L + D cycles
after its slot, where D is the fixed pipeline depth given in :doc:`interface`.
A new ``client_latency`` comes into use at the next transmit frame start at
the latest. The take point and what happens to the words in flight at that
point are given in :doc:`interface`.

* A missing response (none in the expected cycle) sets a sticky error. The
  client data of the word are taken as all-ones, and the word then passes the
  steps below like any other.
* A response in a cycle where none is expected sets a sticky error and is
  dropped.

Each word then passes these steps in order.

1. Maintenance signal: ODU-AIS (0xFF), ODU-LCK (0x55) or ODU-OCI (0x66) fills
   the ODU overhead (rows 2 to 4, columns 1 to 14) and the OPU. ODU-AIS leaves
   the client's FTFL byte in place.
2. ODU overhead insertion for every terminated level: the TTI byte from the
   transmit TTI region at index ``MFAS mod 64``, the BIP-8 of frame N-2, the
   BEI/BIAE and BDI from the backward information, and STAT from the level's
   transmit STAT field. While a maintenance signal is selected, PM insertion
   and PSI insertion are suppressed, and FTFL insertion too for LCK and OCI,
   so that the far end sees the maintenance signal at the path level. TCM
   insertion goes on under a maintenance signal.
3. Channel insertion, each only when its enable is set: FTFL from the transmit
   FTFL region at index MFAS, APS/PCC from the transmit APS register in frames
   whose MFAS bits 6 to 8 equal the APS level field, and GCC1 and GCC2 from
   their FIFOs. PSI is inserted from the transmit PSI region at index MFAS only
   when PM is terminated. A disabled channel passes the client's bytes, and
   its FIFO is not read.
4. The OPU is folded into the frame's BIP-8. This comes after PSI insertion
   because PSI lies inside the OPU. A frame's BIP-8 covers only the words sent
   for it on ``line_tx``. When a lower client latency drops words at the end
   of a frame (see :doc:`interface`), that frame's BIP-8 is closed over the
   words it sent, and frame N+2 carries it in every level's BIP-8 byte as
   usual.
5. OTU overhead: FAS, MFAS, the SM bytes (TTI from the SM transmit region, the
   BIP-8 of frame N-2, BEI/BIAE and BDI from the backward information when SM
   is terminated, IAE from the register), GCC0 from its FIFO and zeros in
   row 1, columns 13 and 14. The OTU overhead is always sourced, so GCC0 has
   no enable and its FIFO is read in every frame. A build without GCC sends
   GCC0 as zeros.
6. The FEC area is zeroed, or passed through when the FEC mode says so.
7. Everything except the FAS is scrambled.

Levels that are not terminated pass the client's bytes through.

The RAM bytes that a frame may need (a TTI byte for every level of the build,
PSI, and FTFL in builds with it) sit in one staging register each, whatever
the modes. Each entry is refilled for the next frame, at index MFAS + 1, only
after its own row's word 0 has passed insertion. A frame therefore never sends
a byte fetched for the following frame. The entries hold zero from reset until
their first refill, and refills wait for the byte RAM clear.

Shared RAM and arbitration
--------------------------

One shared RAM holds every TTI, PSI and FTFL byte of both directions. It is
byte-addressed and serves one byte access per cycle, and read data returns two
cycles after the grant. It is built from 128x64 register-file macros, two
512-byte regions to a macro, and a 512x8 macro for an odd last region, as
:doc:`interface` lists per build. Its map is the same in every build.

===========  ==========================================================
bytes        content
===========  ==========================================================
t*256 + 0    trail t expected TTI, 64 bytes
t*256 + 64   trail t received bank A
t*256 + 128  trail t received bank B
t*256 + 192  trail t transmit TTI
0x800        receive PSI, 256 bytes, index MFAS
0x900        transmit PSI
0xA00        receive FTFL
0xB00        transmit FTFL
===========  ==========================================================

Access is granted by fixed priority: the clear walk, then the receive slots,
then the transmit refills, then APB. After reset the clear walk writes zeros to
every macro in parallel, one word per cycle, for the depth of the deepest
macro: 128 cycles, or 512 cycles in the SM/PM with TCM1-6 build. Until it
finishes no access is granted. The trail slots handle no TTI byte (the index
counts as skipped), the receive PSI and FTFL bytes are not written, the
transmit refills wait, and APB RAM-window accesses wait.

Reset
-----

There is one clock and one asynchronous active-low reset, released through a
synchronizer, so the whole block resets together. While reset is asserted and
for the two cycles of the synchronizer, no port accepts a transfer: line and
client input words are ignored, ``gcc_rx`` and ``line_tx`` are not valid,
``gcc_tx_ready`` is low, ``client_tx_req`` is not issued and APB returns
PREADY low.

Registers return to their reset values, and every FIFO, FEC counter and
latched FEC value is cleared. The receiver starts in OOF and OOM with dLOF and
dLOM clear, and every other defect is clear. The counter RAM walk and the byte
RAM clear walk (above) then bring the trail state, the trail counters and the
shared RAM to their reset contents.

****************************************
OTL4.4 multilane block (``bdo_otl_top``)
****************************************

The OTL4.4 block (``bdo_otl_top``) sits between the four-lane SerDes gearbox
and the RS FEC in both directions. It carries one OTU4 over 20 logical lanes,
five of them bit-multiplexed onto each of four physical lanes, as ITU-T G.709
Annex C lays out. The errors and alarms of the OTLk.n panel of "OTN Overhead
Bytes" are the specification where it speaks, and G.798 fills in the rest. The
block has its own registers (see :doc:`interface`) and shares the framer's
clock, reset synchronizer and wrappers.

Lane format
-----------

* The OTU4 frame, FEC area included, is cut into 1,020 blocks of 16 bytes.
  Block ``k`` holds frame bytes ``16k`` to ``16k + 15`` in line order.
* Every frame carries a logical lane marker (LLM) in its sixth FAS byte (frame
  byte 5, 0-based, the third OA2). The LLM counts 0 to 239, one step per frame.
  In the frame whose LLM is ``v``, block ``k`` goes to logical lane
  ``(k + v) mod 20``. A lane therefore carries 51 blocks of each frame, and
  block row ``b`` of a frame (blocks ``20b`` to ``20b + 19``) is exactly eight
  320-bit words.
* A lane sees the FAS block once in 20 frames, which is its lane frame of
  16,320 bytes (8,160 lane words). ``LLM mod 20`` is the lane's logical lane
  number, and successive LLMs on one lane differ by 20 modulo 240.
* The global block index ``B = 51 v + b`` (modulo 12,240) names the same
  moment at the far end on every lane. Deskew aligns the lanes on ``B``.
  12,240 is a multiple of 16, so ``B mod 16`` runs on without a break at the
  LLM wrap.
* The MFAS byte (frame byte 6) is scrambled with the first keystream byte of
  the frame, which is always 0xFF. The lane reads it as the received byte XOR
  0xFF. The LLM and the other FAS bytes are not scrambled.
* A physical lane word is 80 bits, first bit on the wire in bit 79. Bit ``j``
  of the word, counted from bit 79, belongs to receive position ``j mod 5`` of
  that physical lane and is bit ``15 - j div 5`` of that position's 16-bit
  lane word, so logical lanes are sent MSB first. Receive position ``5p + q``
  is position ``q`` of physical lane ``p``. Which logical lane arrives at which
  position, and at which bit offset within the lane word, is found from the
  stream.
* The frame period is a count of core cycles (``frame_period``, 467 by
  default), kept by one free-running counter whose tick drives every 3 ms
  integration. The integrations count frame periods, 2,570 by default.

Lane frame alignment
--------------------

Each receive position aligns its own stream, as the framer does with the line.

* In OOF, every valid lane word is searched at all 16 bit offsets for OA1 OA1
  OA2 OA2 (FAS bytes 2 to 5). A word is searched when the second word after it
  arrives, so a match may run into those two words. The earliest match in the
  stream becomes the candidate and restarts the lane word counter there.
* IF is declared when OA1 OA2 OA2 (FAS bytes 3 to 5) is found again at the
  candidate position 8,160 lane words later. Otherwise the search resumes with
  the word 8,161 lane words after the one in which the candidate starts. No
  new candidate is taken while one waits.
* In IF, only the expected position is checked, with OA1 OA2 OA2. A lane frame
  with that pattern wrong has a FAS error, and 5 consecutive ones enter OOF.
  The lane word counter runs on through OOF.
* Lane frame word ``n`` holds lane frame bytes ``2n`` and ``2n + 1``. The
  check is made, and IF or OOF is entered, at the arrival of the lane word
  that holds the first bit of lane frame word 2 when the lane frame starts in
  bits 0 to 7 of a lane word, and of word 3 otherwise. The LLM and MFAS are
  read at the arrival of the word that holds the last bit of lane frame word
  3, and the LLM and MFAS errors, the acceptance or withdrawal of the lane
  number, OOLLM and OOMFAS take effect there.
* When OOF is entered before the LLM and MFAS of a counted lane frame are
  read, the search resumes with the lane word before the one that holds the
  last bit of lane frame word 3, so they are still read. That word holds the
  first bit of the MFAS byte, or the LLM when the lane frame starts at bit 0
  of a lane word.
* A stopped physical lane is seen as such. Every ``20 x frame_period``
  consecutive cycles without a valid word on a physical lane count, for each
  of its five positions, as one lane frame in which the FAS, the LLM and the
  MFAS are all wrong. Such a period counts for every state and count below and
  rejects a waiting candidate, but it advances neither the lane word counter
  nor the LLM flywheel and does not replace the previous LLM or MFAS, so a
  lane that only paused keeps its place. G.798 does not cover a stopped
  gearbox, and this rule is ours, the framer's stopped-line rule applied to
  lanes.

Lane errors
-----------

A lane frame is counted when the lane was IF before its check. The confirming
lane frame is not counted, but its LLM and MFAS become the previous values. The
candidate's lane frame is not counted either, and its LLM and MFAS are the
previous values of the confirming one.

* FAS error: the check pattern is wrong.
* LLM error: the received LLM is not the previous lane frame's LLM plus 20,
  modulo 240. An LLM of 240 or more is always an error, and so is the LLM
  after it.
* MFAS error: the received MFAS is not the previous lane frame's MFAS plus 20,
  modulo 256.

Each counted lane frame and each stopped period in IF therefore gives at most
one error of each kind. The counts are latched on ``one_second`` (see
:doc:`interface`).

Lane alarms
-----------

* OOF and LOF: as above. LOF uses the framer's integrating timer on frame
  periods with ``lof_periods``. A counter of OOF periods advances at every
  period tick spent in OOF, and a counter of IF periods at every tick spent in
  IF, cleared by any OOF tick. LOF is declared when the OOF counter is at
  least ``lof_periods``. When the IF counter is at least ``lof_periods``, the
  OOF counter is cleared and LOF, if declared, is cleared.
* Lane number recovery. The lane is out of recovery (OOR) from reset and
  whenever it is OOF. A lane number is the LLM modulo 20, and an LLM of 240 or
  more has none. In OOR, a lane frame (the confirming one or a counted one)
  accepts its number only when its LLM is below 240 and is exactly the
  previous lane frame's LLM plus 20, modulo 240. That is, it has no LLM error
  against the previous lane frame, and the previous LLM was below 240 too.
  The lane then enters IR, the flywheel takes the accepting LLM, and the count
  of lane frames that differ from the flywheel starts at zero.
* In IR, the received LLM of every counted lane frame is compared with the
  flywheel value for that lane frame (see the LLM flywheel below), and an LLM
  of 240 or more always differs. The lane enters OOR and withdraws the number
  after 5 consecutive counted lane frames whose LLM differs (a stopped period
  is one). A counted lane frame whose LLM equals the flywheel value restarts
  that count. The lane frame that withdraws a number accepts none, even when
  its LLM is in sequence with the one before it.
* LOR: the same integrating timer on OOR and IR, with ``lor_periods``.
* OOLLM: 5 consecutive counted lane frames with an LLM error declare it, and
  the first counted lane frame without one clears it. Lane frames that are not
  counted neither extend nor break the run.
* OOMFAS: the same on MFAS errors.

OOF never clears OOLLM or OOMFAS. Reset clears every alarm except OOF and
OOR, which reset declares.

LLM flywheel
------------

When a lane enters IR, its flywheel takes the LLM of the accepting lane frame.
The flywheel then steps by one every 51 blocks (408 lane words), modulo 240.
Its value for a lane frame is the value it carries at that lane frame's FAS
block, which is the accepting lane frame's LLM plus 20 for every 8,160 lane
words received since, modulo 240. In IR the flywheel is checked against the
received LLM of every counted lane frame (see lane alarms) and does not follow
it.

A lane's words are passed to the reorder unit, tagged with the flywheel LLM
``v``, the block row ``b`` and the word in the block, only while the lane is
IF and IR. A word leaves three cycles after the cycle in which the lane word
that holds its last bit is at ``lane_rx``, whatever the gaps. It is passed
when the lane is IF and IR with the check made at the arrival of that lane
word, before the LLM and MFAS read there take effect, so the first word passed
is lane frame word 4 of the accepting lane frame.

An isolated errored LLM in IR costs one count toward OOR and never moves a
lane's data. In OOR it stops both its own lane frame and the next one from
accepting. Acceptance then comes one lane frame later when the error is in
the lane frame before the one that would have accepted, and two lane frames
later when it is in that lane frame itself.

A lane that lost a whole number of lane frames of words while staying IF, or
that accepted its number from two errored LLMs in sequence with each other,
sees every clean LLM differ from its flywheel. It returns to OOR and accepts
its number again.

A lane that is IF and receives clean lane frames is IF and IR, with a flywheel
equal to its LLM, from its 6th counted lane frame on, and the block then
aligns as from reset. When no lane leaves IF, the block is aligned again
within 7 lane frames plus 2 frame periods after every lane carries clean lane
frames again. That is 7 x 9,340 + 2 x 467 = 66,314 cycles at the nominal rate
in the reset configuration.

Reorder
-------

The lane map is valid when every position is IF and IR and the 20 accepted
numbers are distinct. Two positions that are both IF and IR with the same
number are a duplicate. The map, the duplicate flag and the route from position
to logical lane are registered, so they follow the lane status by one cycle.

Only a valid map routes words. Each logical lane then gathers four consecutive
lane words of a block (words 0 to 3 or 4 to 7) into a chunk, half ``h`` of
block ``B``. A word whose place in the block does not follow the previous one
drops the partial chunk, and gathering starts again at the next chunk boundary.
The deskew sees the missing chunk as a block index that does not follow. A
finished chunk waits in one hold register of its lane until the deskew takes
it. While the map is not valid nothing is gathered, and a chunk already held
still goes to the banks.

Deskew and alignment
--------------------

Chunks are stored in ten banks of one ``fakeregfile_64x64`` each. Bank
``(l mod 5, h)`` holds half ``h`` of logical lanes ``l mod 5``, ``+ 5``,
``+ 10`` and ``+ 15``, 16 blocks per lane, at row ``16 (l div 5) + (r mod 16)``,
where ``r`` counts block rows from the start row. The lanes with
``l div 5 = g`` own the write ports of their banks in every cycle whose count
modulo 4 is ``g``, so a held chunk is written within four cycles and no write is
refused. Output word ``w`` of a block row reads chunks ``5w`` to ``5w + 4`` of
the row from five different banks.

We call the number of chunks a lane has written from the row being read on (from
the start row while the block searches) its lead.

* The block is out of alignment (OOL) from reset. While OOL it searches for a
  start row. The first chunk of a frame (``b = 0``, ``h = 0``) that any lane
  writes while no start row is chosen names the start row. A lane that writes
  the first chunk of another frame before it has reached the start row names a
  new start row, and the lanes that had reached the old one start over.
* A lane reaches the start row when it writes the start row's first chunk. From
  then on every chunk it writes must be its next one in block index and half.
* The block starts its reader, and declares itself aligned, in the cycle after
  the last lane reaches the start row, if no lane has a lead of more than 21
  chunks (84 lane words). A lane that would write a 22nd chunk before that drops
  the start row, and the search waits for the next frame boundary. No word
  leaves before the start.
* The block leaves alignment when the map stops being valid (any lane OOF or
  OOR, a number change or a duplicate), when a lane that has reached the start
  row writes a chunk that is not its next one, or when a lane with a lead of 32
  chunks (16 block rows) writes another, which would overwrite a row not yet
  read. It then discards what the banks hold and
  searches again. Words still in the read pipeline are dropped, so the frame in
  progress is cut short, and the next word to leave is word 0 of a frame after a
  new start.
* A word is read only when every chunk it needs was written in an earlier
  cycle. Words leave in order, at most one per cycle, with ``sof`` on word 0 of
  each frame. While not aligned, ``otu_rx`` carries no words.
* When ``llm_restore`` is set (the default), frame byte 5 of word 0 leaves as
  OA2 (0x28). Otherwise the LLM passes.

The capacity follows from these rules. We count skew as the number of lane
words by which one lane's data reach the reorder ahead of another's. It includes
the gap difference between physical lanes, the most by which the numbers of
valid words that two physical lanes deliver over any interval differ.

* The usable skew is 128 lane bytes (64 lane words) between any two logical
  lanes, with a gap difference of up to 32 lane bytes (16 lane words).
* A skew of at most 80 lane words at the start row always starts the reader,
  and one of 87 lane words or more never does. Between the two, the outcome
  depends on where the chunks fall in the write schedule.
* Once aligned, a lane overflows only at a skew above 110 lane words. A block
  that started can reach at most 86 plus the gap difference, so a skew within
  the usable figure never costs alignment. A skew that grows beyond the
  capacity while aligned gives one alignment loss and no further word, and one
  beyond it from the start never aligns.

LOL and skew:

* LOL is declared while two positions carry the same number, while any lane is
  in OOLLM, or while the integrating timer on OOL and aligned with
  ``lol_periods`` has declared it. That timer declares after ``lol_periods``
  periods of OOL and clears after ``lol_periods`` periods aligned, with the
  counters of LOF. LOL follows a duplicate number by two cycles, and OOLLM and
  the timer by one.
* The skew of a logical lane is its lead minus the least lead of the 20 lanes,
  times four, in lane words. It moves in steps of four lane words as chunks are
  written, is measured every cycle, and is zero while not aligned.
* High skew is decided at every frame-period tick, the tick of the LOL
  integration, from the skews of every cycle since the previous tick. The
  tick in cycle T collects the skews of cycles T-1 back to the cycle of the
  previous tick, each compared with ``high_skew_words`` as it was in that
  cycle. Cycles up to the last one out of alignment are not collected.
* At a tick while the block is aligned, high skew is declared when some
  lane's skew was above ``high_skew_words`` in some collected cycle. It is
  cleared when every lane's skew was at most ``high_skew_words`` minus 4 lane
  words (one chunk) in every collected cycle, or at most 0 when
  ``high_skew_words`` is below 4. Otherwise it holds. It changes in the cycle
  after the tick.
* High skew reads 0 in every cycle out of alignment. It falls in the first of
  them, also when a tick falls in that cycle or in the last aligned one.

The receive latency is counted from the cycle in which the reorder has the last
lane word of the word and of every earlier word. For the words of the start row
it is counted from no earlier than the cycle in which every lane has its first
chunk of the start row. The reorder and deskew deliver every word within 24
cycles of that: 5 to 8 cycles through the hold, the write slot, the pacing
register and the read, and up to 14 more for words waiting in order. The wait
is longest at a frame boundary, because the lane that carries the first block
of every row of a frame carries the last block of every row of the next one.
The lane units come ahead of this and have the remaining 16 cycles of the
40-cycle receive budget.

Transmit
--------

* Each ``lane_tx_slot`` leaves as ``otu_tx_slot`` in the same cycle, and its
  word is expected on ``otu_tx`` exactly the slot's latency later (in the
  slot's own cycle when it is 0). A slot's latency is the ``tx_latency`` in
  use when the slot is launched. The take point of a new ``tx_latency``, and
  the slots that a lower value drops, are given in :doc:`interface`.
* A slot whose word does not come sets the missing-word sticky bit. The word
  is taken as all-ones without ``sof`` and counts as a word of the frame. A
  word in a cycle where none is expected sets the unexpected-word sticky bit
  and is dropped with its ``sof``.
* The frame count starts at LLM 0 with the first ``sof`` after reset, and the
  words before it are dropped. It then counts 408 words per frame and steps
  the LLM once per frame, modulo 240, whether or not word 0 carries ``sof``.
  A ``sof`` on any other word sets the misplaced-sof sticky bit and makes its
  word the word 0 of a new frame with the next LLM, which also restarts the
  block-row count.
* The transmitter knows the word of every slot once it has taken a ``sof``
  after reset. Slots are counted from the slot whose word carried that
  ``sof``, 408 words a frame. The count restarts at the slot of every ``sof``
  taken, so a misplaced ``sof`` moves the next take point of a new
  ``tx_latency`` with it. Whether a slot launched in the cycle in which a
  ``sof`` is taken is a word-0 slot is decided by the count before that
  ``sof``.
* With ``llm_insert`` set (the default), frame byte 5 of word 0 is replaced by
  the frame's LLM. Otherwise it passes. A new ``llm_insert`` applies from the
  frame whose word 0 arrives on ``otu_tx`` in or after the cycle in which the
  write is decoded.
* Word ``r`` of a frame holds chunks ``5r`` to ``5r + 4``, chunk ``i`` of the
  word in bits ``[319 - 64i -: 64]``. Chunk ``c`` is half ``c mod 2`` of
  block ``c div 2``, and goes to logical lane ``(c div 2 + v) mod 20``.
* A slot whose word is word ``w`` of its block row (``w = r mod 8``) takes
  lane word ``w`` of every logical lane from the block row before, so the
  lanes leave without skew. Lane word ``w`` is bytes ``2w`` and ``2w + 1`` of
  the lane's block, the first in bits ``[15:8]``. Physical lane ``p`` carries
  logical lanes ``5p`` to ``5p + 4`` in the bit order of the receive side.
* A slot takes all-zero lane words when its own word was dropped before the
  first ``sof`` after reset, or when the block row before its word's row does
  not hold all eight words. This covers the first block row after reset and a
  row that a misplaced ``sof`` cut short. The lane words of the earlier row
  that had not left when the misplaced ``sof`` came are not sent.
* ``lane_tx`` is valid exactly the slot's latency + 3 cycles after each slot,
  whatever the slot pattern. A slot dropped at a lower latency sends no lane
  word.

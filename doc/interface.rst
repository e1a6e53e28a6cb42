======================
Beidaihe-OTN interface
======================

Beidaihe-OTN has two blocks, the OTU4 framer (``bdo_top``) and the OTL4.4
multilane block (``bdo_otl_top``). Each has one clock (``clk``), one
asynchronous active-low reset (``rst_n``) and port groups that are packed
structs. Software sees each block through its own APB4 slave with 32-bit data
and a 16-bit byte address, and through its own interrupt line. This note gives
what can be observed at the ports and in the registers. The rules behind each
status bit and counter are in :doc:`specification`.

*************************
OTU4 framer (``bdo_top``)
*************************

``bdo_top`` takes each struct type as a type parameter, and the defaults are
the types of ``bdo_pkg``.

Ports
-----

Every port is sampled or driven on the rising edge of ``clk``. A ``valid`` bit
qualifies the rest of its struct, and the other fields are don't-care while it
is low.

==============================  ===  ====  =======================================
port and field                  dir  bits  meaning
==============================  ===  ====  =======================================
``clk``                         in   1     core clock, 400 MHz
``rst_n``                       in   1     asynchronous reset, active low
``line_rx.valid``               in   1     a line word is present
``line_rx.data``                in   320   line word, lane 0 in bits [319:312]
``fec_sideband.valid``          in   1     a FEC decoder event
``fec_sideband.corrected``      in   8     corrected errors of the event
``fec_sideband.uncorrectable``  in   1     the event was uncorrectable
``client_rx.valid``             out  1     a client word is present
``client_rx.data``              out  320   aligned, descrambled word
``client_rx.sof``               out  1     word 0 of row 1
``client_rx.row``               out  2     row of the word, 0 is row 1
``client_rx.word``              out  7     word in row, 0 to 101
``client_rx.signal_fail``       out  1     client signal fail, a level
``client_tx_req.valid``         out  1     request for one client word
``client_tx_req.sof``           out  1     the word is word 0 of row 1
``client_tx_req.row``           out  2     row of the word, 0 is row 1
``client_tx_req.word``          out  7     word in row, 0 to 101
``client_tx_req.mfas``          out  8     MFAS of the word's frame
``client_tx_rsp.valid``         in   1     answer to the request L cycles earlier
``client_tx_rsp.data``          in   320   client word
``line_tx_slot``                in   1     the gearbox will take one word
``line_tx.valid``               out  1     a line word is present
``line_tx.data``                out  320   scrambled line word
``line_tx.sof``                 out  1     word 0 of row 1
``gcc_rx[c].valid``             out  1     a received byte of channel c is offered
``gcc_rx[c].data``              out  8     the byte
``gcc_rx_ready[c]``             in   1     the sink takes the byte of channel c
``gcc_tx[c].valid``             in   1     a byte to send on channel c is offered
``gcc_tx[c].data``              in   8     the byte
``gcc_tx_ready[c]``             out  1     the block takes the byte of channel c
``apb_req.psel``                in   1     APB select
``apb_req.penable``             in   1     APB enable (access phase)
``apb_req.pwrite``              in   1     write transfer
``apb_req.paddr``               in   16    byte address
``apb_req.pwdata``              in   32    write data
``apb_req.pstrb``               in   4     write strobes, bit i for bits [8i+7:8i]
``apb_req.pprot``               in   3     protection type, ignored
``apb_rsp.pready``              out  1     the transfer completes in this cycle
``apb_rsp.prdata``              out  32    read data, zero unless PREADY is high
``apb_rsp.pslverr``             out  1     transfer error, low unless PREADY is high
``one_second``                  in   1     performance-monitoring strobe
``irq``                         out  1     interrupt, active-high level
==============================  ===  ====  =======================================

GCC channel c is 0 for GCC0, 1 for GCC1 and 2 for GCC2. The struct fields are
declared in the order of the table, first field in the most significant bits.

Timing at the ports
~~~~~~~~~~~~~~~~~~~

Receive side:

* ``line_rx`` has no backpressure and accepts any gap pattern. Every word with
  ``valid`` high is taken.
* Every valid line word gives one client word on ``client_rx``, 6 cycles
  later, in all builds, at any alignment offset and in or out of frame. The
  client word is the one that the line word completes. The markers give its
  place in the receive frame and mean something only while the receiver is in
  frame.
* ODU-AIS and the removal of terminated TCM fields are taken at each client
  word 0 and hold for the whole frame (see :doc:`specification`).
* ``client_rx.signal_fail`` rises in the cycle after ``SIGNAL_FAIL`` in
  ``ACTION_STATUS`` rises. It falls only together with a client word that has
  ``sof`` set, once ``SIGNAL_FAIL`` is low, so a stopped line keeps reporting
  it.
* ``fec_sideband`` is sampled in each cycle and may carry an event in any
  cycle.
* ``one_second`` is sampled in each cycle and should be a one-cycle pulse.
  A high cycle sets the pending flag of :doc:`specification` (one-second
  latching), and strobes that arrive while the flag is set merge into one
  latch.

Transmit side:

* Each ``line_tx_slot`` pulse issues ``client_tx_req`` in the same cycle. The
  transmit frame counters start at word 0 of row 1 with MFAS 0 after reset and
  advance by one word per slot.
* The matching ``client_tx_rsp`` must be valid exactly ``L`` cycles after its
  request, where ``L`` (0 to 15) is the latency in use when the request is
  issued. ``LATENCY`` in ``TX_STATUS`` reads it. With ``L`` = 0 the response
  comes in the request cycle. If it is missing, the word is sent as all-ones
  (before overhead insertion and scrambling) and ``MISSING_RSP`` is set. A
  response in a cycle where none is due is dropped and sets
  ``UNEXPECTED_RSP``.
* ``line_tx`` is valid ``L`` + 3 cycles after its slot, whatever the slot
  pattern, with the ``L`` of the word's request. The transmit pipeline depth
  D is 3 cycles in all builds.

A value written to ``CLIENT_LATENCY`` in ``TX_CTRL`` comes into use at the take
point. That is the first cycle, from the cycle after the write is decoded, in
which either of these holds:

* no word requested in an earlier cycle has its response due in this cycle or
  later;
* a slot requests word 0 of row 1 (``client_tx_req.sof`` high).

The word requested in the take cycle, if any, and every later word use the new
value, and ``LATENCY`` reads it from the next cycle. The first case takes the
value at once when the slots stop for the old ``L`` cycles. The second bounds
the wait to one transmit frame under any slot pattern.

Words requested before the take point keep the latency they were requested
with. When the new value is larger than or equal to the old one, they are
answered and sent as usual. When it is smaller, a word requested before the
take point whose response would be due in or after the cycle in which the
first response under the new value is due (the take cycle plus the new ``L``)
cannot be placed in order on ``line_tx``, which carries one word per cycle.
Such a word is dropped, and these are at most the old ``L`` minus the new
``L`` words requested last before the take point.

* A dropped word's response is not taken, and no ``line_tx`` word is sent for
  it. ``LATENCY_DROP`` in ``EVENT_STICKY`` is set by an event in the cycle
  after the one in which the first response under the new value is due, as
  ``MISSING_RSP`` is for a response that does not come.
* The client must not answer a dropped word. A response sent for it anyway is
  taken as the response of the new word due in that cycle, or sets
  ``UNEXPECTED_RSP`` when none is due.
* The transmit frame counters do not skip the dropped words, so the frame
  that ends at the take point is short on ``line_tx`` by the dropped words,
  and the far end can lose frame alignment. The word requested at the take
  point is word 0 of row 1, so every later frame is whole. The BIP-8 of the
  short frame is given in the transmitter steps of :doc:`specification`.

To lower the latency without a loss, software stops ``line_tx_slot`` for at
least the old ``L`` cycles, so that the first case applies.

GCC streams use ready/valid. A byte moves in a cycle in which ``valid`` and
``ready`` are both high, and a source keeps ``valid`` and ``data`` steady
until then.

* Receive: each channel has a four-byte FIFO, and ``gcc_rx[c]`` offers its
  oldest byte while the FIFO is not empty. The two bytes of each frame
  received in frame enter in column order during the channel's slot, and a
  byte that finds the FIFO full is dropped and counted as an overflow.
* Transmit: each channel has a four-byte FIFO, and ``gcc_tx_ready[c]`` is high
  while it is not full. The ready comes from a flop, so it is low in reset and
  in the first cycle after reset. The transmitter takes two bytes per
  frame and channel as word 0 of the channel's row passes insertion (row 1 for
  GCC0, row 4 for GCC1 and GCC2). A byte that is not there is replaced by
  ``IDLE`` of ``GCC_CTRL`` and counted as an underrun. GCC0 is always
  inserted. GCC1 and GCC2 are inserted, and their FIFOs read, only while their
  ``INS_GCC1`` or ``INS_GCC2`` bit is set. Otherwise the client's bytes pass.

APB and interrupt:

* APB follows the AMBA APB4 protocol with wait states. The block captures
  ``pwrite``, ``paddr``, ``pwdata`` and ``pstrb`` in the first access-phase
  cycle, so the master must hold the transfer until PREADY as the protocol
  requires. Waits are given under `APB wait bounds`_.
* ``irq`` is a registered level, the OR of all sticky bits ANDed with their
  mask bits. It rises two cycles after the status change or event that sets an
  enabled sticky bit. For the trail defects it rises one cycle after the
  trail's ``DEFECT_STATUS`` and ``IRQ_SUMMARY`` bits change, because the slot
  sets the sticky bit and the summary flop in the same cycle. ``irq`` falls in
  the cycle after the PREADY of the write that clears the last enabled sticky
  bit, or of the mask write that disables it. A mask write that enables a
  sticky bit already set raises ``irq`` in the cycle after its PREADY.

Port delays of both blocks:

Synthesis and layout of ``bdo_top`` and ``bdo_otl_top`` (``syn/constraint.sdc``
and ``syn/otl_constraint.sdc``) assume the delays below. They are counted from
the clock as it reaches the block's registers, not from the ``clk`` port,
because the neighbouring blocks hang on the same clock root.

==================================================  =======  =======
delay                                               maximum  minimum
==================================================  =======  =======
input delay, every input but ``clk`` and ``rst_n``  500 ps   50 ps
output delay, every output                          500 ps   20 ps
==================================================  =======  =======

``rst_n`` is not timed from the port. Its release is timed from the reset
synchronizer on.

Builds
------

The configuration struct ``bdo_cfg_t`` is the parameter ``CFG`` of
``bdo_top``. Its fields are ``tcm_levels`` (TCM1 to TCMn are present),
``ftfl``, ``aps`` and ``gcc``, and ``BUILD`` reads them back. The package
defines the three builds below, which are the ones linted, simulated and
synthesized. ``CFG`` defaults to the build that the macro ``BDO_BUILD``
names, or to ``BDO_CFG_DEFAULT`` when the macro is not defined.

=====================  ====================  =====================================  ==========
build                  ``CFG``               features                               ``BUILD``
=====================  ====================  =====================================  ==========
default                ``BDO_CFG_DEFAULT``   SM, PM, TCM1-6, FTFL, APS/PCC and GCC  0x00000076
SM/PM with TCM1-6      ``BDO_CFG_SMPM_TCM``  SM, PM, TCM1-6                         0x00000006
SM/PM only             ``BDO_CFG_SMPM``      SM and PM                              0x00000000
=====================  ====================  =====================================  ==========

A removed feature keeps its ports. What the block then does is listed below.

* Without GCC, ``gcc_rx[c].valid``, ``gcc_rx[c].data`` and ``gcc_tx_ready``
  are held at zero, and ``gcc_rx_ready`` and ``gcc_tx`` are ignored. The
  transmitted GCC0 bytes are zero, because the OTU overhead is always sourced,
  and the GCC1 and GCC2 bytes are the client's.
* Without FTFL, the received FTFL byte is not captured, and the transmitted
  FTFL byte is the client's.
* Without APS/PCC, the received bytes are not captured, and the transmitted
  APS/PCC bytes are the client's.
* A missing TCM level passes its bytes unchanged in both directions and has no
  slot.
* Every register, field and RAM region of a missing feature or level behaves
  as given under `Register map`_ and `RAM window`_.

Bytes that the transmitter takes from the client still get the maintenance
signal when ``MAINT`` selects one.

Reset
-----

``rst_n`` is asserted asynchronously and takes all control flops to their reset
values at once. Its release passes through a two-stage synchronizer, so the
logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.
We call the cycle that starts at that edge cycle 0. While ``rst_n`` is low and
until cycle 0, no port accepts a transfer, and the outputs are these.

==================  ==============================================================
output              value in reset
==================  ==============================================================
``client_rx``       ``valid``, ``sof`` and ``signal_fail`` low
``client_tx_req``   ``valid`` low, and no slot is taken
``line_tx``         ``valid`` and ``sof`` low
``gcc_rx[c]``       ``valid`` and ``data`` low
``gcc_tx_ready``    low
``apb_rsp``         ``pready``, ``prdata`` and ``pslverr`` low
``irq``             low
==================  ==============================================================

A reset drops whatever was in flight. An APB transfer in its access phase gets
no PREADY and must be started again, the words inside both pipelines and the
bytes in the GCC FIFOs are lost, all defects, counters and sticky bits clear,
and all registers return to their reset values.

From cycle 0 the line, FEC, one-second, slot, client response and APB inputs
are all taken. A ``line_tx_slot`` in cycle 0 launches word 0 of row 1 with
MFAS 0, and an APB access whose access phase starts in cycle 0 is accepted.
In builds with GCC, ``gcc_tx_ready`` rises in cycle 1. Two walks then run in
the background.

* The byte RAM clear writes zeros into all macros in parallel. It takes
  cycles 0 to 127 in the default and SM/PM-only builds and cycles 0 to 511 in
  the SM/PM with TCM1-6 build. The receive slots skip their byte RAM accesses
  until it ends, and the transmit refills and RAM-window accesses wait for
  it.
* The counter RAM walk writes the reset value of each counter, state and
  configuration row in cycles 0 to 63. Counter reads and slot-held register
  accesses wait for it.

The receiver starts out of frame and out of multiframe, so ``ALIGN_STATUS``
reads 0x00000005 after reset, and ``ALIGN_STICKY`` reads 0x00000005 from
cycle 1 (see `Sticky bits and interrupt`_).

Register map
------------

Offsets are byte addresses relative to the block base, and each register is
32 bits wide at a word-aligned offset. ``paddr[1:0]`` is ignored. Writes use
``pstrb``, and a byte lane whose strobe is low is left unchanged. Bits not
listed read as zero and ignore writes. A write that completes without PSLVERR
returns in ``prdata`` the value the register held before it, except that a
slot-held register or the RAM window returns zero. The C header
``include/bdo_regs.h`` gives all offsets, field masks and shifts below, and
the reset values of the configuration and slot-held registers, named after
the registers and fields of this note with the prefix ``BDO_``.

The access types are these.

* RW: read and write.
* RO: read only. A write returns PSLVERR and changes nothing.
* W1C: a read returns the sticky bits. Writing a one clears the bit, and
  writing a zero leaves it.

``TIM_MASK``, ``DEFECT_STICKY`` and ``DEFECT_MASK`` are slot-held. Their bits
sit in the trail's configuration row of the counter RAM, so the register block
passes each access to the trail engine as one request. A read returns the row
as the engine reads it, and a write changes only the bits it names. The access
completes in the cycle after the engine has returned the data or committed
the write. Only ``pstrb[0]`` matters for these registers.

The address map is the same in all builds. An access returns PSLVERR, with
``prdata`` zero and nothing written, in any of these cases:

* the offset is not in the map
* the register is RO and the access is a write, whatever ``pstrb`` is
* the register belongs to a trail the build lacks (TCM levels above
  ``TCM_LEVELS`` of ``BUILD``)
* the register belongs to FTFL, APS/PCC or GCC and the build lacks the
  feature
* the RAM-window word lies in a RAM region the build lacks

Registers shared by all features stay mapped in every build, and their bits
of a missing feature or level read as zero and ignore writes. These are
``ACTION_STATUS``, ``ACTION_STICKY``, ``ACTION_MASK``, ``CHAN_STICKY``,
``CHAN_MASK`` and ``IRQ_SUMMARY``.

Identification
~~~~~~~~~~~~~~

======  ======  ======  ===========  ==========================================
offset  name    access  reset        fields
======  ======  ======  ===========  ==========================================
0x0000  ID      RO      0xBD000101   BLOCK [31:16] = 0xBD00, MAJOR [15:8] = 1,
                                     MINOR [7:0] = 1
0x0004  BUILD   RO      build        TCM_LEVELS [2:0], FTFL [4], APS [5],
                                     GCC [6]
======  ======  ======  ===========  ==========================================

Configuration
~~~~~~~~~~~~~

===========  ============  ======  ==========  ==============================================
offset       name          access  reset       fields
===========  ============  ======  ==========  ==============================================
0x0100       ALIGN_CTRL    RW      0x0A0A0A0A  LOF_FRAMES [11:0] = 2570,
                                               LOM_FRAMES [27:16] = 2570
0x0104       PERSIST_CTRL  RW      0x00000333  TTI [3:0] = 3 multiframes,
                                               STAT [7:4] = 3 frames,
                                               PT [11:8] = 3 multiframes
0x0108       TX_CTRL       RW      0x00000000  CLIENT_LATENCY [3:0], MAINT [5:4],
                                               FEC_PASS [8], SM_IAE [12]
0x010C       PT_CTRL       RW      0x00000007  EXPECTED_PT [7:0]
0x0110       FTFL_CTRL     RW      0x00000300  INS_FTFL [0], PERSIST [11:8] = 3
                                               multiframes (FTFL builds only)
0x0114       APS_CTRL      RW      0x00000300  INS_APS [0], LEVEL [6:4], PERSIST [11:8]
                                               = 3 values (APS builds only)
0x0118       APS_TX_VALUE  RW      0x00000000  the four APS/PCC bytes, column 5 in [31:24]
                                               to column 8 in [7:0] (APS builds only)
0x011C       GCC_CTRL      RW      0x00000000  INS_GCC1 [0], INS_GCC2 [1], IDLE [15:8]
                                               (GCC builds only)
0x0200 + 4t  TRAIL_CTRL    RW      0x00001000  MODE [1:0], TIM_ACTION [8], TX_STAT [14:12]
                                               of trail t
0x0240 + 4t  TIM_MASK      RW      0x00000000  SAPI [0], DAPI [1], OPER [2] of trail t,
                                               slot-held
===========  ============  ======  ==========  ==============================================

The trail index t is 0 for SM, 1 for PM and 2 to 7 for TCM1 to TCM6.

* ``MODE`` is 0 for off, 1 for monitor and 2 for terminate. 3 is reserved,
  and the block treats it as monitor.
* ``TIM_ACTION`` set lets dTIM take part in the trail signal fail.
* ``TX_STAT`` is the STAT sent while the level is terminated. SM has no STAT
  and ignores it.
* A ``TIM_MASK`` bit set makes dTIM compare that field of the TTI. With all
  three clear, dTIM is never declared.
* ``MAINT`` selects the maintenance signal: 0 none, 1 ODU-AIS, 2 ODU-LCK,
  3 ODU-OCI.
* ``FEC_PASS`` set passes the client's FEC area through, and clear zeroes it.
* ``SM_IAE`` is the IAE bit sent in the SM byte.
* ``INS_FTFL`` and ``INS_APS`` select insertion of the transmit FTFL region
  and of ``APS_TX_VALUE``. ``APS_TX_VALUE`` goes into the frames whose
  MFAS[2:0] equals ``LEVEL``, and the other frames carry the client's bytes.
* ``INS_GCC1``, ``INS_GCC2`` and ``IDLE`` are described under
  `Timing at the ports`_.
* The persistence counts are ``TTI``, ``STAT`` and ``PT`` of
  ``PERSIST_CTRL`` and ``PERSIST`` of ``FTFL_CTRL`` and ``APS_CTRL``. A
  persistence count of 0 acts as 1.

Status
~~~~~~

Status registers show the state of their source in the cycle after the access
phase starts, when the read is decoded.

===========  ==============  ======  ==========  ===========================================
offset       name            access  reset       fields
===========  ==============  ======  ==========  ===========================================
0x0300       ALIGN_STATUS    RO      0x00000005  OOF [0], LOF [1], OOM [2], LOM [3]
0x0304       ACTION_STATUS   RO      0x00000000  AIS [0], SIGNAL_FAIL [1],
                                                 TCM_REMOVE [13:8] (bit 7 + n is TCMn)
0x0308       PT_STATUS       RO      0x00000007  ACCEPTED_PT [7:0], PLM [8]
0x030C       FTFL_STATUS     RO      0x00000000  FWD [7:0], BWD [15:8] (FTFL builds only)
0x0310       TX_STATUS       RO      0x00000000  LATENCY [3:0], the client latency in use
0x0320 + 4l  APS_STATUS      RO      0x00000000  accepted APS/PCC value of level l = 0 to 7,
                                                 column 5 in [31:24] (APS builds only)
0x0340 + 4c  GCC_STATUS      RO      0x00000000  OVERFLOWS [15:0], UNDERRUNS [31:16] of
                                                 channel c = 0 to 2 (GCC builds only)
0x0400 + 4t  DEFECT_STATUS   RO      0x00000000  RAW [7:0], CORRELATED [15:8] of trail t
===========  ==============  ======  ==========  ===========================================

* ``LOF``, ``LOM`` and ``PLM`` are dLOF, dLOM and dPLM.
* ``AIS`` is aAIS toward the client, ``SIGNAL_FAIL`` is the client signal
  fail, and a ``TCM_REMOVE`` bit is set while that TCM level is terminated.
* APS/PCC level 0 is the ODU path, 1 to 6 are TCM1 to TCM6, and 7 is ODU
  SNC/I.
* The GCC counts saturate at 0xFFFF and clear only at reset.
* ``LATENCY`` follows ``CLIENT_LATENCY`` from the cycle after its take point
  (see `Timing at the ports`_).

Both bytes of ``DEFECT_STATUS`` use one bit order, and so do ``DEFECT_STICKY``
and ``DEFECT_MASK``. In ``DEFECT_STATUS`` and ``DEFECT_STICKY`` a bit that a
level does not have reads as zero. ``DEFECT_MASK`` keeps every bit written.

=====  ====  ========  ========================================
bit    name  defect    levels
=====  ====  ========  ========================================
0      LTC   dLTC      TCM
1      AIS   dAIS      PM, TCM
2      OCI   dOCI      PM, TCM
3      LCK   dLCK      PM, TCM
4      BIAE  dBIAE     SM, TCM
5      IAE   dIAE      SM, TCM
6      BDI   dBDI      all levels
7      TIM   dTIM      all levels
=====  ====  ========  ========================================

Sticky bits and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~

Each sticky register has a mask register at its offset plus 0x80. A status bit
sets its sticky bit on each change, in either direction, and an event pulse
sets its sticky bit. The previous values reset to zero, so a status bit that
is high as reset ends sets its sticky bit at the end of cycle 0 (OOF and OOM
always do).

Trail defects have sticky bits for the raw defects only. A raw defect changes
only at the write-back of its trail's slot, and that write-back sets the
sticky bit of each raw defect that changed. The correlated defects are status
only.

===========  ==============  ======  =====  ===================================================
offset       name            access  reset  fields
===========  ==============  ======  =====  ===================================================
0x0500       ALIGN_STICKY    W1C     0      bits of ALIGN_STATUS
0x0504       ACTION_STICKY   W1C     0      bits of ACTION_STATUS
0x0508       CHAN_STICKY     W1C     0      PLM [0], PT_CHANGE [1], FTFL_CHANGE [2],
                                            APS_CHANGE [15:8] (bit 8 + l is level l),
                                            GCC_OVERFLOW [18:16], GCC_UNDERRUN [22:20]
                                            (bits 16 + c and 20 + c are channel c)
0x050C       EVENT_STICKY    W1C     0      MISSING_RSP [0], UNEXPECTED_RSP [1],
                                            COUNTERS_LATCHED [2], LATENCY_DROP [3]
0x0540 + 4t  DEFECT_STICKY   W1C     0      RAW [7:0] of trail t, slot-held
0x0580       ALIGN_MASK      RW      0      enables of ALIGN_STICKY
0x0584       ACTION_MASK     RW      0      enables of ACTION_STICKY
0x0588       CHAN_MASK       RW      0      enables of CHAN_STICKY
0x058C       EVENT_MASK      RW      0      enables of EVENT_STICKY
0x05C0 + 4t  DEFECT_MASK     RW      0      RAW [7:0], enables of DEFECT_STICKY of trail t,
                                            slot-held
0x0600       IRQ_SUMMARY     RO      0      ALIGN [0], ACTION [1], CHAN [2], EVENT [3],
                                            DEFECT [15:8] (bit 8 + t is trail t)
===========  ==============  ======  =====  ===================================================

* ``PLM`` of ``CHAN_STICKY`` follows changes of dPLM. The other
  ``CHAN_STICKY`` bits and all ``EVENT_STICKY`` bits are event pulses.
* ``PT_CHANGE``, ``FTFL_CHANGE`` and ``APS_CHANGE`` mark a newly accepted
  value, ``GCC_OVERFLOW`` and ``GCC_UNDERRUN`` a cycle with a counted
  overflow or underrun, ``COUNTERS_LATCHED`` the end of a one-second
  latch, and ``LATENCY_DROP`` words dropped at a latency change.
* A summary bit is set while its sticky register has a bit set whose mask bit
  is also set. The trail bits are flops of the trail engine, recomputed at
  each write of the trail's configuration row, which is written by the slot
  write-back and by each committed slot-held write.

Latched counters
~~~~~~~~~~~~~~~~

The counters show the values of the last one-second latch (see
:doc:`specification`) and are RO. They read zero until the first latch.

===========  =================  =================================================
offset       name               fields
===========  =================  =================================================
0x0700       FEC_CORRECTED      sum of corrected counts [31:0], saturating
0x0704       FEC_UNCORRECTABLE  uncorrectable events [31:0], saturating
0x0800 + 8t  NEAR_END_COUNT     COUNT [24:0], near-end BIP violations of trail t
0x0804 + 8t  FAR_END_COUNT      COUNT [24:0], far-end (BEI) violations of trail t
===========  =================  =================================================

The trail counters sit in the counter RAM of the trail engine, so a read of
``NEAR_END_COUNT`` or ``FAR_END_COUNT`` is passed to it and waits for its
answer. They saturate at 0x1FFFFFF, and a trail in off mode counts zero.

RAM window
----------

The shared byte RAM is mapped at 0x1000 to 0x1FFF, and RAM byte ``b`` sits at
offset 0x1000 + ``b``. A 32-bit access reads or writes the four bytes of one
aligned word in little-endian order, so byte ``4k + i`` is in bits
[8i+7:8i]. A write changes only the bytes whose ``pstrb`` bit is set, and a
read always reads all four. Every region can be read and written, including
the regions that the receive side fills.

================  =======================  =============================================
offset            RAM bytes                content
================  =======================  =============================================
0x1000 + 0x100t   t*256 to t*256 + 63      expected TTI of trail t
0x1040 + 0x100t   t*256 + 64 to + 127      received TTI bank A of trail t
0x1080 + 0x100t   t*256 + 128 to + 191     received TTI bank B of trail t
0x10C0 + 0x100t   t*256 + 192 to + 255     transmit TTI of trail t
0x1800            0x800 to 0x8FF           receive PSI, index MFAS
0x1900            0x900 to 0x9FF           transmit PSI, index MFAS
0x1A00            0xA00 to 0xAFF           receive FTFL, index MFAS
0x1B00            0xB00 to 0xBFF           transmit FTFL, index MFAS
0x1C00            0xC00 to 0xFFF           not mapped
================  =======================  =============================================

TTI byte ``i`` is byte ``i`` of its 64-byte region, so SAPI byte 0 sits at
the region base. A frame uses the TTI byte at index MFAS mod 64. Which received
bank holds the accepted TTI is not visible to software.

The RAM bytes fall into 512-byte regions, and region ``r`` holds bytes
``r*512`` to ``r*512 + 511``. A build has only the regions of its trails and
features, and a window access to an absent region returns PSLVERR.

======  ============  ================================================
region  RAM bytes     present in
======  ============  ================================================
0       0x000-0x1FF   all builds (SM, PM)
1       0x200-0x3FF   builds with at least one TCM level (TCM1, TCM2)
2       0x400-0x5FF   builds with at least three TCM levels (TCM3, TCM4)
3       0x600-0x7FF   builds with at least five TCM levels (TCM5, TCM6)
4       0x800-0x9FF   all builds (PSI)
5       0xA00-0xBFF   builds with FTFL
======  ============  ================================================

The present regions are packed in address order into the cheapest set of
platform macros. Each ``fakeregfile_128x64`` holds two regions, the first in
words 0 to 63 and the second in words 64 to 127, with byte ``8k + i`` of a
region in lane ``i`` of word ``k``. An odd last region goes into one
``fakeram_512x8``. Software sees none of this, but the packing sets the length
of the clear walk after reset.

==========================  ===========  =======================================  ==========
build                       RAM bytes    macros (regions)                         clear walk
==========================  ===========  =======================================  ==========
default                     3,072        3 fakeregfile_128x64 (0 and 1, 2 and 3,  128 cycles
                                         4 and 5)
SM/PM with TCM1-6           2,560        2 fakeregfile_128x64 (0 and 1, 2 and 3)  512 cycles
                                         and 1 fakeram_512x8 (4)
SM/PM only                  1,024        1 fakeregfile_128x64 (0 and 4)           128 cycles
==========================  ===========  =======================================  ==========

APB wait bounds
---------------

A wait is a cycle with PREADY low, counted from the first access-phase cycle
(PSEL and PENABLE high). A transfer with no wait would complete in that first
cycle. The block decodes in the second cycle, so an access waits at least
two cycles.

====================================  ==============================================
access                                wait
====================================  ==============================================
register, or any access that          2 cycles
returns PSLVERR
RAM-window write                      6 to 14 cycles
RAM-window read                       8 to 16 cycles
counter read                          4 to 14 cycles, outside a latch
slot-held register read               4 to 14 cycles
slot-held register write              4 to 15 cycles
====================================  ==============================================

The bounds hold once the walks after reset have ended and the work they held
up is done (below). They follow from the arbitration.

* The RAM window issues the four byte accesses of a word from the third
  access cycle on, lane 0 first, and a read returns each byte two cycles after
  its grant. With no engine in the way a write completes after 6 waits and a
  read after 8.
* An engine always goes ahead of APB. A trail slot with overhead makes its
  four byte accesses in cycles 1 to 4 of its 12 cycles, and a channel slot
  makes at most one, so the receive side uses at most 4 of any 12 consecutive
  cycles. The transmit side refills at most four bytes after each transmit
  row, and its rows are at least 102 cycles apart. Any 12 consecutive cycles
  therefore leave at least four for APB, and the last byte is granted at most
  11 cycles after the first request. A write then completes in the next cycle
  and a read three cycles later, which gives 14 and 16 waits.
* Counter reads and slot-held registers are passed to the trail engine in the
  third access cycle. Its counter RAM port is free for them in the last two
  cycles of each trail slot (cycles 10 and 11 with overhead, 6 and 7 without)
  and in any cycle outside a trail slot. A read is served in one free cycle
  and answered in the next, so a request that meets the start of a slot is
  answered 11 cycles later. A write reads the row in one free cycle and
  writes it in the next. If a slot starts between the two, the write is made
  again in that slot's free cycles and is done 12 cycles after the request.

During and right after the walks:

* The counter RAM walk takes cycles 0 to 63. A counter read or slot-held
  access that starts before cycle 63 completes in cycle 66.
* During the byte RAM clear the transmitter keeps passing rows, and the
  refills held up by the walk go ahead of APB when it ends: up to 5 in the
  default build, 1 in the SM/PM-only build and 12 in the SM/PM with TCM1-6
  build (its nine entries, and three of them again when row 2 passes a second
  time), where the first receive row group can also fall in that time. Every
  RAM-window access after reset completes by the cycle given below, or within
  its bound above counted from its own start, whichever is later. An access
  that starts in cycle 0 therefore waits at most that many cycles.

==========================  ================  =================
build                       read completes    write completes
                            by cycle          by cycle
==========================  ================  =================
default                     139               137
SM/PM with TCM1-6           539               537
SM/PM only                  135               133
==========================  ================  =================

Counter reads during a latch:

* A counter read waits while a one-second latch is in progress, from the
  first latching trail slot until PM, the last one, has written its counts.
  It never returns a half-latched set. Slot-held registers do not wait for a
  latch.
* In a latching frame PM's slot starts at most 69 cycles after the frame's
  row-3 capture. A frame whose row 3 is not captured within 1,024 cycles of
  its row 1 is abandoned, and the trails it still owes run as a tail of
  8-cycle slots. A row captured during the tail goes ahead of it, so a line
  that resumes with row 2 just before PM's tail slot delays PM by the 40
  cycles of the row-2 group. Either way the latch ends, with its
  ``COUNTERS_LATCHED`` event, within 1,122 cycles of the latching frame's
  row-1 capture, which is the cycle before ``client_rx`` shows that frame's
  word 0 (``sof``), and a counter read completes within 1,136 cycles of it.
* A latching pass runs one 8-cycle slot per trail of the build, and only row
  groups captured during it can go ahead of them. The latch ends within 105
  cycles of the pass start.

Concurrent access
-----------------

The shared RAM is granted to one requester per cycle in this order: the clear
walk, the receive slots, the transmit refills, APB. The outcomes below follow
from it. Where an outcome depends on the cycle in which an APB access lands,
the order is free and a testbench must accept either result.

* APB and a receive slot on the same byte (for example an expected TTI byte
  written while the trail compares it). The slot sees the old or the new
  byte. The next multiframe sees the new byte.
* APB and a transmit refill on the same byte. The refill takes the old or the
  new byte, and the byte goes out in the next frame that uses the index, so
  one multiframe may still carry the old byte.
* The four bytes of one APB word are not written in one cycle. An engine
  access between them can see a partly written word, so software that needs a
  consistent TTI changes it with the level in off mode, or accepts one
  multiframe of mixed bytes.
* An APB clear of a sticky bit in the cycle in which the bit is set again.
  The set wins and the bit stays set.
* A write to a slot-held register of a trail and that trail's slot. The trail
  engine never commits the write between the slot's read of the trail's row
  and its write-back, so neither update is lost.

  * A ``DEFECT_STICKY`` clear committed before the slot reads the row is
    overridden if the slot sets the same bit, which then reads 1. A clear
    committed after the write-back clears the bit, even if the slot set it.
  * A ``TIM_MASK`` write committed after the slot has read the row takes
    effect in the trail's next slot.
  * A ``DEFECT_MASK`` write takes effect on ``IRQ_SUMMARY`` and ``irq`` at
    its commit.

* A read of a slot-held register returns the row as the engine reads it, which
  includes the write-back of each slot that ended before the read.
* A counter read during a latch waits until the latch has ended (above).
* A configuration write takes effect at the end of the cycle in which it is
  decoded, the cycle before PREADY. The trail engine samples ``MODE`` and the
  TTI and STAT persistence counts at the start of a trail's slot, and the
  channels read their persistence counts in their slots, so detection follows
  from the next slot. The consequent actions of ``MODE`` and ``TIM_ACTION``,
  and dPLM against ``EXPECTED_PT``, follow from the next cycle. The
  transmitter applies its fields to each word that passes insertion after the
  write. ``CLIENT_LATENCY`` has its own rule (`Timing at the ports`_).
* Every register is read in one cycle, so a status register is never torn. A
  status value and its sticky bits are read in different transfers, and a
  change between them is kept by the sticky bit.

****************************************
OTL4.4 multilane block (``bdo_otl_top``)
****************************************

``bdo_otl_top`` has the same clock, reset and APB conventions as the framer.
It carries one OTU4 between the four-lane gearbox and the RS FEC, and its
rules are in the OTL part of :doc:`specification`. It takes each struct type
as a type parameter, and the defaults come from ``bdo_otl_pkg`` and
``bdo_pkg``.

OTL ports
---------

================================  ===  ====  ==========================================
port and field                    dir  bits  meaning
================================  ===  ====  ==========================================
``clk``                           in   1     core clock, 400 MHz
``rst_n``                         in   1     asynchronous reset, active low
``lane_rx[p].valid``              in   1     a word of physical lane p is present
``lane_rx[p].data``               in   80    physical lane word, first bit in bit 79
``otu_rx.valid``                  out  1     a rebuilt OTU4 word is present
``otu_rx.data``                   out  320   OTU4 word, first byte in bits [319:312]
``otu_rx.sof``                    out  1     word 0 of a frame
``lane_tx_slot``                  in   1     the gearbox will take one word of each lane
``lane_tx.valid``                 out  1     four lane words are present
``lane_tx.data[p]``               out  80    word of physical lane p, first bit in bit 79
``otu_tx_slot``                   out  1     request for one OTU4 word
``otu_tx.valid``                  in   1     answer to the slot ``L`` cycles earlier
``otu_tx.data``                   in   320   OTU4 word, first byte in bits [319:312]
``otu_tx.sof``                    in   1     word 0 of a frame
``apb_req``                       in         APB4 request, as for the framer (`Ports`_)
``apb_rsp``                       out        APB4 response, as for the framer
``one_second``                    in   1     performance-monitoring strobe
``irq``                           out  1     interrupt, active-high level
================================  ===  ====  ==========================================

The physical lane index p runs from 0 to 3, and ``lane_rx[3]`` and
``data[3]`` take the most significant bits of their packed arrays. Receive
position ``5p + q`` is bit position q of physical lane p, and logical lane l
of the transmit side is sent at position ``l mod 5`` of physical lane
``l div 5``.

* ``lane_rx`` has no backpressure. Each physical lane has its own ``valid``,
  and every word with ``valid`` high is taken.
* ``otu_rx`` has no backpressure. It carries words only while the block is
  aligned, in order and at most one per cycle.
* Each ``lane_tx_slot`` leaves as ``otu_tx_slot`` in the same cycle, and its
  word must come back on ``otu_tx`` exactly ``L`` cycles later, where ``L``
  is the latency in use when the slot is launched. ``lane_tx`` is valid
  exactly ``L`` + 3 cycles after its slot.
* ``one_second`` is sampled in each cycle and should be a one-cycle pulse. It
  latches the lane error counters (`OTL error counters`_).
* ``irq`` is a registered level, the OR of all sticky bits ANDed with their
  mask bits. It rises two cycles after the status change or event that sets
  an enabled sticky bit, and it falls in the cycle after the PREADY of the
  write that clears the last enabled sticky bit or disables it.

A value written to ``LATENCY`` in ``TX_CTRL`` comes into use at the take
point. That is the first cycle, from the cycle after the write is decoded, in
which either of these holds:

* no slot launched in an earlier cycle still awaits its word (a slot whose
  word is due in this cycle still awaits it);
* a slot requests word 0 of a frame, as the transmitter counts the slots
  (Transmit in the OTL part of :doc:`specification`).

The value taken is the one in ``TX_CTRL`` at the take point, so a second
write before the take replaces the first. Before the first ``sof`` after
reset only the first case applies. The slot in the take cycle, if any, and
every later slot use the new value. Slots launched before the take point keep
the latency they were launched with. On an increase nothing is lost, and the
gearbox sees a gap in ``lane_tx`` as long as the increase.

On a decrease, a slot launched before the take point whose word would be due
in or after the cycle in which the take slot's word is due is dropped, as the
framer drops its word. The dropped slots are the last ones launched before
the take point, at most as many as the old minus the new latency.

* No word is expected for a dropped slot. It sets no error, and no
  ``lane_tx`` word is sent for it, so the gearbox sees the missing lane words
  of the dropped slots.
* A word that comes in a dropped slot's due cycle is the answer of the new
  slot due then or, when none is due, an unexpected word
  (``TX_UNEXPECTED``).
* Slots are dropped only at a take in the second case. When at least one is
  dropped, the frame that ends at the take point is short on ``otu_tx``, and
  the ``sof`` of the take slot's word is a misplaced ``sof``. It starts a new
  frame with the next LLM and a new block-row count, as any misplaced ``sof``
  does (:doc:`specification`). As for any misplaced ``sof``, its event comes
  in the cycle after the take slot's word is due, and ``TX_SOF_ERROR`` is set
  from the cycle after that.
* With no slot dropped, the take slot's ``sof`` is in place and
  ``TX_SOF_ERROR`` is not set.
* At the far end every logical lane loses the lane words of the dropped
  slots. The far end's lanes slip and lose lane alignment until they find it
  again (FAS errors, OOF after 5 lane frames, then acquisition).

To lower the latency without a loss, software stops ``lane_tx_slot`` for at
least the old latency, so that the first case applies.

In a system ``TX_LATENCY`` is the framer's ``CLIENT_LATENCY`` + 3 + the FEC
encoder's delay. That delay is assumed constant, also across a short frame.
Both blocks must take their new values at the same slot. For each block, the
first slot with the new value is the first slot after its write is decoded
that either requests word 0 of a frame (word 0 of row 1 for the framer) or,
by its first case, comes more than its old latency after the slot before it.

* Both blocks take at the word-0 slot when both writes are decoded between
  the same two word-0 slots and, from the earlier decode on, no slot before
  the word-0 slot comes more than the old client latency after the slot
  before it.
* When such a slot comes after the framer's decode, the framer takes there,
  before the word-0 slot. With a client latency of 0 every slot is one, so
  the framer takes at its first slot after the decode. The OTL block takes
  at the same slot only when that slot comes after its own decode and more
  than the old ``TX_LATENCY`` after the slot before it.
* An early framer take that the OTL block does not share, or writes that
  straddle a word-0 slot, make the two blocks take at different slots. The
  words between are lost as for a wrong latency. They give ``TX_MISSING``
  and ``TX_UNEXPECTED``, and possibly misplaced ``sof`` and a slip of the far
  end's lanes.
* A common take strobe would need a port on the framer, whose ports are kept
  as they are.

Software that cannot meet these conditions changes both latencies with the
slots stopped for at least the old ``TX_LATENCY``.

OTL builds
----------

The configuration struct ``bdo_otl_cfg_t`` is the parameter ``CFG`` of
``bdo_otl_top``. ``BDO_OTL_CFG_DEFAULT`` is its default and the only build
of the block, which is linted, simulated and synthesized. The testbench also
simulates a configuration with 8-bit error counters and the other fields at
their defaults, so that the counters can be driven to all ones. It is used
for that test only and is not shipped as a build.

======================  =======  ==============================================
field                   default  meaning
======================  =======  ==============================================
``error_count_bits``    16       width of the lane error counters, 8 to 20
``llm_restore``         1        reset value of ``RESTORE`` in ``LLM_CTRL``
``llm_insert``          1        reset value of ``INSERT`` in ``LLM_CTRL``
======================  =======  ==============================================

A width outside 8 to 20 fails elaboration. ``BUILD`` reads the struct back
(`OTL register map`_).

OTL reset
---------

The reset passes through a two-stage synchronizer like the framer's, and
cycle 0 is defined as for the framer (`Reset`_). Until cycle 0 no input is
taken, and the outputs are these.

=================  =======================================
output             value in reset
=================  =======================================
``otu_rx``         ``valid`` and ``sof`` low
``lane_tx``        ``valid`` low
``otu_tx_slot``    low, and no slot is taken
``apb_rsp``        ``pready``, ``prdata`` and ``pslverr`` low
``irq``            low
=================  =======================================

A reset drops everything in flight. An APB transfer in its access phase gets
no PREADY and must be started again. Every lane restarts its search, the
block leaves alignment, the counts and sticky bits clear and every register
returns to its reset value. From cycle 0 every input is taken, and an APB
access whose access phase starts in cycle 0 is accepted.

The error counters sit in RAM, so a walk writes zero into every counter row of
both counter banks in cycles 0 to 63. Counter reads and the first latch wait
for it, and error pulses in those cycles are held and counted after it.

Every position starts in OOF and OOR and the block starts out of alignment.
``LANE_STATUS`` therefore reads 0x00000005 and ``BLOCK_STATUS`` 0x00000002
after reset, and from cycle 1 ``LANE_STICKY`` of every position reads
0x00000005 and ``BLOCK_STICKY`` reads 0x00000002.

OTL register map
----------------

Offsets are byte addresses from the base of the OTL slave. Every register is
32 bits wide at a word-aligned offset, and ``paddr[1:0]`` is ignored. Writes
use ``pstrb``, and a byte lane whose strobe is low is left unchanged. Bits not
listed read as zero and ignore writes, and a write returns ``prdata`` zero.
The access types RW, RO and W1C mean what they mean for the framer
(`Register map`_). The C header ``include/bdo_otl_regs.h`` gives every
offset, field mask and shift, and the reset values of the configuration
registers, ``BLOCK_STATUS`` and ``LANE_STATUS``, with the prefix
``BDO_OTL_``.

An access returns PSLVERR, with ``prdata`` zero and nothing written, in any
of these cases:

* the offset is not in the map
* the register is RO and the access is a write, whatever ``pstrb`` is
* the access writes ``FRAME_CTRL`` and would leave ``PERIOD`` at 0 once the
  byte strobes are applied (``FRAME_CTRL`` keeps its value, and every other
  write to it is taken)

In the per-position arrays, position p sits at the array base plus ``4p``,
and the offsets of positions 20 to 31 are not in the map.

=============  ============  ======  ==========  ============================================
offset         name          access  reset       fields
=============  ============  ======  ==========  ============================================
0x0000         ID            RO      0xBD010101  BLOCK [31:16] = 0xBD01, MAJOR [15:8] = 1,
                                                 MINOR [7:0] = 1
0x0004         BUILD         RO      build       ERROR_COUNT_BITS [4:0], LLM_RESTORE [8],
                                                 LLM_INSERT [9]
0x0100         FRAME_CTRL    RW      0x000001D3  PERIOD [9:0] = 467 cycles
0x0104         LANE_CTRL     RW      0x0A0A0A0A  LOF_PERIODS [11:0] = 2570,
                                                 LOR_PERIODS [27:16] = 2570
0x0108         ALIGN_CTRL    RW      0x003F0A0A  LOL_PERIODS [11:0] = 2570,
                                                 HIGH_SKEW [23:16] = 63 lane words
0x010C         LLM_CTRL      RW      build       RESTORE [0], INSERT [1]
0x0110         TX_CTRL       RW      0x00000000  LATENCY [5:0]
0x0200         BLOCK_STATUS  RO      0x00000002  ALIGNED [0], OOL [1], LOL [2], HIGH_SKEW [3]
0x0280 + 4p    LANE_STATUS   RO      0x00000005  OOF [0], LOF [1], OOR [2], LOR [3],
                                                 OOLLM [4], OOMFAS [5], IF [7],
                                                 NUMBER [12:8], NUMBER_VALID [15]
0x0300 + 4p    LANE_SKEW     RO      0x00000000  WORDS [7:0]
0x0400         BLOCK_STICKY  W1C     0           ALIGNED [0], OOL [1], LOL [2],
                                                 HIGH_SKEW [3], TX_MISSING [8],
                                                 TX_UNEXPECTED [9], TX_SOF_ERROR [10],
                                                 COUNTERS_LATCHED [16]
0x0480         BLOCK_MASK    RW      0           enables of BLOCK_STICKY
0x0500 + 4p    LANE_STICKY   W1C     0           bits [5:0] of LANE_STATUS
0x0580         LANE_MASK     RW      0           enables of LANE_STICKY, one register for
                                                 every position
0x0600         IRQ_SUMMARY   RO      0           LANE [19:0] (bit p is position p),
                                                 BLOCK [24]
0x0800 + 4p    FAS_COUNT     RO      0           COUNT, FAS errors of position p
0x0880 + 4p    LLM_COUNT     RO      0           COUNT, LLM errors of position p
0x0900 + 4p    MFAS_COUNT    RO      0           COUNT, MFAS errors of position p
=============  ============  ======  ==========  ============================================

``BUILD`` reads back the configuration struct (`OTL builds`_), 0x00000310
in the default build. ``ERROR_COUNT_BITS`` is the width of the counters, and
``LLM_RESTORE`` and ``LLM_INSERT`` are the reset values of the two
``LLM_CTRL`` bits.

OTL configuration fields
~~~~~~~~~~~~~~~~~~~~~~~~

* ``PERIOD`` is the frame period in core cycles, which times every 3 ms
  integration and the stopped-lane rule. It is never 0, because a write that
  would leave it at 0 is refused (`OTL register map`_). Software should write
  it in one access that covers both of its bytes (``pstrb[1:0]`` = 11),
  because a write of one byte is refused when, with the other byte as it
  stands, it would leave ``PERIOD`` at 0.
* ``LOF_PERIODS``, ``LOR_PERIODS`` and ``LOL_PERIODS`` are the integration
  counts of LOF, LOR and LOL in frame periods.
* ``HIGH_SKEW`` is the high-skew threshold in lane words. The alarm is
  decided at each frame-period tick on the skews of the whole period, with
  one chunk (4 lane words) of hysteresis, as the OTL part of
  :doc:`specification` gives under LOL and skew. The reset value, 63 lane
  words, is 126 lane bytes, the 180 ns that 100GBASE-R optics allow. Note
  these consequences when choosing it:

  * The deskew's four write groups take turns, so a lane's skew reading
    swings by one chunk. A lane whose true skew is within one chunk below
    ``HIGH_SKEW`` can keep high skew declared.
  * A value below 4 declares high skew on any link, even one without lane
    skew, because the swing alone reads 4 lane words.
  * The first tick after a write still judges the cycles before the write
    with the old value.
* ``RESTORE`` set puts OA2 back into frame byte 5 of each received frame, and
  ``INSERT`` set writes the LLM into it on transmit.
* ``LATENCY`` is the number of cycles from ``otu_tx_slot`` to its word on
  ``otu_tx``. A new value comes into use at its take point (`OTL ports`_).
  No register reads the latency in use.

A configuration write takes effect at the end of the cycle in which it is
decoded, the cycle before its PREADY. What each unit then does with a changed
field mid-traffic is given in :doc:`specification`.

OTL status fields
~~~~~~~~~~~~~~~~~

Status registers show their source in the cycle after the access phase
starts, when the read is decoded.

* ``OOF`` to ``OOMFAS`` are the lane alarms of the position, and ``IF`` is
  set while it is not OOF.
* ``NUMBER`` is the accepted logical lane number. ``NUMBER_VALID`` is set while
  the position is neither OOF nor OOR, and ``NUMBER`` reads zero while it is
  clear.
* ``WORDS`` of ``LANE_SKEW`` is the skew of the position's accepted logical
  lane in lane words, as the deskew measures it against the least advanced
  lane. It reads zero while ``NUMBER_VALID`` is clear.
* ``ALIGNED`` and ``OOL`` are the alignment state, ``LOL`` is dLOL and
  ``HIGH_SKEW`` the high-skew alarm.

OTL sticky bits and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A status bit sets its sticky bit on every change, in either direction. The
previous values reset to zero, so a status bit that is high as reset ends sets
its sticky bit at the end of cycle 0. The transmit bits and
``COUNTERS_LATCHED`` are event pulses.

* ``TX_MISSING`` is a slot whose word did not come back, ``TX_UNEXPECTED`` a
  word without its slot and ``TX_SOF_ERROR`` a misplaced ``sof``.
* ``COUNTERS_LATCHED`` is set in the cycle after each latch of the error
  counters.
* A clear in the cycle in which the bit is set again loses, and the bit stays
  set.
* Bit p of ``IRQ_SUMMARY`` ``LANE`` is set while position p has a sticky bit
  set whose ``LANE_MASK`` bit is set. ``BLOCK`` is the same for
  ``BLOCK_STICKY`` and ``BLOCK_MASK``. ``irq`` is the registered OR of the
  summary. A mask write that enables a sticky bit already set raises ``irq``
  in the cycle after its PREADY.

OTL error counters
------------------

Each position has three counters, of its FAS, LLM and MFAS errors. They are
``ERROR_COUNT_BITS`` wide (16 in the default build) and saturate at all
ones. Software reads the value of the last latch, and the counters read zero
until the first latch.

* The latch is made in the cycle after a ``one_second`` pulse, or, if a walk
  is running then, in the first cycle after the walk. That cycle is the latch
  cycle. Strobes that arrive before the latch cycle merge into one latch, and
  a strobe in the latch cycle or later leads to the next latch.
* The latched set counts every error pulse after the previous latch cycle,
  up to and including this one. A pulse after the latch cycle counts toward
  the next latch.
* ``COUNTERS_LATCHED`` of ``BLOCK_STICKY`` is set in the cycle after the latch
  cycle.

The counters sit in two ``fakeram_64x20`` banks. One accumulates while the
other holds the latched values, and they swap roles at the latch. The bank
that starts to accumulate is then cleared by a walk in the 64 cycles after
the latch cycle, and a strobe in those cycles is held until the walk ends.
Latches are therefore at least 65 cycles apart.

A counter read makes its RAM access in its third access cycle, or later after
reset (below). A read whose RAM access falls in the latch cycle or before it
returns the previous latched value, and one after the latch cycle returns the
new value. Each read returns one whole value. A sequence of reads across a
latch can mix the two sets, which software can see from
``COUNTERS_LATCHED``.

OTL APB wait bounds
-------------------

A wait is a cycle with PREADY low, counted from the first access-phase cycle,
as for the framer.

=========================================  ============================
access                                     wait
=========================================  ============================
register, or any access that returns       2 cycles
PSLVERR
counter read                               4 cycles
counter read after reset                   completes by cycle 66 at the
                                           latest
=========================================  ============================

The latch and the clear walk never hold up a counter read, because the read
uses the bank that holds the latched values. Only the walk after reset does.
A counter read whose access phase starts in cycle 62 or earlier completes in
cycle 66, and a later one waits 4 cycles.

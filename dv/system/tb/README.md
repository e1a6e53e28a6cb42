# System testbench

The testbench runs the framer (`bdo_top`) and the OTL4.4 block (`bdo_otl_top`) in one chain, on one clock and one reset:

1. The testbench drives `lane_tx_slot` at 408 slots per 467 cycles on average. The OTL block passes each slot on as `otu_tx_slot`, which is the framer's `line_tx_slot`.
2. The framer requests a client word for each slot, and the testbench answers after `CLIENT_LATENCY` = 4 cycles with a payload word fixed by the seed, the frame count and the word index.
3. A FEC pass-through model delays `line_tx` by 6 cycles, `sof` included, into `otu_tx`. `TX_LATENCY` of the OTL block is therefore 4 + 3 + 6 = 13, the 3 being the framer's transmit depth D from the interface document.
4. The four `lane_tx` words of each slot go into a skew model, which is the far-end model of the OTL testbench in its loopback mode. Each logical lane gets its own delay in bits, the receive positions carry a physical lane permutation with a bit rotation inside each physical lane, and each physical lane is gapped on its own at 408 words per 467 cycles.
5. The OTL receiver rebuilds the stream on `otu_rx`, a second FEC model delays it by 5 cycles into the framer's `line_rx`, and `fec_sideband` stays idle.

Both blocks are programmed with short integrations: `LOF_FRAMES` and `LOM_FRAMES` of 12 in the framer, and `LOF_PERIODS`, `LOR_PERIODS` and `LOL_PERIODS` of 12 in the OTL block. Every framer trail (SM, PM, TCM1 to TCM6) is terminated, and transmit PSI[0] holds the expected PT.

## Checks

In every cycle:

- every `line_tx` word comes L + 3 cycles after its slot, with `sof` on every 408th word;
- every `lane_tx` word comes `TX_LATENCY` + 3 cycles after its slot and equals the striping of the `otu_tx` words by the transmit lane model of the OTL testbench;
- the first `otu_rx` word after each alignment carries `sof` and equals a frame start that `line_tx` sent, and every later word equals the next `line_tx` word, until the block leaves alignment. No word may leave while the block is not aligned;
- each client frame that starts while the framer has been free of OOF, dLOF, OOM, dLOM and AIS for 64 cycles is checked word by word against the payload of the transmit frame its MFAS names. Consecutive checked frames must follow each other and be complete.

The client bytes that the framer itself sources are checked against their known values: the FAS with OA2 back in the sixth byte, the MFAS, the SM TTI and third byte, GCC0 and the reserved bytes, zeros in every terminated TCM field, the PM TTI and STAT byte, PSI and the zeroed FEC area. Only the SM and PM BIP-8 bytes are left out, and the framer's zero BIP counts stand for them.

During a clean run every probe of both blocks must stay clean in every cycle: framer alignment, raw trail defects, AIS and signal fail, the OTL block status (aligned only), every lane alarm, every lane error pulse and the lane number of each position. A one-second strobe to both blocks first discards the counts of the bring-up. Each later strobe must latch zero BIP and BEI counts for all eight trails and zero FAS, LLM and MFAS counts for all 20 positions. At the end of the run the status and sticky registers of both blocks are read back clean, and at the end of the test the transmit event bits of both blocks and the framer's PLM sticky bit must never have been set.

## Lane cut predictions

`system_lane_cut` stops one physical lane, chosen by the seed at a random moment, until its positions have reached LOF. Each edge is recorded from the top-level probes and compared with a prediction from the two specifications.

| edge | predicted at | tolerance and reason |
|---|---|---|
| OTL OOL | after the last word of the cut lane | up to a full bank (16 blocks of each lane), the skew spread and 4 words of gap lag at the lane word rate, plus 40 cycles of receive latency. The reader stalls on the missing lane, and the moment a lane would overwrite an unread row depends on the bank fill at the cut |
| OTL LOL | the 12th period tick after OOL | a tick within 2 cycles of the OOL edge may or may not count, then 4 cycles of registration |
| stopped periods | every 20 x 467 cycles after the last word of the lane | 0 to 4 cycles |
| OOF, OOR, OOLLM, OOMFAS of the cut positions | the fifth stopped period | 0 to 4 cycles |
| LOF, LOR of the cut positions | the 12th period tick after OOF and OOR | as LOL |
| framer OOF, OOM | 5 x 467 cycles after the last `line_rx` word | 8 cycles early to 64 late, the window of the framer testbench |
| framer dLOF, dLOM | (4 + 12) x 467 cycles after the last `line_rx` word | as OOF |

No other position may change, and each of these signals changes exactly once while the lane is cut. The framer and OTL status registers are read during the cut as well.

After the restore, the block must be aligned again within two lane frames and three frame periods. The cut positions must return to IF and IR before that, and their LOF and LOR must clear at the 12th tick in IF and IR. LOL must clear at the later of the 12th aligned tick and the last OOLLM clear. The framer must be in frame within three frame periods of the alignment, and dLOF and dLOM must clear at the 12th frame boundary in frame and in multiframe, counted on `client_rx` `sof`. A clean run then follows.

## Readings where the specifications are silent

- The OOL bound after a cut uses the bank depth from `bdo_otl_pkg` (32 chunks a lane), the point at which the specification's deskew rules drop alignment.
- Neither specification gives the delay from a deciding event to its status bit, hence the small tolerances above.
- Whether a period tick in the cycle of the edge that starts an integration is counted is not stated, so both readings pass.
- The framer specification counts "every frame boundary spent in OOF" for dLOF. We read the stopped period that declares OOF as the first such boundary, as the framer's reference model does, so dLOF falls at the (4 + `LOF_FRAMES`)-th stopped period.

## Tests

| test | what it checks |
|---|---|
| system_clean | straight lanes, bring-up, then three clean intervals of 16 frames |
| system_clean_skew | lane skew from 0 to 100 lane bytes, a lane permutation, three clean intervals |
| system_lane_cut | skew and permutation as above, a clean interval, the lane cut with its predictions, the recovery, two clean intervals |

Each test runs in 5 to 20 seconds. The watchdog stops a test after 400,000 cycles, or 600,000 for the lane cut.

## Limits

- Only the default builds of both blocks are simulated.
- The testbench reaches into both tops for their status, tick and event nets.
- The FEC models never correct or report anything, so the FEC counters and sideband paths are not exercised here.
- `LANE_SKEW` is printed but not compared with the skew model. The specification gives it in steps of four lane words, and this testbench does not model the chunk phase of each lane.

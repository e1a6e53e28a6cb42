# System testbench

The testbench runs the framer (`bdo_top`) and the OTL4.4 block (`bdo_otl_top`) in one chain, on one clock and one reset:

1. The testbench drives `lane_tx_slot` at 408 slots per 467 cycles on average. The OTL block passes each slot on as `otu_tx_slot`, which is the framer's `line_tx_slot`.
2. The framer requests a client word for each slot, and the testbench answers after `CLIENT_LATENCY` = 4 cycles with a payload word fixed by the seed, the frame count and the word index.
3. A FEC pass-through model delays `line_tx` by 6 cycles, `sof` included, into `otu_tx`. `TX_LATENCY` of the OTL block is therefore 4 + 3 + 6 = 13, the 3 being the framer's transmit depth D from the interface document. A test that changes the latency keeps `TX_LATENCY` = `CLIENT_LATENCY` + 9.
4. The four `lane_tx` words of each slot go into a skew model, which is the far-end model of the OTL testbench in its loopback mode. Each logical lane gets its own delay in bits, the receive positions carry a physical lane permutation with a bit rotation inside each physical lane, and each physical lane is gapped on its own at 408 words per 467 cycles.
5. The OTL receiver rebuilds the stream on `otu_rx`, a second FEC model delays it by 5 cycles into the framer's `line_rx`, and `fec_sideband` stays idle.

Both blocks are programmed with short integrations: `LOF_FRAMES` and `LOM_FRAMES` of 12 in the framer, and `LOF_PERIODS`, `LOR_PERIODS` and `LOL_PERIODS` of 12 in the OTL block. Every framer trail (SM, PM, TCM1 to TCM6) is terminated, and transmit PSI[0] holds the expected PT.

## Checks

In every cycle:

- every `line_tx` word comes L + 3 cycles after its slot, with the L in use for that slot, and carries `sof` exactly when the slot requested word 0 of row 1;
- every `lane_tx` word comes `TX_LATENCY` + 3 cycles after its slot, with the `TX_LATENCY` in use for that slot, and equals the striping of the `otu_tx` words by the transmit lane model of the OTL testbench;
- every OTL slot gets its `otu_tx` word in its due cycle and no word comes without a slot, and the OTL block reports no missing or unexpected word and exactly the misplaced `sof` events of the lane model;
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

## Latency changes

The testbench follows both latency registers through their take points. The framer and its client take a new `CLIENT_LATENCY` at the first cycle after the write's decode in which no response is due any more or a slot requests word 0 of row 1. The OTL transmitter takes a new `TX_LATENCY` at the first cycle in which no slot awaits its word or a slot is word 0 by its own count from the last `sof` it took. On a decrease, every slot launched before the take whose word would be due with or after the take slot's word is dropped: the client does not answer it, and neither `line_tx` nor `lane_tx` carries a word for it. The frame that the take ends is then short, so the take slot's `sof` is a misplaced `sof` for the OTL block.

Both writes start in the same cycle on the two APB buses, early in a frame, so their decodes fall between the same two word-0 slots. Both blocks must then take the change at the same slot and drop the same slots. A lossless change stops the slots for more than the old `TX_LATENCY` before the writes.

`system_latency_change` raises both values inside a clean run, whose checks hold through the change, and lowers them in traffic. After a lowering, the framer must have set `LATENCY_DROP`, the OTL block `TX_SOF_ERROR`, and `TX_STATUS` must read the new value. Every logical lane loses the lane words of the d dropped slots, so the far end is predicted as follows. Lane words are identified by the frame of the lane model and their index, and their arrival cycles at `lane_rx` are recorded by the skew model.

| edge | predicted at | tolerance and reason |
|---|---|---|
| `otu_rx` departs from `line_tx` | between the take and OTL OOL | the block stays aligned on the slipped lanes, which slip together. Nothing is compared from that word until OOL |
| FAS errors of each position | one in each of the five lane frames that start after the slip | counted up to the position's OOF |
| OOF of each position | the check of the fifth such lane frame, which falls on lane words d + 2 or d + 3 of its FAS frame | from the arrival of word d + 1 to that of word d + 3, plus 4 cycles |
| OOR of each position | its OOF | 0 to 4 cycles |
| OTL OOL | the first OOF | 0 to 4 cycles |
| IF of each position | the check of the lane frame two lane frames after the fifth, the next FAS being found by the search and confirmed a lane frame later | from the arrival of word 1 to that of word 3, plus 4 cycles |
| IR of each position | the LLM read of that lane frame, whose number equals the candidate's | from IF to the arrival of word 3, plus 4 cycles |
| OTL aligned | after the last IR | up to two frame periods: the next frame's first chunk names the start row, within the skew spread |
| LOF, LOR of each position | the 12th period tick after OOF and OOR, cleared at the 12th after IF and IR | as LOL of the lane cut |
| OTL LOL | from the first OOF (OOLLM) to the 12th tick after OOL, cleared at the later of the 12th aligned tick and the last OOLLM clear | as LOL of the lane cut |
| framer | OOF by five frame periods after its last `line_rx` word before the realignment, with dLOF and dLOM declared when the block aligns again. In frame within three frame periods of the alignment, then as after the lane cut | 64 cycles late for the OOF, then as after the lane cut |

A clean run then follows. `system_latency_lossless` starts at `CLIENT_LATENCY` = 10, lowers it to 4 with the slots stopped, raises it to 13 in traffic and lowers it to 7 with the slots stopped, each inside a clean run, and every change must leave both event bits clear.

## Readings where the specifications are silent

- The OOL bound after a cut uses the bank depth from `bdo_otl_pkg` (32 chunks a lane), the point at which the specification's deskew rules drop alignment.
- Neither specification gives the delay from a deciding event to its status bit, hence the small tolerances above.
- Whether a period tick in the cycle of the edge that starts an integration is counted is not stated, so both readings pass.
- The far-end framer is not predicted between a lossy change and OTL OOL, and `client_rx` is not checked until the far end has recovered. A slip of three or more lane words brings the whole FAS of a frame into the end of a block of row 50, so the framer can find a false frame in the slipped stream.
- Whether a `sof` that the OTL block takes in the cycle of a slot already counts for that slot's word is not stated. The testbench fails a test in which the two readings would take a latency at different slots, and no test does so.
- The framer specification counts "every frame boundary spent in OOF" for dLOF. We read the stopped period that declares OOF as the first such boundary, as the framer's reference model does, so dLOF falls at the (4 + `LOF_FRAMES`)-th stopped period.

## Tests

| test | what it checks |
|---|---|
| system_clean | straight lanes, bring-up, then three clean intervals of 16 frames |
| system_clean_skew | lane skew from 0 to 100 lane bytes, a lane permutation, three clean intervals |
| system_lane_cut | skew and permutation as above, a clean interval, the lane cut with its predictions, the recovery, two clean intervals |
| system_latency_change | skew and permutation, `CLIENT_LATENCY` 4 to 10 in a clean run, 10 to 4 in traffic with the far end's recovery and a clean interval, then 13 and 7 the same way |
| system_latency_lossless | skew and permutation, 10 to 4 with the slots stopped, 4 to 13 in traffic and 13 to 7 with the slots stopped, each in a clean run |

Each test runs in 5 to 20 seconds, except `system_latency_change`, which needs about 210,000 cycles (18 seconds on an idle machine). A lowering costs about 65,000 cycles before the far end is aligned again, seven lane frames, and about 75,000 until the chain is clean. The watchdog stops a test after 400,000 cycles, 500,000 for the latency tests or 600,000 for the lane cut.

## Limits

- Only the default builds of both blocks are simulated.
- The testbench reaches into both tops for their status, tick and event nets.
- The FEC models never correct or report anything, so the FEC counters and sideband paths are not exercised here.
- `LANE_SKEW` is printed but not compared with the skew model. The specification gives it in steps of four lane words, and this testbench does not model the chunk phase of each lane.

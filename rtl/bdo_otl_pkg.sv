// Shared types and lane format of the OTL4.4 multilane block.

package bdo_otl_pkg;

  // Every unit shares these constants, and no unit uses all of them.
  /* verilator lint_off UNUSEDPARAM */

  // BUILD CONFIGURATION
  typedef struct packed {
    logic [4:0] error_count_bits;  // latched lane error counters, 8 to 20 bits
    logic       llm_restore;  // reset value of LLM restore (OA2 back in the sixth FAS byte)
    logic       llm_insert;  // reset value of transmit LLM insertion
  } bdo_otl_cfg_t;

  localparam bdo_otl_cfg_t BDO_OTL_CFG_DEFAULT = '{
      error_count_bits: 5'd16,
      llm_restore: 1'b1,
      llm_insert: 1'b1
  };

  // LANE FORMAT
  localparam int unsigned OTL_LANES = 20;  // logical lanes, also receive positions
  localparam int unsigned PHY_LANES = 4;
  localparam int unsigned PHY_POSITIONS = OTL_LANES / PHY_LANES;  // logical lanes per physical lane
  localparam int unsigned PHY_WORD_BITS = 80;
  localparam int unsigned LANE_WORD_BITS = PHY_WORD_BITS / PHY_POSITIONS;  // 16
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned BLOCK_WORDS = 8;  // lane words per block
  localparam int unsigned CHUNK_WORDS = 4;  // lane words per chunk (half block)
  localparam int unsigned CHUNK_BITS = CHUNK_WORDS * LANE_WORD_BITS;  // 64
  localparam int unsigned FRAME_BLOCK_ROWS = 51;  // block rows per OTU4 frame
  localparam int unsigned ROW_OTU_WORDS = 8;  // 320-bit words per block row
  localparam int unsigned OTU_WORD_CHUNKS = 5;  // chunks per 320-bit word
  localparam int unsigned LLM_COUNT = 240;
  localparam int unsigned LANE_FRAME_FRAMES = 20;  // OTU4 frames per lane frame
  localparam int unsigned LANE_FRAME_WORDS = 8160;  // lane words per lane frame
  localparam int unsigned BLOCK_INDEX_COUNT = LLM_COUNT * FRAME_BLOCK_ROWS;  // 12,240
  localparam int unsigned FAS_LLM_BYTE = 5;  // 0-based byte of the frame that the LLM replaces
  localparam int unsigned FAS_MFAS_BYTE = 6;
  localparam logic [7:0] MFAS_KEY = 8'hFF;  // first scrambler byte of every frame

  // Search pattern OA1 OA1 OA2 OA2 (FAS bytes 2 to 5) and check pattern OA1 OA2 OA2 (3 to 5)
  localparam logic [31:0] LANE_SEARCH_PATTERN = 32'hF6F6_2828;
  localparam logic [23:0] LANE_CHECK_PATTERN = 24'hF6_2828;

  // TIMING DEFAULTS (register reset values)
  localparam int unsigned FRAME_PERIOD_DEFAULT = 467;  // core cycles per frame period
  localparam int unsigned INTEGRATION_DEFAULT = 2570;  // frame periods, the first count past 3 ms
  localparam int unsigned BAD_LANE_FRAMES = 5;  // consecutive bad lane frames for OOF, OOR, OOLLM, OOMFAS
  localparam int unsigned ACCEPT_LANE_FRAMES = 2;  // agreeing lane frames that accept a lane number

  // DESKEW STORAGE
  localparam int unsigned DESKEW_BANKS = 2 * PHY_POSITIONS;  // (lane mod 5, half)
  localparam int unsigned DESKEW_BLOCKS = 16;  // blocks held per logical lane
  localparam int unsigned DESKEW_ROWS = 64;  // rows of one bank, four lanes of 16 blocks

  typedef logic [4:0] lane_t;  // logical lane or receive position, 0 to 19
  typedef logic [7:0] llm_t;  // 0 to 239
  typedef logic [5:0] block_row_t;  // block row of a frame, 0 to 50
  typedef logic [2:0] block_word_t;  // lane word of a block, 0 to 7
  typedef logic [LANE_WORD_BITS-1:0] lane_data_t;
  typedef logic [PHY_WORD_BITS-1:0] phy_data_t;
  typedef logic [9:0] period_t;  // frame period in core cycles
  typedef logic [11:0] integration_t;  // integration count in frame periods
  typedef logic [7:0] skew_t;  // lane words

  // TOP-LEVEL PORT STRUCTS
  typedef struct packed {
    logic      valid;
    phy_data_t data;  // first bit on the wire in bit 79
  } lane_rx_t;

  typedef struct packed {
    logic                      valid;
    phy_data_t [PHY_LANES-1:0] data;  // data[p] is physical lane p
  } lane_tx_t;

  // The OTU4 stream in both directions has the framer's line_tx layout: valid, data and sof.
  typedef bdo_pkg::line_tx_t otu_word_t;

  // RECEIVE LANE
  // A block-aligned lane word with its place in the far end's block sequence. The global
  // block index of the word is 51 * frame + block_row.
  typedef struct packed {
    logic        valid;
    lane_data_t  data;
    block_word_t word;
    block_row_t  block_row;
    llm_t        frame;  // LLM of the word's frame, from the lane's flywheel
  } lane_word_t;

  typedef struct packed {
    logic  oof;
    logic  lof;
    logic  oor;  // also set while no lane number is accepted
    logic  lor;
    logic  oollm;
    logic  oomfas;
    lane_t number;  // accepted logical lane number, valid while !oof && !oor
  } lane_status_t;

  // One-cycle pulses for an errored lane frame or a stopped period
  typedef struct packed {
    logic fas;
    logic llm;
    logic mfas;
  } lane_errors_t;

  // REORDER TO DESKEW
  // A gathered chunk (half of a block) of one logical lane, held until its bank takes it
  typedef struct packed {
    logic                  valid;
    logic [CHUNK_BITS-1:0] data;
    logic                  half;
    block_row_t            block_row;
    llm_t                  frame;
  } lane_chunk_t;

  // DESKEW AND BLOCK STATUS
  typedef struct packed {
    logic aligned;
    logic ool;
    logic lol;
    logic high_skew;
  } otl_block_status_t;

  // TRANSMIT
  typedef struct packed {
    logic missing;  // a slot's word did not come back
    logic unexpected;  // a word came back without its slot
    logic sof_error;  // a sof not 408 words after the previous one
  } otl_tx_events_t;

  // REGISTER CONFIGURATION
  typedef struct packed {
    period_t      frame_period;
    integration_t lof_periods;
    integration_t lor_periods;
    integration_t lol_periods;
    skew_t        high_skew_words;  // high skew above this many lane words
    logic         llm_restore;
    logic         llm_insert;
    logic [5:0]   tx_latency;  // otu_tx response cycles after otu_tx_slot
  } otl_ctrl_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

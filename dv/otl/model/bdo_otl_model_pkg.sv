// Reference models of the OTL4.4 lane format for the testbench.

package bdo_otl_model_pkg;

  import bdo_pkg::*;
  import bdo_otl_pkg::*;

  // FRAME GEOMETRY
  localparam int FRAME_CHUNKS = 2040;  // 64-bit chunks of one OTU4 frame
  localparam int FRAME_LANE_WORDS = 408;  // lane words of one lane per frame
  localparam int ROW_CHUNKS = 40;
  localparam int unsigned CHUNK_LLM_LSB = 16;  // byte 5 of chunk 0
  localparam int unsigned CHUNK_MFAS_LSB = 8;  // byte 6 of chunk 0
  localparam longint NEVER = -1;

  typedef logic [CHUNK_BITS-1:0] chunk_t;
  typedef lane_data_t [OTL_LANES-1:0] lane_row_t;  // one lane word of every logical lane

  // Byte i of a chunk sits in bits [63 - 8i -: 8], byte 0 first on the line
  function automatic chunk_t chunk_of_word(input word_t word, input int index);
    return word[WORD_BITS-1-CHUNK_BITS*index-:CHUNK_BITS];
  endfunction

  function automatic lane_data_t lane_word_of_chunk(input chunk_t chunk, input int index);
    return chunk[CHUNK_BITS-1-LANE_WORD_BITS*index-:LANE_WORD_BITS];
  endfunction

  // Bit j of a physical lane word, counted from bit 79, is bit 15 - j / 5 of position j mod 5
  function automatic phy_data_t interleave(input lane_data_t part[PHY_POSITIONS]);
    phy_data_t data;
    for (int j = 0; j < PHY_WORD_BITS; j++)
      data[PHY_WORD_BITS-1-j] = part[j%PHY_POSITIONS][LANE_WORD_BITS-1-j/PHY_POSITIONS];
    return data;
  endfunction

  function automatic lane_data_t deinterleave(input phy_data_t data, input int position);
    lane_data_t part;
    for (int i = 0; i < LANE_WORD_BITS; i++)
      part[LANE_WORD_BITS-1-i] = data[PHY_WORD_BITS-1-(PHY_POSITIONS*i+position)];
    return part;
  endfunction

  function automatic phy_data_t [PHY_LANES-1:0] phy_words_of_row(input lane_row_t row);
    phy_data_t [PHY_LANES-1:0] data;
    lane_data_t                part [PHY_POSITIONS];
    for (int p = 0; p < PHY_LANES; p++) begin
      for (int q = 0; q < PHY_POSITIONS; q++) part[q] = row[PHY_POSITIONS*p+q];
      data[p] = interleave(part);
    end
    return data;
  endfunction

  // Logical lane of chunk c in the frame whose LLM is v
  function automatic int lane_of_chunk(input int chunk, input int llm);
    return (chunk / 2 + llm) % OTL_LANES;
  endfunction

  // Lane word of a frame (0 to 407) that holds the last word of chunk c on its lane
  function automatic int last_lane_word_of_chunk(input int chunk);
    return BLOCK_WORDS * (chunk / ROW_CHUNKS) + CHUNK_WORDS * (chunk % 2) + CHUNK_WORDS - 1;
  endfunction

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  `include "bdo_otl_stream.svh"
  `include "bdo_otl_gap.svh"
  `include "bdo_otl_arrivals.svh"
  `include "bdo_otl_far_end.svh"
  `include "bdo_otl_tx_model.svh"

endpackage

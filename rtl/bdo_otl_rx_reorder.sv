// Receive crossbar from position to logical lane, and chunk gathering for each logical lane.

module bdo_otl_rx_reorder
  import bdo_otl_pkg::*;
(
    input  logic                         clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  lane_word_t   [OTL_LANES-1:0] position_word,
    input  lane_status_t [OTL_LANES-1:0] lane_status,
    input  logic         [OTL_LANES-1:0] chunk_taken,
    output lane_chunk_t  [OTL_LANES-1:0] chunk,
    output logic                         map_valid,
    output logic                         duplicate
);

  localparam int unsigned GATHER_BITS = CHUNK_BITS - LANE_WORD_BITS;  // all words but the last
  localparam int unsigned CHUNK_INDEX_W = $clog2(CHUNK_WORDS);
  localparam int unsigned TREE_LEAVES = 1 << $clog2(OTL_LANES);

  typedef logic [OTL_LANES-1:0] lane_mask_t;
  typedef logic [CHUNK_INDEX_W-1:0] chunk_index_t;

  // Two or more bits set, as a tree
  function automatic logic several(input lane_mask_t bits);
    logic [TREE_LEAVES-1:0] any;
    logic [TREE_LEAVES-1:0] more;
    any  = TREE_LEAVES'(bits);
    more = '0;
    for (int width = TREE_LEAVES / 2; width >= 1; width /= 2) begin
      for (int node = 0; node < width; node++) begin
        more[node] = more[2*node] || more[2*node+1] || (any[2*node] && any[2*node+1]);
        any[node]  = any[2*node] || any[2*node+1];
      end
    end
    return more[0];
  endfunction

  // LANE MAP
  // Claims of IF and IR positions
  lane_mask_t                 position_ok;
  lane_mask_t [OTL_LANES-1:0] claim;  // claim[lane][position]
  lane_mask_t                 lane_claimed;
  lane_mask_t                 lane_shared;
  lane_t      [OTL_LANES-1:0] lane_position;

  always_comb begin
    for (int p = 0; p < OTL_LANES; p++) begin
      position_ok[p] = !lane_status[p].oof && !lane_status[p].oor;
    end
    for (int l = 0; l < OTL_LANES; l++) begin
      for (int p = 0; p < OTL_LANES; p++) begin
        claim[l][p] = position_ok[p] && lane_status[p].number == lane_t'(l);
      end
    end
  end

  // Claimed, shared and encoded position per lane
  for (genvar l = 0; l < OTL_LANES; l++) begin : g_claim
    assign lane_claimed[l] = |claim[l];
    assign lane_shared[l]  = several(claim[l]);

    for (genvar bit_index = 0; bit_index < $bits(lane_t); bit_index++) begin : g_encode
      lane_mask_t with_bit;

      for (genvar p = 0; p < OTL_LANES; p++) begin : g_position
        assign with_bit[p] = ((p >> bit_index) & 1) == 1;
      end

      assign lane_position[l][bit_index] = |(claim[l] & with_bit);
    end
  end

  // Twenty positions that claim twenty different lanes leave none unclaimed
  lane_t [OTL_LANES-1:0] route;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid <= 1'b0;
      duplicate <= 1'b0;
      route     <= '0;
    end else begin
      map_valid <= (&position_ok) && (&lane_claimed);
      duplicate <= |lane_shared;
      route     <= lane_position;
    end
  end

  // CROSSBAR AND GATHER
  for (genvar l = 0; l < OTL_LANES; l++) begin : g_lane
    lane_word_t                     routed;
    logic                           accept;
    logic                           follows;
    logic                           complete;
    chunk_index_t                   index;
    chunk_index_t                   count;  // words of the chunk gathered so far
    logic         [GATHER_BITS-1:0] gather;

    assign routed   = position_word[route[l]];
    assign accept   = map_valid && routed.valid;
    assign index    = routed.word[CHUNK_INDEX_W-1:0];
    assign follows  = index == count;
    assign complete = accept && follows && index == chunk_index_t'(CHUNK_WORDS - 1);

    // A word out of sequence drops the partial chunk, and gathering starts
    // again at the next chunk boundary. The deskew sees the missing chunk in
    // the block index of the next one.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (!map_valid) begin
        count <= '0;
      end else if (accept) begin
        if (follows) begin
          count <= count + 1'b1;
        end else begin
          count <= chunk_index_t'(index == '0);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (accept) begin
        gather <= {gather[GATHER_BITS-LANE_WORD_BITS-1:0], routed.data};
      end
    end

    // HOLD
    logic                        held;
    logic       [CHUNK_BITS-1:0] held_data;
    logic                        held_half;
    block_row_t                  held_row;
    llm_t                        held_frame;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held <= 1'b0;
      end else if (complete) begin
        held <= 1'b1;
      end else if (chunk_taken[l]) begin
        held <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (complete) begin
        held_data  <= {gather, routed.data};
        held_half  <= routed.word[CHUNK_INDEX_W];
        held_row   <= routed.block_row;
        held_frame <= routed.frame;
      end
    end

    always_comb begin
      chunk[l]           = '0;
      chunk[l].valid     = held;
      chunk[l].data      = held_data;
      chunk[l].half      = held_half;
      chunk[l].block_row = held_row;
      chunk[l].frame     = held_frame;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar l = 0; l < OTL_LANES; l++) begin : g_check
    // The deskew takes a held chunk before the next one can be complete
    a_hold_free :
    assert property (g_lane[l].complete |-> !chunk[l].valid || chunk_taken[l]);

    a_taken_held :
    assert property (chunk_taken[l] |-> chunk[l].valid);

    a_route_in_range :
    assert property (map_valid |-> route[l] < lane_t'(OTL_LANES));
  end

  a_map_one_to_one :
  assert property (map_valid |-> !duplicate);

  a_no_unknown :
  assert property (!$isunknown({map_valid, duplicate, chunk_taken}));
`endif

endmodule

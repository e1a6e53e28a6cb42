// CLIENT PAYLOAD
// Word f of transmit frame k is fixed by the seed, so the receive side can
// build any word again. The framer replaces or removes some bytes of it, and
// expected_byte() gives what client_rx must carry in their place.

class bdo_sys_payload;
  logic [63:0] seed;

  function new(input logic [63:0] seed);
    this.seed = seed;
  endfunction

  function word_t word(input longint frame, input int index);
    word_t value;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++)
      value[WORD_BITS-1-CHUNK_BITS*i-:CHUNK_BITS] =
          mix64(seed ^ mix64(64'(frame * FRAME_CHUNKS + longint'(OTU_WORD_CHUNKS * index + i))));
    return value;
  endfunction

  // Every trail is terminated at both ends, TTI regions hold zeros, transmit
  // PSI[0] holds the expected PT and no channel insertion is enabled. A byte
  // the framer computes per frame (the SM and PM BIP-8) is not checked.
  static function bit expected_byte(input longint frame, input int row, input int column,
                                    input logic [7:0] payload_byte, output logic [7:0] value);
    mfas_t mfas = mfas_t'(frame);
    value = payload_byte;

    // OTU overhead, always sourced by the transmitter
    if (row == 0 && column <= OH_COLS - 2) begin
      if (column <= 3) value = FAS_OA1;
      else if (column <= FAS_BYTES) value = FAS_OA2;
      else if (column == COL_MFAS) value = mfas;
      else if (column == COL_SM + 1) return 0;
      else value = 8'h00;
      return 1;
    end

    // Terminated TCM levels leave as zeros, PM carries its own TTI byte and STAT
    for (int t = int'(TRAIL_PM); t < MAX_TRAILS; t++) begin
      int first = int'(trail_col(t));
      if (row != int'(trail_row(t)) || column < first || column > first + 2) continue;
      if (t != int'(TRAIL_PM)) value = 8'h00;
      else if (column == first) value = 8'h00;
      else if (column == first + 1) return 0;
      else value = {4'h0, 1'b0, STAT_NORMAL};
      return 1;
    end

    if (row == ROW_PSI && column == COL_PSI) value = (mfas == '0) ? EXPECTED_PT_RESET : 8'h00;
    else if (column > 3824) value = 8'h00;  // FEC area, zeroed
    return 1;
  endfunction
endclass

// Frame-level model of the transmit direction.

// KEYSTREAM
// Bit k of history is the output k + 1 steps back, so the taps x, x^3, x^12
// and x^16 are bits 0, 2, 11 and 15. The first sixteen outputs are the
// all-ones seed loaded at the MSB of MFAS.
function automatic void tx_keystream_build(ref logic [7:0] table_bytes[FRAME_BYTES]);
  logic [15:0] history;
  int          produced;
  history  = 16'h0000;
  produced = 0;
  for (int i = 0; i < FAS_BYTES; i++) table_bytes[i] = 8'h00;
  for (int i = FAS_BYTES; i < FRAME_BYTES; i++) begin
    logic [7:0] value;
    for (int b = 7; b >= 0; b--) begin
      logic next_bit;
      if (produced < 16) next_bit = 1'b1;
      else next_bit = history[0] ^ history[2] ^ history[11] ^ history[15];
      value[b] = next_bit;
      history  = {history[14:0], next_bit};
      produced++;
    end
    table_bytes[i] = value;
  end
endfunction

// TRANSMIT CONFIGURATION
typedef struct {
  int unsigned client_latency;
  maint_e      maint;
  bit          fec_pass;
  bit          sm_iae;
  trail_mode_e mode[MAX_TRAILS];
  logic [2:0]  tx_stat[MAX_TRAILS];
  bit          ins_ftfl;
  bit          ins_aps;
  logic [2:0]  aps_level;
  logic [31:0] aps_value;
  bit          ins_gcc1;
  bit          ins_gcc2;
  logic [7:0]  gcc_idle;
} tx_model_cfg_t;

// One frame as requested from the client mapper
class tx_frame_record;
  int                  index;
  mfas_t               mfas;
  longint              start_cycle;  // cycle of the word 0 request
  tx_model_cfg_t       cfg;
  bit                  dirty;  // configuration changed while the frame was in flight
  logic          [7:0] client                                                        [FRAME_BYTES];
  bit                  missing                                                       [FRAME_WORDS];
  bit                  dropped                                                       [FRAME_WORDS];  // at a latency change
  int                  drops;
  longint              row_cycle                                                     [ROWS];  // request of each row's word 0
  int unsigned         row_latency                                                   [ROWS];  // client latency of that request
endclass

// Shared RAM byte as seen by the transmit refills, with its recent values
typedef struct {
  logic [7:0] value;
  longint     since;
} tx_ram_value_t;

typedef struct {
  logic [7:0]    value;
  tx_ram_value_t history[$];
} tx_ram_byte_t;

class bdo_tx_model;
  bdo_cfg_t build;
  tx_model_cfg_t cfg;
  tx_ram_byte_t ram[4096];
  logic [7:0] keystream[FRAME_BYTES];

  // Backward information checks
  bit check_bei = 0;
  bit check_bdi = 0;
  int bwd_from_frame = 1 << 30;
  logic [3:0] expected_bei[MAX_TRAILS] = '{default: 4'h0};
  bit expected_bdi[MAX_TRAILS] = '{default: 1'b0};

  // Expected frame, with a second accepted value and a bit mask per byte
  logic [7:0] expected[FRAME_BYTES];
  logic [7:0] alternate[FRAME_BYTES];
  logic [7:0] care[FRAME_BYTES];
  logic [7:0] options[int][$];  // further accepted values of RAM bytes

  function new(input bdo_cfg_t build);
    this.build = build;
    tx_keystream_build(keystream);
    for (int i = FAS_BYTES; i < FRAME_BYTES; i++)
      if (keystream[i] !== bdo_keystream::at(i))
        $fatal(1, "transmit keystream differs from the receive model at byte %0d", i);
    reset(0);
  endfunction

  function tx_model_cfg_t reset_cfg();
    tx_model_cfg_t value;
    value.client_latency = 0;
    value.maint = MAINT_NONE;
    value.fec_pass = 0;
    value.sm_iae = 0;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      value.mode[t] = MODE_OFF;
      value.tx_stat[t] = STAT_NORMAL;
    end
    value.ins_ftfl  = 0;
    value.ins_aps   = 0;
    value.aps_level = 3'd0;
    value.aps_value = 32'h0;
    value.ins_gcc1  = 0;
    value.ins_gcc2  = 0;
    value.gcc_idle  = 8'h00;
    return value;
  endfunction

  function void reset(input longint cycle);
    cfg = reset_cfg();
    for (int i = 0; i < 4096; i++) begin
      ram[i].value = 8'h00;
      ram[i].history.delete();
      ram[i].history.push_back('{value: 8'h00, since: cycle});
    end
  endfunction

  // CONFIGURATION FROM REGISTER WRITES
  function void load_ctrl(input bdo_ctrl_t ctrl);
    cfg.client_latency = ctrl.tx.client_latency;
    cfg.maint = ctrl.tx.maint;
    cfg.fec_pass = ctrl.tx.fec_pass;
    cfg.sm_iae = ctrl.tx.sm_iae;
    for (int t = 0; t < num_trails(build); t++) begin
      cfg.mode[t] = ctrl.trail[t].mode;
      cfg.tx_stat[t] = ctrl.trail[t].tx_stat;
    end
  endfunction

  function void reg_write(input logic [15:0] address, input logic [31:0] data);
    case (address & 16'hFFFC)
      16'h0108: begin
        cfg.client_latency = data[3:0];
        cfg.maint = maint_e'(data[5:4]);
        cfg.fec_pass = data[8];
        cfg.sm_iae = data[12];
      end
      16'h0110: if (build.ftfl) cfg.ins_ftfl = data[0];
      16'h0114:
      if (build.aps) begin
        cfg.ins_aps   = data[0];
        cfg.aps_level = data[6:4];
      end
      16'h0118: if (build.aps) cfg.aps_value = data;
      16'h011C:
      if (build.gcc) begin
        cfg.ins_gcc1 = data[0];
        cfg.ins_gcc2 = data[1];
        cfg.gcc_idle = data[15:8];
      end
      default:
      if (address >= 16'h0200 && address < 16'h0220) begin
        int t = (address - 16'h0200) / 4;
        if (t < num_trails(build)) begin
          cfg.mode[t] = trail_mode_e'(data[1:0]);
          cfg.tx_stat[t] = data[14:12];
        end
      end
    endcase
  endfunction

  function void ram_write(input int address, input logic [7:0] data, input longint cycle);
    ram[address].value = data;
    ram[address].history.push_back('{value: data, since: cycle});
    if (ram[address].history.size() > 16) void'(ram[address].history.pop_front());
  endfunction

  // PREDICTION
  function bit terminated(input tx_model_cfg_t frame_cfg, input int trail);
    return trail < num_trails(build) && frame_cfg.mode[trail] == MODE_TERMINATE;
  endfunction

  // The refill for a frame runs during the frame before it, so a byte may
  // carry any value the RAM held from shortly before that frame started.
  function void put_ram(input int index, input int address, input longint previous_start);
    tx_ram_value_t history[$] = ram[address].history;
    put(index, ram[address].value);
    for (int h = 0; h < history.size(); h++)
    if (h + 1 == history.size() || history[h+1].since + 64 >= previous_start)
      options[index].push_back(history[h].value);
  endfunction

  function void put(input int index, input logic [7:0] value, input logic [7:0] mask = 8'hFF);
    expected[index] = value;
    alternate[index] = value;
    care[index] = mask;
    if (options.exists(index)) options.delete(index);
  endfunction

  // gcc holds the next bytes of each transmit FIFO. The caller removes what
  // the frame used, given back in gcc_used.
  function void predict(input tx_frame_record frame, input longint previous_start,
                        input logic [7:0] bip, input bit bip_known, ref logic [7:0] gcc[3][$],
                        output int gcc_used[3]);
    tx_model_cfg_t       c = frame.cfg;
    mfas_t               m = frame.mfas;
    logic          [7:0] pattern;
    logic          [7:0] bwd_mask;
    bit                  check_bwd = frame.index >= bwd_from_frame;

    bwd_mask = {
      (check_bwd && check_bei) ? 4'hF : 4'h0, (check_bwd && check_bdi) ? 1'b1 : 1'b0, 3'b111
    };
    options.delete();
    for (int i = 0; i < FRAME_BYTES; i++) put(i, frame.client[i]);

    // Maintenance signal
    case (c.maint)
      MAINT_AIS: pattern = PATTERN_AIS;
      MAINT_LCK: pattern = PATTERN_LCK;
      default:   pattern = PATTERN_OCI;
    endcase
    if (c.maint != MAINT_NONE)
      for (int i = 0; i < FRAME_BYTES; i++) begin
        int row = i / ROW_BYTES;
        int column = i % ROW_BYTES + 1;
        bit odu_oh = row >= 1 && column <= 14;
        if (in_opu(i) || odu_oh) begin
          if (!(c.maint == MAINT_AIS && row == ROW_FTFL && column == COL_FTFL)) put(i, pattern);
        end
      end

    // PM and TCM overhead
    for (int t = 1; t < num_trails(build); t++) begin
      int base = trail_row(t) * ROW_BYTES + trail_col(t) - 1;
      if (!terminated(c, t)) continue;
      if (t == TRAIL_PM && c.maint != MAINT_NONE) continue;
      put_ram(base, t * 256 + RAM_TTI_TX + int'(m) % TTI_BYTES, previous_start);
      put(base + 1, bip, bip_known ? 8'hFF : 8'h00);
      put(base + 2, {expected_bei[t], expected_bdi[t], c.tx_stat[t]}, bwd_mask);
    end

    // Channels
    if (build.ftfl && c.ins_ftfl && !(c.maint == MAINT_LCK || c.maint == MAINT_OCI))
      put_ram(ROW_FTFL * ROW_BYTES + COL_FTFL - 1, RAM_FTFL_TX + int'(m), previous_start);
    if (build.aps && c.ins_aps && m[2:0] == c.aps_level)
      for (int b = 0; b < 4; b++)
      put(ROW_PSI * ROW_BYTES + COL_APS - 1 + b, c.aps_value[31-8*b-:8]);
    for (int channel = 0; channel < 3; channel++) gcc_used[channel] = 0;
    if (build.gcc && c.ins_gcc1) put_gcc(ROW_PSI * ROW_BYTES + COL_GCC1 - 1, 1, c, gcc, gcc_used);
    if (build.gcc && c.ins_gcc2) put_gcc(ROW_PSI * ROW_BYTES + COL_GCC2 - 1, 2, c, gcc, gcc_used);
    if (terminated(c, TRAIL_PM) && c.maint == MAINT_NONE)
      put_ram(ROW_PSI * ROW_BYTES + COL_PSI - 1, RAM_PSI_TX + int'(m), previous_start);

    // OTU overhead
    for (int i = 0; i < FAS_BYTES; i++) put(i, (i < 3) ? FAS_OA1 : FAS_OA2);
    put(COL_MFAS - 1, m);
    put_ram(COL_SM - 1, RAM_TTI_TX + int'(m) % TTI_BYTES, previous_start);
    put(COL_SM, bip, bip_known ? 8'hFF : 8'h00);
    if (terminated(c, TRAIL_SM))
      put(COL_SM + 1, {expected_bei[0], expected_bdi[0], c.sm_iae, 2'b00}, bwd_mask | 8'h04);
    else put(COL_SM + 1, {4'h0, 1'b0, c.sm_iae, 2'b00});
    put_gcc(COL_GCC0 - 1, 0, c, gcc, gcc_used);
    put(12, 8'h00);
    put(13, 8'h00);

    // FEC area
    if (!c.fec_pass)
      for (int row = 0; row < ROWS; row++)
      for (int column = 3825; column <= 4080; column++) put(row * ROW_BYTES + column - 1, 8'h00);
  endfunction

  // Two bytes of a channel, the idle byte when the FIFO has run dry
  function void put_gcc(input int index, input int channel, input tx_model_cfg_t c,
                        ref logic [7:0] gcc[3][$], ref int gcc_used[3]);
    for (int b = 0; b < 2; b++) begin
      if (gcc[channel].size() > gcc_used[channel]) begin
        put(index + b, gcc[channel][gcc_used[channel]]);
        gcc_used[channel]++;
      end else begin
        put(index + b, build.gcc ? c.gcc_idle : 8'h00);
      end
    end
  endfunction

  function bit byte_ok(input int index, input logic [7:0] value);
    if (((value ^ expected[index]) & care[index]) == 8'h00 ||
        ((value ^ alternate[index]) & care[index]) == 8'h00)
      return 1;
    if (options.exists(index)) foreach (options[index][o]) if (options[index][o] == value) return 1;
    return 0;
  endfunction
endclass

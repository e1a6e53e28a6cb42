// Shared types, frame geometry and overhead map of the Beidaihe-OTN block.

package bdo_pkg;

  // Every unit and build shares these constants, and no build uses all of
  // them, so unused ones are not reported.
  /* verilator lint_off UNUSEDPARAM */

  // BUILD CONFIGURATION
  localparam int unsigned MAX_TCM = 6;

  typedef struct packed {
    logic [2:0] tcm_levels;  // TCM1 up to TCMn are present, 0 to 6
    logic       ftfl;
    logic       aps;
    logic       gcc;
  } bdo_cfg_t;

  localparam bdo_cfg_t BDO_CFG_DEFAULT = '{tcm_levels: 3'd6, ftfl: 1'b1, aps: 1'b1, gcc: 1'b1};
  localparam bdo_cfg_t BDO_CFG_SMPM_TCM = '{tcm_levels: 3'd6, ftfl: 1'b0, aps: 1'b0, gcc: 1'b0};
  localparam bdo_cfg_t BDO_CFG_SMPM = '{tcm_levels: 3'd0, ftfl: 1'b0, aps: 1'b0, gcc: 1'b0};

  // FRAME GEOMETRY
  localparam int unsigned WORD_BYTES = 40;
  localparam int unsigned WORD_BITS = 8 * WORD_BYTES;
  localparam int unsigned ROWS = 4;
  localparam int unsigned ROW_WORDS = 102;
  localparam int unsigned FRAME_WORDS = ROWS * ROW_WORDS;
  localparam int unsigned FRAME_CYCLES = 467;  // nominal core cycles per frame
  localparam int unsigned OH_COLS = 16;  // columns 1 to 16 of each row, lanes 0 to 15 of word 0
  localparam int unsigned FAS_BYTES = 6;
  localparam int unsigned OPU_FIRST_LANE = 14;  // column 15
  localparam int unsigned OPU_LAST_WORD = 95;
  localparam int unsigned OPU_LAST_LANE = 23;  // column 3824
  localparam int unsigned TTI_BYTES = 64;
  localparam int unsigned MF_FRAMES = 256;
  localparam int unsigned LOF_FRAMES_3MS = 2570;

  localparam logic [7:0] FAS_OA1 = 8'hF6;
  localparam logic [7:0] FAS_OA2 = 8'h28;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [1:0] row_t;  // 0 is row 1
  typedef logic [6:0] wir_t;  // word in row, 0 to 101
  typedef logic [8:0] fword_t;  // word in frame, 0 to 407
  typedef logic [7:0] mfas_t;
  typedef logic [OH_COLS-1:0][7:0] oh_row_t;  // index c holds column c + 1

  // OVERHEAD MAP (column numbers, 1-based, within word 0 of the row)
  localparam int unsigned COL_MFAS = 7;
  localparam int unsigned COL_SM = 8;  // SM TTI, BIP-8, BEI/BIAE-BDI-IAE in 8 to 10
  localparam int unsigned COL_GCC0 = 11;  // row 1, columns 11 and 12
  localparam int unsigned COL_FTFL = 14;  // row 2
  localparam int unsigned COL_PM = 10;  // row 3, 10 to 12
  localparam int unsigned COL_GCC1 = 1;  // row 4, columns 1 and 2
  localparam int unsigned COL_GCC2 = 3;  // row 4, columns 3 and 4
  localparam int unsigned COL_APS = 5;  // row 4, columns 5 to 8
  localparam int unsigned COL_PSI = 15;  // row 4
  localparam int unsigned ROW_SM = 0;
  localparam int unsigned ROW_FTFL = 1;
  localparam int unsigned ROW_PM = 2;
  localparam int unsigned ROW_PSI = 3;

  // TRAILS
  // Trail index 0 is SM, 1 is PM and 2 to 7 are TCM1 to TCM6.
  localparam int unsigned MAX_TRAILS = 2 + MAX_TCM;
  typedef logic [2:0] trail_t;
  localparam trail_t TRAIL_SM = 3'd0;
  localparam trail_t TRAIL_PM = 3'd1;

  function automatic trail_t trail_tcm(input int unsigned level);
    return trail_t'(level + 1);
  endfunction

  // Build helpers take the whole build struct and read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned num_trails(input bdo_cfg_t cfg);
    return 2 + int'(cfg.tcm_levels);
  endfunction

  function automatic bit trail_present(input bdo_cfg_t cfg, input int unsigned trail);
    return trail < num_trails(cfg);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row (0-based) and first column of the three bytes of a trail
  function automatic int unsigned trail_row(input int unsigned trail);
    if (trail == 0) return 0;
    if (trail == 1) return 2;
    return (trail >= 5) ? 1 : 2;
  endfunction

  function automatic int unsigned trail_col(input int unsigned trail);
    if (trail == 0) return COL_SM;
    if (trail == 1) return COL_PM;
    if (trail >= 5) return 5 + 3 * (7 - trail);  // TCM6 at 5, TCM5 at 8, TCM4 at 11
    return 1 + 3 * (4 - trail);  // TCM3 at 1, TCM2 at 4, TCM1 at 7
  endfunction

  // Third trail byte: BEI/BIAE in [7:4], BDI in [3], STAT in [2:0] (SM: IAE in [2])
  localparam logic [3:0] BEI_BIAE = 4'b1011;
  typedef enum logic [2:0] {
    STAT_LTC    = 3'b000,
    STAT_NORMAL = 3'b001,
    STAT_IAE    = 3'b010,
    STAT_LCK    = 3'b101,
    STAT_OCI    = 3'b110,
    STAT_AIS    = 3'b111
  } stat_e;

  typedef enum logic [1:0] {
    MODE_OFF       = 2'd0,
    MODE_MONITOR   = 2'd1,
    MODE_TERMINATE = 2'd2
  } trail_mode_e;

  typedef enum logic [1:0] {
    MAINT_NONE = 2'd0,
    MAINT_AIS  = 2'd1,
    MAINT_LCK  = 2'd2,
    MAINT_OCI  = 2'd3
  } maint_e;

  localparam logic [7:0] PATTERN_AIS = 8'hFF;
  localparam logic [7:0] PATTERN_LCK = 8'h55;
  localparam logic [7:0] PATTERN_OCI = 8'h66;

  // SHARED RAM MAP
  // Byte address of a trail region is trail * 256, PSI and FTFL follow at 0x800.
  localparam int unsigned RAM_ADDR_W = 12;
  localparam int unsigned RAM_MACRO_WORDS = 512;
  localparam int unsigned RAM_MACROS_MAX = 6;
  localparam int unsigned RAM_READ_LATENCY = 2;  // granted cycle to rdata
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  localparam ram_addr_t RAM_TTI_EXPECTED = 12'h000;
  localparam ram_addr_t RAM_TTI_BANK_A = 12'h040;
  localparam ram_addr_t RAM_TTI_BANK_B = 12'h080;
  localparam ram_addr_t RAM_TTI_TX = 12'h0C0;
  localparam ram_addr_t RAM_PSI_RX = 12'h800;
  localparam ram_addr_t RAM_PSI_TX = 12'h900;
  localparam ram_addr_t RAM_FTFL_RX = 12'hA00;
  localparam ram_addr_t RAM_FTFL_TX = 12'hB00;

  function automatic ram_addr_t ram_tti_addr(input trail_t trail, input ram_addr_t region,
                                             input logic [5:0] index);
    return {1'b0, trail, 8'h00} | region | ram_addr_t'(index);
  endfunction

  // Macro m holds bytes m * 512 to m * 512 + 511. Macros 0 to 3 hold the trails,
  // 4 holds PSI and 5 holds FTFL.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit ram_macro_present(input bdo_cfg_t cfg, input int unsigned macro);
    if (macro == 0 || macro == 4) return 1'b1;
    if (macro == 5) return cfg.ftfl;
    return 2 * macro < int'(cfg.tcm_levels) + 2;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic      valid;
    logic      write;
    ram_addr_t addr;
    logic [7:0] wdata;
  } ram_req_t;

  typedef struct packed {
    logic       grant;  // same cycle as the request
    logic       rvalid;  // RAM_READ_LATENCY cycles after a granted read
    logic [7:0] rdata;
  } ram_rsp_t;

  // Counter RAM: address {bank, trail, far_end}, 25-bit saturating words
  localparam int unsigned CNT_W = 25;
  localparam int unsigned CNT_ADDR_W = 6;
  typedef logic [CNT_W-1:0] cnt_t;

  function automatic logic [CNT_ADDR_W-1:0] cnt_addr(input logic bank, input trail_t trail,
                                                     input logic far_end);
    return {1'b0, bank, trail, far_end};
  endfunction

  typedef struct packed {
    logic                  valid;
    logic [CNT_ADDR_W-2:0] index;  // {trail, far_end} of the latched bank
  } cnt_rd_req_t;

  typedef struct packed {
    logic valid;
    cnt_t data;
  } cnt_rd_rsp_t;

  // TOP-LEVEL PORT STRUCTS
  localparam int unsigned FEC_CORR_W = 8;
  localparam int unsigned GCC_CHANNELS = 3;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic  valid;
    word_t data;
  } line_rx_t;

  typedef struct packed {
    logic                  valid;
    logic [FEC_CORR_W-1:0] corrected;
    logic                  uncorrectable;
  } fec_sideband_t;

  typedef struct packed {
    logic  valid;
    word_t data;
    logic  sof;
    row_t  row;
    wir_t  word;
    logic  signal_fail;
  } client_rx_t;

  typedef struct packed {
    logic  valid;
    logic  sof;
    row_t  row;
    wir_t  word;
    mfas_t mfas;
  } client_tx_req_t;

  typedef struct packed {
    logic  valid;
    word_t data;
  } client_tx_rsp_t;

  typedef struct packed {
    logic  valid;
    word_t data;
    logic  sof;
  } line_tx_t;

  typedef struct packed {
    logic       valid;
    logic [7:0] data;
  } gcc_byte_t;

  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
    logic [2:0]            pprot;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // RECEIVE PATH
  typedef struct packed {
    logic   valid;
    word_t  data;  // rotated to lane 0 and descrambled
    fword_t fword;
    mfas_t  mfas;  // flywheel MFAS of the word's frame
    logic   oh_valid;  // frame is neither a candidate nor out of frame
    logic   in_mframe;
  } rx_word_t;

  typedef struct packed {
    logic oof;
    logic lof;
    logic oom;
    logic lom;
  } rx_align_t;

  // Service slots in row-group order
  typedef enum logic [3:0] {
    SLOT_SM    = 4'd0,
    SLOT_GCC0  = 4'd1,
    SLOT_TCM6  = 4'd2,
    SLOT_TCM5  = 4'd3,
    SLOT_TCM4  = 4'd4,
    SLOT_FTFL  = 4'd5,
    SLOT_TCM3  = 4'd6,
    SLOT_TCM2  = 4'd7,
    SLOT_TCM1  = 4'd8,
    SLOT_PM    = 4'd9,
    SLOT_PSI   = 4'd10,
    SLOT_APS   = 4'd11,
    SLOT_GCC12 = 4'd12
  } slot_id_e;

  localparam int unsigned SLOT_CYCLES = 4;  // channel slots

  // Every trail slot ends with two counter-RAM cycles left free, so a
  // register access (a read, or a read and a write) waits for at most one slot.
  localparam int unsigned TRAIL_SLOT_CYCLES = 12;  // trail slot with overhead
  localparam int unsigned PASS_SLOT_CYCLES = 8;  // pass or abandoned tail, no overhead

  typedef struct packed {
    logic       start;  // first cycle of the slot
    slot_id_e   id;
    logic       overhead;  // the row buffer holds this frame's bytes
    logic       accept;  // in frame and in multiframe, captures allowed
    logic       latch;  // the frame latches the one-second counters
    mfas_t      mfas;
    logic [7:0] bip;  // BIP-8 computed over frame N-2
  } slot_t;

  // TRAIL ENGINE
  typedef struct packed {
    logic tim;
    logic bdi;
    logic iae;  // SM IAE bit, TCM STAT 010
    logic biae;
    logic lck;
    logic oci;
    logic ais;
    logic ltc;
  } trail_defects_t;

  typedef struct packed {
    trail_mode_e mode;
    logic        tim_action;
    logic [2:0]  tx_stat;
  } trail_cfg_t;

  typedef struct packed {
    logic [11:0] lof_frames;
    logic [11:0] lom_frames;
    logic [3:0]  tti_persist;  // multiframes
    logic [3:0]  stat_persist;  // frames
    logic [3:0]  pt_persist;  // multiframes
    logic [3:0]  aps_persist;  // values of the level
    logic [3:0]  ftfl_persist;  // multiframes
  } persist_cfg_t;

  // Slot-held trail registers, kept in the counter RAM
  typedef enum logic [1:0] {
    TRAIL_REG_STICKY   = 2'd0,
    TRAIL_REG_MASK     = 2'd1,
    TRAIL_REG_TIM_MASK = 2'd2
  } trail_reg_e;

  typedef struct packed {
    logic       valid;  // held until done
    logic       write;
    trail_t     trail;
    trail_reg_e field;
    logic [7:0] bits;  // bits written; for the sticky field, the bits cleared
    logic [7:0] wdata;
  } trail_reg_req_t;

  typedef struct packed {
    logic       done;  // one cycle, at the commit or with the read data
    logic [7:0] rdata;
  } trail_reg_rsp_t;

  // Near-end violations of one receive frame, tagged with its MFAS
  typedef struct packed {
    logic   valid;
    trail_t trail;
    logic [3:0] violations;
    logic   overhead;
    mfas_t  mfas;
  } bwd_report_t;

  // Backward information offered to the transmitter, one per level
  typedef struct packed {
    logic [3:0] bei_biae;
    logic       bdi;
  } bwd_info_t;

  // CHANNELS
  typedef struct packed {
    logic [7:0] expected_pt;
    logic       ins_ftfl;
    logic       ins_aps;
    logic       ins_gcc1;
    logic       ins_gcc2;
    logic [7:0] gcc_idle;
    logic [2:0] aps_level;
    logic [31:0] aps_value;
  } chan_cfg_t;

  typedef struct packed {
    logic       plm;
    logic [7:0] accepted_pt;
    logic [7:0] ftfl_fwd;
    logic [7:0] ftfl_bwd;
    logic [MAX_TRAILS-1:0][31:0] aps;
    logic [GCC_CHANNELS-1:0][15:0] gcc_overflows;
    logic [GCC_CHANNELS-1:0][15:0] gcc_underruns;
  } chan_status_t;

  typedef struct packed {
    logic                  pt_change;
    logic                  ftfl_change;
    logic [MAX_TRAILS-1:0] aps_change;
    logic [GCC_CHANNELS-1:0] gcc_overflow;
    logic [GCC_CHANNELS-1:0] gcc_underrun;
  } chan_events_t;

  // Head of a transmit GCC FIFO, two bytes per frame and channel
  typedef struct packed {
    logic [1:0]      valid;
    logic [1:0][7:0] data;  // [0] leaves first
  } gcc_pair_t;

  // CONSEQUENT ACTIONS
  typedef struct packed {
    logic             ais;
    logic [MAX_TCM-1:0] tcm_remove;  // bit i is TCM(i + 1)
    logic             signal_fail;
  } client_action_t;

  // TRANSMITTER
  typedef struct packed {
    logic [3:0] client_latency;  // L, response cycles after the request
    maint_e     maint;
    logic       fec_pass;
    logic       sm_iae;
  } tx_cfg_t;

  typedef struct packed {
    logic missing_rsp;
    logic unexpected_rsp;
    logic latency_drop;  // words in flight dropped at a latency change
  } tx_events_t;

  // REGISTER BLOCK VIEW
  typedef struct packed {
    persist_cfg_t                      persist;
    trail_cfg_t [MAX_TRAILS-1:0]       trail;
    chan_cfg_t                         chan;
    tx_cfg_t                           tx;
  } bdo_ctrl_t;

  typedef struct packed {
    rx_align_t                        align;
    trail_defects_t [MAX_TRAILS-1:0]  raw;
    trail_defects_t [MAX_TRAILS-1:0]  correlated;
    client_action_t                   action;
    chan_status_t                     chan;
    logic [31:0]                      fec_corrected;  // latched
    logic [31:0]                      fec_uncorrectable;  // latched
    logic [3:0]                       tx_latency;  // client latency in use
  } bdo_status_t;

  typedef struct packed {
    chan_events_t chan;
    tx_events_t   tx;
    logic         counters_latched;
  } bdo_events_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

// Register addresses used by the testbench.

`ifndef BDO_TB_REGS_SVH
`define BDO_TB_REGS_SVH

typedef logic [APB_ADDR_W-1:0] reg_addr_t;

localparam reg_addr_t REG_ID = 16'h0000;
localparam reg_addr_t REG_BUILD = 16'h0004;
localparam reg_addr_t REG_ALIGN_CTRL = 16'h0100;
localparam reg_addr_t REG_PERSIST_CTRL = 16'h0104;
localparam reg_addr_t REG_TX_CTRL = 16'h0108;
localparam reg_addr_t REG_PT_CTRL = 16'h010C;
localparam reg_addr_t REG_TRAIL_CTRL = 16'h0200;  // + 4t
localparam reg_addr_t REG_TIM_MASK = 16'h0240;  // + 4t
localparam reg_addr_t REG_ALIGN_STATUS = 16'h0300;
localparam reg_addr_t REG_ACTION_STATUS = 16'h0304;
localparam reg_addr_t REG_EVENT_STICKY = 16'h050C;
localparam reg_addr_t REG_DEFECT_STICKY = 16'h0540;  // + 4t
localparam reg_addr_t REG_DEFECT_MASK = 16'h05C0;  // + 4t
localparam reg_addr_t REG_IRQ_SUMMARY = 16'h0600;
localparam reg_addr_t REG_FEC_CORRECTED = 16'h0700;
localparam reg_addr_t REG_FEC_UNCORRECTABLE = 16'h0704;
localparam reg_addr_t REG_NEAR_END_COUNT = 16'h0800;  // + 8t
localparam reg_addr_t REG_FAR_END_COUNT = 16'h0804;  // + 8t
localparam reg_addr_t REG_RAM_WINDOW = 16'h1000;

localparam logic [31:0] ID_VALUE = 32'hBD00_0101;
localparam logic [7:0] EXPECTED_PT_RESET = 8'h07;
localparam int unsigned CLIENT_LATENCY_RESET = 0;
localparam int unsigned CLIENT_LATENCY_TB = 4;

// APB wait bounds, in access-phase cycles with PREADY low
localparam int unsigned REGISTER_WAIT = 2;
localparam int unsigned RAM_CLEAR_CYCLES = 512;  // longest walk of any build

// The byte-RAM regions of a build are packed two to a 128-word register
// file, and an odd last region takes a 512-word macro, which sets the walk.
function automatic int unsigned ram_clear_cycles(input bdo_cfg_t cfg);
  int unsigned regions = 0;
  for (int region = 0; region < RAM_MACROS_MAX; region++)
    if (ram_macro_present(cfg, region)) regions++;
  return (regions % 2 == 1) ? 512 : 128;
endfunction
localparam int unsigned SLOT_HELD_WAIT_MIN = 4;  // TIM_MASK, DEFECT_STICKY, DEFECT_MASK
localparam int unsigned SLOT_HELD_WAIT_MAX = 15;
localparam int unsigned COUNTER_WAIT_MIN = 4;
localparam int unsigned COUNTER_WAIT_MAX = 14;  // outside a latching frame or pass
localparam int unsigned TRAIL_ENGINE_RESET_WAIT_MAX = 66;  // either kind, first cycle after reset
localparam int unsigned SLOT_HELD_READ_WAIT_MAX = 14;
localparam int unsigned RAM_WRITE_WAIT_MIN = 6;
localparam int unsigned RAM_WRITE_WAIT_MAX = 14;
localparam int unsigned RAM_READ_WAIT_MIN = 8;
localparam int unsigned RAM_READ_WAIT_MAX = 16;
localparam longint COUNTER_WALK_LAST_CYCLE = 63;  // cycles counted from cycle 0 after reset
localparam longint COUNTER_WALK_DONE_CYCLE = 66;  // completion of an access started earlier

// Counter reads are passed to the trail engine in the third access cycle. A
// read held by a latch is served like a new request at the latch's end.
localparam longint COUNTER_AFTER_LATCH_CYCLES = longint'(COUNTER_WAIT_MAX) - 2;

typedef enum int {
  APB_REGISTER,  // also every access that returns PSLVERR
  APB_RAM_READ,
  APB_RAM_WRITE,
  APB_COUNTER_READ,
  APB_SLOT_HELD_READ,
  APB_SLOT_HELD_WRITE
} apb_access_e;

function automatic apb_access_e apb_access_kind(input logic [APB_ADDR_W-1:0] address,
                                                input bit write, input bit slave_error);
  int unsigned word = int'(address & ~APB_ADDR_W'(3));
  bit slot_held = (word >= REG_TIM_MASK && word < REG_TIM_MASK + 4 * MAX_TRAILS) ||
                  (word >= REG_DEFECT_STICKY && word < REG_DEFECT_STICKY + 4 * MAX_TRAILS) ||
                  (word >= REG_DEFECT_MASK && word < REG_DEFECT_MASK + 4 * MAX_TRAILS);
  if (slave_error) return APB_REGISTER;
  if (word >= REG_RAM_WINDOW && word < REG_RAM_WINDOW + RAM_MACROS_MAX * RAM_MACRO_WORDS)
    return write ? APB_RAM_WRITE : APB_RAM_READ;
  if (word >= REG_NEAR_END_COUNT && word < REG_NEAR_END_COUNT + 8 * MAX_TRAILS && !write)
    return APB_COUNTER_READ;
  if (slot_held) return write ? APB_SLOT_HELD_WRITE : APB_SLOT_HELD_READ;
  return APB_REGISTER;
endfunction

function automatic string apb_access_name(input apb_access_e kind);
  case (kind)
    APB_RAM_READ: return "RAM-window read";
    APB_RAM_WRITE: return "RAM-window write";
    APB_COUNTER_READ: return "counter read";
    APB_SLOT_HELD_READ: return "slot-held register read";
    APB_SLOT_HELD_WRITE: return "slot-held register write";
    default: return "register access";
  endcase
endfunction

function automatic int unsigned apb_wait_min(input apb_access_e kind);
  case (kind)
    APB_RAM_READ: return RAM_READ_WAIT_MIN;
    APB_RAM_WRITE: return RAM_WRITE_WAIT_MIN;
    APB_COUNTER_READ: return COUNTER_WAIT_MIN;
    APB_SLOT_HELD_READ, APB_SLOT_HELD_WRITE: return SLOT_HELD_WAIT_MIN;
    default: return REGISTER_WAIT;
  endcase
endfunction

// Bounds once the walks after reset and the work they held up are over. The
// table gives ranges whose end depends on engine traffic that the testbench
// does not follow, so the largest figure is the bound.
function automatic int unsigned apb_wait_max(input apb_access_e kind);
  case (kind)
    APB_RAM_READ: return RAM_READ_WAIT_MAX;
    APB_RAM_WRITE: return RAM_WRITE_WAIT_MAX;
    APB_COUNTER_READ: return COUNTER_WAIT_MAX;
    APB_SLOT_HELD_READ: return SLOT_HELD_READ_WAIT_MAX;
    APB_SLOT_HELD_WRITE: return SLOT_HELD_WAIT_MAX;
    default: return REGISTER_WAIT;
  endcase
endfunction

// Cycle after reset by which every RAM-window access has completed, when it
// started early enough for the refills held up by the clear walk to matter
function automatic longint ram_window_done_after_reset(input bdo_cfg_t cfg, input bit write);
  if (cfg == BDO_CFG_DEFAULT) return write ? 137 : 139;
  if (cfg == BDO_CFG_SMPM_TCM) return write ? 537 : 539;
  if (cfg == BDO_CFG_SMPM) return write ? 133 : 135;
  $fatal(1, "no APB wait bound after reset for build %p", cfg);
  return 0;
endfunction

// Latest completion cycle of an access whose access phase starts in cycle
// start, both counted from cycle 0 after reset. Counter reads held by a
// one-second latch get a later bound from the monitor that sees the latch.
function automatic longint apb_complete_by(input bdo_cfg_t cfg, input apb_access_e kind,
                                           input longint start);
  longint normal = start + longint'(apb_wait_max(kind));
  longint after_reset;
  case (kind)
    APB_RAM_READ, APB_RAM_WRITE: begin
      after_reset = ram_window_done_after_reset(cfg, kind == APB_RAM_WRITE);
      return (normal > after_reset) ? normal : after_reset;
    end
    APB_COUNTER_READ, APB_SLOT_HELD_READ, APB_SLOT_HELD_WRITE:
    return (start < COUNTER_WALK_LAST_CYCLE) ? COUNTER_WALK_DONE_CYCLE : normal;
    default: return normal;
  endcase
endfunction

`endif

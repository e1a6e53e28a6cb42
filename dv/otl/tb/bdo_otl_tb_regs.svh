// Register offsets and fields of the OTL slave, as include/bdo_otl_regs.h gives them.

typedef logic [APB_ADDR_W-1:0] otl_reg_addr_t;

localparam otl_reg_addr_t OTL_REG_ID = 16'h0000;
localparam otl_reg_addr_t OTL_REG_BUILD = 16'h0004;
localparam otl_reg_addr_t OTL_REG_FRAME_CTRL = 16'h0100;
localparam otl_reg_addr_t OTL_REG_LANE_CTRL = 16'h0104;
localparam otl_reg_addr_t OTL_REG_ALIGN_CTRL = 16'h0108;
localparam otl_reg_addr_t OTL_REG_LLM_CTRL = 16'h010C;
localparam otl_reg_addr_t OTL_REG_TX_CTRL = 16'h0110;
localparam otl_reg_addr_t OTL_REG_BLOCK_STATUS = 16'h0200;
localparam otl_reg_addr_t OTL_REG_LANE_STATUS = 16'h0280;  // + 4 x position
localparam otl_reg_addr_t OTL_REG_LANE_SKEW = 16'h0300;  // + 4 x position
localparam otl_reg_addr_t OTL_REG_BLOCK_STICKY = 16'h0400;
localparam otl_reg_addr_t OTL_REG_BLOCK_MASK = 16'h0480;
localparam otl_reg_addr_t OTL_REG_LANE_STICKY = 16'h0500;  // + 4 x position
localparam otl_reg_addr_t OTL_REG_LANE_MASK = 16'h0580;
localparam otl_reg_addr_t OTL_REG_IRQ_SUMMARY = 16'h0600;
localparam otl_reg_addr_t OTL_REG_FAS_COUNT = 16'h0800;  // + 4 x position
localparam otl_reg_addr_t OTL_REG_LLM_COUNT = 16'h0880;  // + 4 x position
localparam otl_reg_addr_t OTL_REG_MFAS_COUNT = 16'h0900;  // + 4 x position

localparam logic [31:0] OTL_ID_VALUE = 32'hBD01_0101;

// BLOCK_STATUS, BLOCK_STICKY and BLOCK_MASK bits
localparam int unsigned OTL_BLOCK_ALIGNED = 0;
localparam int unsigned OTL_BLOCK_OOL = 1;
localparam int unsigned OTL_BLOCK_LOL = 2;
localparam int unsigned OTL_BLOCK_HIGH_SKEW = 3;
localparam int unsigned OTL_BLOCK_TX_MISSING = 8;
localparam int unsigned OTL_BLOCK_TX_UNEXPECTED = 9;
localparam int unsigned OTL_BLOCK_TX_SOF_ERROR = 10;
localparam int unsigned OTL_BLOCK_COUNTERS_LATCHED = 16;

// LANE_STATUS, LANE_STICKY and LANE_MASK bits
localparam int unsigned OTL_LANE_OOF = 0;
localparam int unsigned OTL_LANE_LOF = 1;
localparam int unsigned OTL_LANE_OOR = 2;
localparam int unsigned OTL_LANE_LOR = 3;
localparam int unsigned OTL_LANE_OOLLM = 4;
localparam int unsigned OTL_LANE_OOMFAS = 5;
localparam int unsigned OTL_LANE_IF = 7;
localparam int unsigned OTL_LANE_NUMBER_LSB = 8;
localparam int unsigned OTL_LANE_NUMBER_VALID = 15;

// APB wait bounds, in access-phase cycles with PREADY low
localparam int unsigned OTL_REGISTER_WAIT = 2;
localparam int unsigned OTL_COUNTER_WAIT = 4;

function automatic otl_reg_addr_t otl_position_reg(input otl_reg_addr_t base, input int position);
  return base + otl_reg_addr_t'(4 * position);
endfunction

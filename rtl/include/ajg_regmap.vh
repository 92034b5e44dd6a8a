// Ajuga-DPU register offsets and fields, included inside module bodies

// Each unit uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */

// REGISTER OFFSETS
localparam [11:0] AJG_REG_ID = 12'h000;
localparam [11:0] AJG_REG_CAPS = 12'h004;
localparam [11:0] AJG_REG_CTRL = 12'h008;
localparam [11:0] AJG_REG_COMMIT = 12'h00C;
localparam [11:0] AJG_REG_STATUS = 12'h010;
localparam [11:0] AJG_REG_INT_STATUS = 12'h014;
localparam [11:0] AJG_REG_INT_ENABLE = 12'h018;
localparam [11:0] AJG_REG_ERR_INFO = 12'h01C;
localparam [11:0] AJG_REG_ERR_ADDR_LO = 12'h020;
localparam [11:0] AJG_REG_ERR_ADDR_HI = 12'h024;
localparam [11:0] AJG_REG_FRAME_CRC = 12'h028;
localparam [11:0] AJG_REG_UNDERFLOW_COUNT = 12'h02C;
localparam [11:0] AJG_REG_MIN_SLACK = 12'h030;
localparam [11:0] AJG_REG_FIRST_SLACK = 12'h034;
localparam [11:0] AJG_REG_FRAME_COUNT = 12'h038;
localparam [11:0] AJG_REG_SRC0_BASE_LO = 12'h040;
localparam [11:0] AJG_REG_SRC0_BASE_HI = 12'h044;
localparam [11:0] AJG_REG_SRC1_BASE_LO = 12'h048;
localparam [11:0] AJG_REG_SRC1_BASE_HI = 12'h04C;
localparam [11:0] AJG_REG_PLANE1_OFFSET = 12'h050;
localparam [11:0] AJG_REG_PITCH = 12'h054;
localparam [11:0] AJG_REG_FMT = 12'h058;
localparam [11:0] AJG_REG_LAYOUT = 12'h05C;
localparam [11:0] AJG_REG_ROT = 12'h060;
localparam [11:0] AJG_REG_CSC_MODE = 12'h064;
localparam [11:0] AJG_REG_SRC_X = 12'h068;
localparam [11:0] AJG_REG_SRC_Y = 12'h06C;
localparam [11:0] AJG_REG_SRC_W = 12'h070;
localparam [11:0] AJG_REG_SRC_H = 12'h074;
localparam [11:0] AJG_REG_WIN_X = 12'h078;
localparam [11:0] AJG_REG_WIN_Y = 12'h07C;
localparam [11:0] AJG_REG_H_TOTAL = 12'h080;
localparam [11:0] AJG_REG_H_ACTIVE_START = 12'h084;
localparam [11:0] AJG_REG_H_ACTIVE = 12'h088;
localparam [11:0] AJG_REG_V_TOTAL = 12'h08C;
localparam [11:0] AJG_REG_V_ACTIVE_START = 12'h090;
localparam [11:0] AJG_REG_V_ACTIVE = 12'h094;
localparam [11:0] AJG_REG_CADENCE_NUM = 12'h098;
localparam [11:0] AJG_REG_CADENCE_DEN = 12'h09C;
localparam [11:0] AJG_REG_PREFETCH_LINE = 12'h0A0;
localparam [11:0] AJG_REG_LATCH_LINE = 12'h0A4;
localparam [11:0] AJG_REG_BG_COLOR = 12'h0A8;
localparam [11:0] AJG_REG_FILL_COLOR = 12'h0AC;
localparam [11:0] AJG_REG_QOS_LEVEL = 12'h0B0;
localparam [11:0] AJG_REG_QOS_WM = 12'h0B4;
localparam [11:0] AJG_REG_COLOR_CTRL = 12'h0C0;
localparam [11:0] AJG_REG_COLOR_TABLE = 12'h0C4;
localparam [11:0] AJG_REG_COLOR_INDEX = 12'h0C8;
localparam [11:0] AJG_REG_COLOR_DATA = 12'h0CC;
localparam [11:0] AJG_REG_COLOR_DATA_B = 12'h0D0;
localparam [11:0] AJG_REG_SHIFT = 12'h0D4;
localparam [11:0] AJG_REG_SHIFT_CTRL = 12'h0D8;
localparam [11:0] AJG_REG_SHIFT_STATUS = 12'h0DC;
localparam [11:0] AJG_REG_OVL_CTRL = 12'h0E0;
localparam [11:0] AJG_REG_OVL_BASE_LO = 12'h0E4;
localparam [11:0] AJG_REG_OVL_BASE_HI = 12'h0E8;
localparam [11:0] AJG_REG_OVL_PITCH = 12'h0EC;
localparam [11:0] AJG_REG_OVL_FMT = 12'h0F0;
localparam [11:0] AJG_REG_OVL_LAYOUT = 12'h0F4;
localparam [11:0] AJG_REG_OVL_SRC_X = 12'h0F8;
localparam [11:0] AJG_REG_OVL_SRC_Y = 12'h0FC;
localparam [11:0] AJG_REG_OVL_X = 12'h100;
localparam [11:0] AJG_REG_OVL_Y = 12'h104;
localparam [11:0] AJG_REG_OVL_W = 12'h108;
localparam [11:0] AJG_REG_OVL_H = 12'h10C;
localparam [11:0] AJG_REG_HDR0_BASE_LO = 12'h110;
localparam [11:0] AJG_REG_HDR0_BASE_HI = 12'h114;
localparam [11:0] AJG_REG_HDR1_BASE_LO = 12'h118;
localparam [11:0] AJG_REG_HDR1_BASE_HI = 12'h11C;
localparam [11:0] AJG_REG_HDR_PITCH = 12'h120;
localparam [11:0] AJG_REG_OVL_HDR_BASE_LO = 12'h124;
localparam [11:0] AJG_REG_OVL_HDR_BASE_HI = 12'h128;
localparam [11:0] AJG_REG_OVL_HDR_PITCH = 12'h12C;

// ID AND VERSION
localparam [15:0] AJG_ID_MAGIC = 16'h414A;
localparam [15:0] AJG_ID_VERSION = 16'h0100;

// CTRL FIELDS
localparam AJG_CTRL_ENABLE = 0;
localparam AJG_CTRL_BUF_SEL = 1;
localparam AJG_CTRL_LOCK_LSB = 4;
localparam AJG_CTRL_LOCK_MSB = 5;

// STATUS FIELDS
localparam AJG_STATUS_ACTIVE_BUF = 0;
localparam AJG_STATUS_COMMIT_PENDING = 1;
localparam AJG_STATUS_COMMIT_REJECT = 2;
localparam AJG_STATUS_IDLE = 3;
localparam AJG_STATUS_LOCKED = 4;
localparam AJG_STATUS_FRAME_FAILED = 5;
localparam AJG_STATUS_RUNNING = 6;
localparam AJG_STATUS_CAUSE_LSB = 16;
localparam AJG_STATUS_CAUSE_MSB = 31;

// COMMIT CHECK CAUSES, bit positions within STATUS.REJECT_CAUSE
localparam AJG_CHECK_OUT_W = 0;
localparam AJG_CHECK_OUT_H = 1;
localparam AJG_CHECK_WINDOW = 2;
localparam AJG_CHECK_LINES = 3;
localparam AJG_CHECK_TIMING = 4;
localparam AJG_CHECK_CODES = 5;
localparam AJG_CHECK_ALIGN = 6;
localparam AJG_CHECK_LOCK = 7;
localparam AJG_CHECK_OUT_H_MAX = 8;
localparam AJG_CHECK_SHIFT_MAX = 9;
localparam AJG_CHECK_SHIFT_LEAD = 10;
localparam AJG_CHECK_OVL_RECT = 11;
localparam AJG_CHECK_OVL_FMT = 12;
localparam AJG_CHECK_OVL_ALIGN = 13;
localparam AJG_CHECK_OVL_SRC = 14;
localparam AJG_CHECK_OVL_LEAD = 15;
localparam AJG_CHECKS = 16;

// INTERRUPT BITS
localparam AJG_INT_FRAME_END = 0;
localparam AJG_INT_LATCHED = 1;
localparam AJG_INT_COMMIT_REJECT = 2;
localparam AJG_INT_UNDERFLOW = 3;
localparam AJG_INT_AXI_ERROR = 4;
localparam AJG_INT_LOCK_LOST = 5;
localparam AJG_INT_IDLE = 6;
localparam AJG_INT_DECODE_ERROR = 7;
localparam AJG_INTS = 8;

// ERR_INFO FIELDS
localparam AJG_ERR_RESP_LSB = 0;
localparam AJG_ERR_RESP_MSB = 1;
localparam AJG_ERR_BAND_LSB = 8;
localparam AJG_ERR_BAND_MSB = 15;
localparam AJG_ERR_OLD_FRAME = 16;
localparam AJG_ERR_LAYER = 17;
localparam AJG_ERR_CAUSE_LSB = 18;
localparam AJG_ERR_CAUSE_MSB = 19;
localparam AJG_ERR_VALID = 31;

// ROT FIELDS
localparam AJG_ROT_LSB = 0;
localparam AJG_ROT_MSB = 1;
localparam AJG_ROT_MIRROR = 4;

// QOS FIELDS
localparam AJG_QOS_LEVEL0_LSB = 0;
localparam AJG_QOS_LEVEL1_LSB = 4;
localparam AJG_QOS_LEVEL2_LSB = 8;
localparam AJG_QOS_WM1_LSB = 0;
localparam AJG_QOS_WM2_LSB = 8;
// COLOR_CTRL FIELDS
localparam AJG_COLOR_DG_EN = 0;
localparam AJG_COLOR_RG_EN = 1;
localparam AJG_COLOR_LUT_EN = 2;
localparam AJG_COLOR_SET = 4;

// COLOR_TABLE FIELDS
localparam AJG_COLOR_TABLE_LSB = 0;
localparam AJG_COLOR_TABLE_MSB = 2;
localparam AJG_COLOR_TABLE_SET = 8;

// COLOR_INDEX AND COLOR_DATA FIELDS
localparam AJG_COLOR_INDEX_R_LSB = 0;
localparam AJG_COLOR_INDEX_G_LSB = 8;
localparam AJG_COLOR_INDEX_B_LSB = 16;
localparam AJG_COLOR_DATA_R_LSB = 0;
localparam AJG_COLOR_DATA_G_LSB = 16;

// SHIFT FIELDS
localparam AJG_SHIFT_DX_LSB = 0;
localparam AJG_SHIFT_DY_LSB = 16;
localparam AJG_SHIFT_CTRL_EN = 0;
localparam AJG_SHIFT_CTRL_MAX_LSB = 16;
localparam AJG_SHIFT_CTRL_MAX_MSB = 28;
// CAPS AND OVL_CTRL FIELDS
localparam AJG_CAPS_OVERLAY = 16;
localparam AJG_OVL_CTRL_EN = 0;
localparam AJG_OVL_CTRL_PREMULT = 1;
localparam AJG_OVL_CTRL_ALPHA_LSB = 8;
localparam AJG_OVL_CTRL_ALPHA_MSB = 15;
/* verilator lint_on UNUSEDPARAM */

// Ajuga-DPU shared constants, included inside module bodies

// Each unit uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */

// FIELD WIDTHS
localparam AJG_ADDR_W = 40;  // AXI byte address
localparam AJG_COORD_W = 13;  // pixel and line coordinates
localparam AJG_CAD_W = 16;  // cadence numerator and denominator
localparam AJG_PITCH_W = 16;
localparam AJG_OFFSET_W = 32;  // plane 1 offset
localparam AJG_BAND_W = 8;  // band index within a frame
localparam AJG_GROUP_W = 9;  // source coordinate / 16
localparam AJG_COLOR_W = 30;  // 10:10:10 RGB
localparam AJG_QOS_W = 4;
localparam AJG_WM_W = 8;
localparam AJG_SLACK_W = 16;
localparam AJG_LEN_W = 3;  // beats minus one, at most 8 beats
localparam AJG_BEAT_W = 256;
localparam AJG_WORD_W = 32;  // transpose buffer word
localparam AJG_SUBBANKS = 8;
localparam AJG_BANK_LINES = 16;
localparam AJG_AXI_ID_W = 3;
localparam AJG_TAG_W = 6;  // {id, slot}
localparam AJG_CNT_W = 13;  // outstanding beats of one bank
localparam AJG_MAX_OUT_H = 4080;  // the last band index fits AJG_BAND_W
localparam AJG_CHROMA_LINES = 10;  // chroma lines of a band in the bank
localparam AJG_SHIFT_W = 16;  // SHIFT component, signed source pixels
localparam AJG_BANK_SHIFT_W = 14;  // clamped shift of a band, signed
localparam AJG_SHIFT_LEAD = 32;  // prefetch lead in lines with SHIFT_EN
localparam AJG_OVL_LEAD = 32;  // prefetch lead in lines with OVL_EN
localparam AJG_OVL_SHIFT_W = 15;  // overlay source minus its base-layer position, signed
localparam AJG_ALPHA_W = 10;  // widened overlay alpha
localparam AJG_PLANE_ALPHA_W = 8;
localparam AJG_WEIGHT_W = 17;  // blend weight, 0 to 65,536

// PIPELINE CONSTANTS
localparam AJG_D = 37;  // DE to pixel output, every mode and build
localparam AJG_L = 16;  // band deadline lead before the first window slot
localparam AJG_TRD_LAT = 4;  // DE to trd output
localparam AJG_CVT_LAT = 8;  // trd output to cvt output
localparam AJG_CLR_LAT = 21;  // cvt output to clr output, blend included
localparam AJG_OUT_LAT = AJG_D - AJG_TRD_LAT - AJG_CVT_LAT - AJG_CLR_LAT;
localparam AJG_TBUF_RD_LAT = 2;  // read enable to read data
localparam AJG_LOCK_DELAY = 4;  // lock pulse to frame start
localparam AJG_MIN_H_TOTAL = 128;

// PIXEL FORMATS
localparam [2:0] AJG_FMT_RGB565 = 3'd0;
localparam [2:0] AJG_FMT_ARGB8888 = 3'd1;
localparam [2:0] AJG_FMT_ARGB2101010 = 3'd2;
localparam [2:0] AJG_FMT_NV12 = 3'd3;
localparam [2:0] AJG_FMT_P010 = 3'd4;

// LAYOUTS
// Units see a tiled flag, which TILE32 and TILE32C share, and a compressed
// flag. The register codes are two bits wide.
localparam AJG_LAYOUT_LINEAR = 1'b0;
localparam AJG_LAYOUT_TILE32 = 1'b1;
localparam [1:0] AJG_LAYOUT_CODE_LINEAR = 2'd0;
localparam [1:0] AJG_LAYOUT_CODE_TILE32 = 2'd1;
localparam [1:0] AJG_LAYOUT_CODE_TILE32C = 2'd2;

// COMPRESSED BLOCKS
localparam AJG_CODE_W = 4;  // header code of a block
localparam [3:0] AJG_CODE_RAW = 4'd7;  // codes 0 to 6: code + 1 beats; 8 to 15 reserved
localparam AJG_BLOCK_BEATS = 8;  // scatter beats of every block
localparam AJG_BLOCK_HDR_BITS = 48;  // bases and widths at the start of a compressed block
localparam AJG_HDR_RECORD_BYTES = 8;  // header record of one tile
localparam AJG_HDR_ALIGN_LOG2 = 5;  // header base and pitch, multiples of 32
// ERR_INFO.CAUSE
localparam [1:0] AJG_CAUSE_AXI = 2'd0;  // error response on a payload read
localparam [1:0] AJG_CAUSE_HEADER = 2'd1;  // error response on a header read
localparam [1:0] AJG_CAUSE_RESERVED = 2'd2;  // reserved header code
localparam [1:0] AJG_CAUSE_FIT = 2'd3;  // bases and widths do not fit the coded length
// LAYERS
localparam AJG_LAYER_BASE = 1'b0;
localparam AJG_LAYER_OVERLAY = 1'b1;

// ROTATIONS
localparam [1:0] AJG_ROT_0 = 2'd0;
localparam [1:0] AJG_ROT_90 = 2'd1;
localparam [1:0] AJG_ROT_180 = 2'd2;
localparam [1:0] AJG_ROT_270 = 2'd3;

// COLOR MATRICES
localparam [1:0] AJG_CSC_709_LIMITED = 2'd0;
localparam [1:0] AJG_CSC_709_FULL = 2'd1;
localparam [1:0] AJG_CSC_2020_LIMITED = 2'd2;
localparam [1:0] AJG_CSC_2020_FULL = 2'd3;

// COLOR PIPELINE
localparam AJG_DG_POINT_W = 17;  // degamma point
localparam AJG_RG_POINT_W = 13;  // regamma point
localparam AJG_LIN_W = 16;  // linear light
localparam AJG_GAMMA_W = 12;  // regamma output and 3D LUT input
localparam AJG_LUT_COMP_W = 13;  // one component of a 3D LUT entry
localparam AJG_LUT_ENTRY_W = 3 * AJG_LUT_COMP_W;
localparam AJG_DG_POINTS = 113;
localparam AJG_RG_POINTS = 209;
localparam AJG_LUT_NODES = 17;  // along each axis
localparam AJG_TBL_SEL_W = 3;
localparam AJG_TBL_INDEX_W = 15;  // {B, G, R} nodes of 5 bits, or a curve point
localparam AJG_CLR_DG_READ = 1;  // clr input to the degamma RAM read
localparam AJG_CLR_BLEND = 5;  // clr input to the first blend stage
localparam AJG_CLR_BLEND_LAT = 3;  // blend stages, in every mode and build
localparam AJG_CLR_RG_READ = 9;  // clr input to the regamma RAM read
localparam AJG_CLR_LUT_READ = 14;  // clr input to the 3D LUT RAM read
localparam [30:0] AJG_BLEND_K = 31'd1079006293;  // 2^48 / (1023 * 255), rounded
localparam AJG_BLEND_K_SHIFT = 32;
localparam AJG_UNPREMULT_SHIFT = 19;  // reciprocal table scale

// COLOR TABLES
localparam [2:0] AJG_TBL_DG_R = 3'd0;
localparam [2:0] AJG_TBL_DG_G = 3'd1;
localparam [2:0] AJG_TBL_DG_B = 3'd2;
localparam [2:0] AJG_TBL_RG_R = 3'd3;
localparam [2:0] AJG_TBL_RG_G = 3'd4;
localparam [2:0] AJG_TBL_RG_B = 3'd5;
localparam [2:0] AJG_TBL_LUT = 3'd6;

// FRAME LOCK MODES
localparam [1:0] AJG_LOCK_OFF = 2'd0;
localparam [1:0] AJG_LOCK_MASTER = 2'd1;
localparam [1:0] AJG_LOCK_SLAVE = 2'd2;

// AXI
localparam [1:0] AJG_RESP_OKAY = 2'b00;
localparam [1:0] AJG_RESP_SLVERR = 2'b10;
localparam [1:0] AJG_RESP_DECERR = 2'b11;
localparam [2:0] AJG_ARSIZE_32B = 3'b101;
localparam [1:0] AJG_BURST_INCR = 2'b01;
localparam [3:0] AJG_ARCACHE = 4'b0011;

// BANK STATES
localparam [1:0] AJG_BANK_FREE = 2'd0;
localparam [1:0] AJG_BANK_FILL = 2'd1;
localparam [1:0] AJG_BANK_FULL = 2'd2;
localparam [1:0] AJG_BANK_READ = 2'd3;
/* verilator lint_on UNUSEDPARAM */

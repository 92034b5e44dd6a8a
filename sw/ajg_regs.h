#ifndef AJG_REGS_H
#define AJG_REGS_H

/* REGISTER OFFSETS */
#define AJG_REG_ID              0x000u
#define AJG_REG_CAPS            0x004u
#define AJG_REG_CTRL            0x008u
#define AJG_REG_COMMIT          0x00Cu
#define AJG_REG_STATUS          0x010u
#define AJG_REG_INT_STATUS      0x014u
#define AJG_REG_INT_ENABLE      0x018u
#define AJG_REG_ERR_INFO        0x01Cu
#define AJG_REG_ERR_ADDR_LO     0x020u
#define AJG_REG_ERR_ADDR_HI     0x024u
#define AJG_REG_FRAME_CRC       0x028u
#define AJG_REG_UNDERFLOW_COUNT 0x02Cu
#define AJG_REG_MIN_SLACK       0x030u
#define AJG_REG_FIRST_SLACK     0x034u
#define AJG_REG_FRAME_COUNT     0x038u
#define AJG_REG_SRC0_BASE_LO    0x040u
#define AJG_REG_SRC0_BASE_HI    0x044u
#define AJG_REG_SRC1_BASE_LO    0x048u
#define AJG_REG_SRC1_BASE_HI    0x04Cu
#define AJG_REG_PLANE1_OFFSET   0x050u
#define AJG_REG_PITCH           0x054u
#define AJG_REG_FMT             0x058u
#define AJG_REG_LAYOUT          0x05Cu
#define AJG_REG_ROT             0x060u
#define AJG_REG_CSC_MODE        0x064u
#define AJG_REG_SRC_X           0x068u
#define AJG_REG_SRC_Y           0x06Cu
#define AJG_REG_SRC_W           0x070u
#define AJG_REG_SRC_H           0x074u
#define AJG_REG_WIN_X           0x078u
#define AJG_REG_WIN_Y           0x07Cu
#define AJG_REG_H_TOTAL         0x080u
#define AJG_REG_H_ACTIVE_START  0x084u
#define AJG_REG_H_ACTIVE        0x088u
#define AJG_REG_V_TOTAL         0x08Cu
#define AJG_REG_V_ACTIVE_START  0x090u
#define AJG_REG_V_ACTIVE        0x094u
#define AJG_REG_CADENCE_NUM     0x098u
#define AJG_REG_CADENCE_DEN     0x09Cu
#define AJG_REG_PREFETCH_LINE   0x0A0u
#define AJG_REG_LATCH_LINE      0x0A4u
#define AJG_REG_BG_COLOR        0x0A8u
#define AJG_REG_FILL_COLOR      0x0ACu
#define AJG_REG_QOS_LEVEL       0x0B0u
#define AJG_REG_QOS_WM          0x0B4u
#define AJG_REG_COLOR_CTRL      0x0C0u
#define AJG_REG_COLOR_TABLE     0x0C4u
#define AJG_REG_COLOR_INDEX     0x0C8u
#define AJG_REG_COLOR_DATA      0x0CCu
#define AJG_REG_COLOR_DATA_B    0x0D0u
#define AJG_REG_SHIFT           0x0D4u
#define AJG_REG_SHIFT_CTRL      0x0D8u
#define AJG_REG_SHIFT_STATUS    0x0DCu
#define AJG_REG_OVL_CTRL        0x0E0u
#define AJG_REG_OVL_BASE_LO     0x0E4u
#define AJG_REG_OVL_BASE_HI     0x0E8u
#define AJG_REG_OVL_PITCH       0x0ECu
#define AJG_REG_OVL_FMT         0x0F0u
#define AJG_REG_OVL_LAYOUT      0x0F4u
#define AJG_REG_OVL_SRC_X       0x0F8u
#define AJG_REG_OVL_SRC_Y       0x0FCu
#define AJG_REG_OVL_X           0x100u
#define AJG_REG_OVL_Y           0x104u
#define AJG_REG_OVL_W           0x108u
#define AJG_REG_OVL_H           0x10Cu
#define AJG_REG_HDR0_BASE_LO    0x110u
#define AJG_REG_HDR0_BASE_HI    0x114u
#define AJG_REG_HDR1_BASE_LO    0x118u
#define AJG_REG_HDR1_BASE_HI    0x11Cu
#define AJG_REG_HDR_PITCH       0x120u
#define AJG_REG_OVL_HDR_BASE_LO 0x124u
#define AJG_REG_OVL_HDR_BASE_HI 0x128u
#define AJG_REG_OVL_HDR_PITCH   0x12Cu
#define AJG_REG_SPAN            0x130u  /* first offset past the map */

/* ID */
#define AJG_ID_MAGIC_SHIFT   16
#define AJG_ID_MAGIC_MASK    0xFFFF0000u
#define AJG_ID_MAGIC         0x414Au
#define AJG_ID_VERSION_SHIFT 0
#define AJG_ID_VERSION_MASK  0x0000FFFFu
#define AJG_ID_VERSION       0x0100u

/* CAPS */
#define AJG_CAPS_MAX_LINE_SHIFT 0
#define AJG_CAPS_MAX_LINE_MASK  0x0000FFFFu
#define AJG_CAPS_OVERLAY        0x00010000u

/* CTRL */
#define AJG_CTRL_ENABLE_SHIFT    0
#define AJG_CTRL_ENABLE          0x00000001u
#define AJG_CTRL_BUF_SEL_SHIFT   1
#define AJG_CTRL_BUF_SEL         0x00000002u
#define AJG_CTRL_LOCK_MODE_SHIFT 4
#define AJG_CTRL_LOCK_MODE_MASK  0x00000030u

enum ajg_lock_mode {
    AJG_LOCK_MODE_OFF      = 0,
    AJG_LOCK_MODE_MASTER   = 1,
    AJG_LOCK_MODE_SLAVE    = 2,
    AJG_LOCK_MODE_RESERVED = 3
};

/* COMMIT */
#define AJG_COMMIT_GO 0x00000001u

/* STATUS */
#define AJG_STATUS_ACTIVE_BUF         0x00000001u
#define AJG_STATUS_COMMIT_PENDING     0x00000002u
#define AJG_STATUS_COMMIT_REJECTED    0x00000004u
#define AJG_STATUS_IDLE               0x00000008u
#define AJG_STATUS_LOCKED             0x00000010u
#define AJG_STATUS_FRAME_FAILED       0x00000020u
#define AJG_STATUS_RUNNING            0x00000040u
#define AJG_STATUS_REJECT_CAUSE_SHIFT 16
#define AJG_STATUS_REJECT_CAUSE_MASK  0xFFFF0000u
#define AJG_STATUS_RESET              AJG_STATUS_IDLE

/* REJECT_CAUSE bits, one per commit check */
enum ajg_reject_cause {
    AJG_REJECT_OUT_W  = 0x01,
    AJG_REJECT_OUT_H  = 0x02,
    AJG_REJECT_WINDOW = 0x04,
    AJG_REJECT_LINES  = 0x08,
    AJG_REJECT_TIMING = 0x10,
    AJG_REJECT_CODES  = 0x20,
    AJG_REJECT_ALIGN  = 0x40,
    AJG_REJECT_LOCK   = 0x80,
    AJG_REJECT_OUT_H_MAX = 0x100,
    AJG_REJECT_SHIFT_MAX = 0x200,
    AJG_REJECT_SHIFT_LEAD = 0x400,
    AJG_REJECT_OVL_RECT  = 0x800,
    AJG_REJECT_OVL_FMT   = 0x1000,
    AJG_REJECT_OVL_ALIGN = 0x2000,
    AJG_REJECT_OVL_SRC   = 0x4000,
    AJG_REJECT_OVL_LEAD  = 0x8000
};
#define AJG_MAX_OUT_H 4080u  /* tallest output window */

/* INT_STATUS and INT_ENABLE */
enum ajg_int {
    AJG_INT_FRAME_END     = 0x01,
    AJG_INT_LATCHED       = 0x02,
    AJG_INT_COMMIT_REJECT = 0x04,
    AJG_INT_UNDERFLOW     = 0x08,
    AJG_INT_AXI_ERROR     = 0x10,
    AJG_INT_LOCK_LOST     = 0x20,
    AJG_INT_IDLE          = 0x40,
    AJG_INT_DECODE_ERROR  = 0x80
};
#define AJG_INT_MASK 0x000000FFu

/* ERR_INFO */
#define AJG_ERR_INFO_RESP_SHIFT 0
#define AJG_ERR_INFO_RESP_MASK  0x00000003u
#define AJG_ERR_INFO_BAND_SHIFT 8
#define AJG_ERR_INFO_BAND_MASK  0x0000FF00u
#define AJG_ERR_INFO_OLD_FRAME  0x00010000u
#define AJG_ERR_INFO_LAYER      0x00020000u  /* 1 for the overlay */
#define AJG_ERR_INFO_CAUSE_SHIFT 18
#define AJG_ERR_INFO_CAUSE_MASK 0x000C0000u
#define AJG_ERR_INFO_VALID      0x80000000u
#define AJG_ERR_ADDR_HI_MASK    0x000000FFu

/* UNDERFLOW_COUNT, MIN_SLACK, FIRST_SLACK */
#define AJG_UNDERFLOW_COUNT_MASK 0x0000FFFFu
#define AJG_SLACK_MASK           0x0000FFFFu  /* signed 16 bits */

/* SOURCE SURFACE */
#define AJG_BASE_HI_MASK  0x000000FFu
#define AJG_PITCH_MASK    0x0000FFFFu
#define AJG_FMT_MASK      0x00000007u
#define AJG_LAYOUT_MASK   0x00000003u
#define AJG_HDR_ALIGN     32u  /* header base and pitch */
#define AJG_CSC_MODE_MASK 0x00000003u

enum ajg_fmt {
    AJG_FMT_RGB565      = 0,
    AJG_FMT_ARGB8888    = 1,
    AJG_FMT_ARGB2101010 = 2,
    AJG_FMT_NV12        = 3,
    AJG_FMT_P010        = 4
};

enum ajg_layout {
    AJG_LAYOUT_LINEAR  = 0,
    AJG_LAYOUT_TILE32  = 1,
    AJG_LAYOUT_TILE32C = 2
};

/* ERR_INFO.CAUSE */
enum ajg_err_cause {
    AJG_CAUSE_AXI      = 0,  /* error response on a payload read */
    AJG_CAUSE_HEADER   = 1,  /* error response on a header read */
    AJG_CAUSE_RESERVED = 2,  /* reserved header code */
    AJG_CAUSE_FIT      = 3   /* bases and widths do not fit the coded length */
};

/* ROT */
#define AJG_ROT_ANGLE_SHIFT 0
#define AJG_ROT_ANGLE_MASK  0x00000003u
#define AJG_ROT_MIRROR      0x00000010u

enum ajg_rot {
    AJG_ROT_0   = 0,
    AJG_ROT_90  = 1,
    AJG_ROT_180 = 2,
    AJG_ROT_270 = 3
};

enum ajg_csc_mode {
    AJG_CSC_BT709_LIMITED  = 0,
    AJG_CSC_BT709_FULL     = 1,
    AJG_CSC_BT2020_LIMITED = 2,
    AJG_CSC_BT2020_FULL    = 3
};

/* GEOMETRY AND TIMING */
#define AJG_COORD_MASK   0x00001FFFu  /* SRC_*, WIN_*, H_*, V_*, PREFETCH_LINE, LATCH_LINE */
#define AJG_CADENCE_MASK 0x0000FFFFu

/* COLORS, R in 29:20, G in 19:10, B in 9:0 */
#define AJG_COLOR_MASK    0x3FFFFFFFu
#define AJG_COLOR_R_SHIFT 20
#define AJG_COLOR_G_SHIFT 10
#define AJG_COLOR_B_SHIFT 0
#define AJG_COMPONENT_MASK 0x3FFu

/* QOS_LEVEL and QOS_WM */
#define AJG_QOS_LEVEL0_SHIFT 0
#define AJG_QOS_LEVEL1_SHIFT 4
#define AJG_QOS_LEVEL2_SHIFT 8
#define AJG_QOS_LEVEL_MASK   0x00000FFFu
#define AJG_QOS_WM1_SHIFT    0
#define AJG_QOS_WM2_SHIFT    8
#define AJG_QOS_WM_MASK      0x0000FFFFu

/* COLOR_CTRL */
#define AJG_COLOR_DEGAMMA_EN 0x00000001u
#define AJG_COLOR_REGAMMA_EN 0x00000002u
#define AJG_COLOR_LUT3D_EN   0x00000004u
#define AJG_COLOR_SET_B      0x00000010u

/* COLOR_TABLE */
enum ajg_color_table {
    AJG_TABLE_DEGAMMA_R = 0,
    AJG_TABLE_DEGAMMA_G = 1,
    AJG_TABLE_DEGAMMA_B = 2,
    AJG_TABLE_REGAMMA_R = 3,
    AJG_TABLE_REGAMMA_G = 4,
    AJG_TABLE_REGAMMA_B = 5,
    AJG_TABLE_LUT3D     = 6
};
#define AJG_COLOR_TABLE_MASK  0x00000007u
#define AJG_COLOR_TABLE_SET_B 0x00000100u

/* COLOR_INDEX */
#define AJG_COLOR_INDEX_POINT_MASK 0x000000FFu
#define AJG_COLOR_INDEX_R_SHIFT    0
#define AJG_COLOR_INDEX_G_SHIFT    8
#define AJG_COLOR_INDEX_B_SHIFT    16
#define AJG_COLOR_INDEX_NODE_MASK  0x1Fu

/* COLOR_DATA and COLOR_DATA_B */
#define AJG_COLOR_DATA_R_SHIFT 0
#define AJG_COLOR_DATA_G_SHIFT 16
#define AJG_COLOR_COMP_MASK    0x1FFFu
#define AJG_DEGAMMA_POINTS     113u
#define AJG_REGAMMA_POINTS     209u
#define AJG_LUT3D_NODES        17u
#define AJG_DEGAMMA_POINT_MASK 0x0001FFFFu
#define AJG_REGAMMA_POINT_MASK 0x00001FFFu

/* SHIFT and SHIFT_STATUS, signed 16-bit source pixels */
#define AJG_SHIFT_DX_SHIFT 0
#define AJG_SHIFT_DX_MASK  0x0000FFFFu
#define AJG_SHIFT_DY_SHIFT 16
#define AJG_SHIFT_DY_MASK  0xFFFF0000u
#define AJG_SHIFT_PACK(dx, dy) \
    ((((unsigned)(dy) & 0xFFFFu) << AJG_SHIFT_DY_SHIFT) | ((unsigned)(dx) & 0xFFFFu))

/* SHIFT_CTRL */
#define AJG_SHIFT_CTRL_EN        0x00000001u
#define AJG_SHIFT_CTRL_MAX_SHIFT 16
#define AJG_SHIFT_CTRL_MAX_MASK  0x1FFF0000u
#define AJG_SHIFT_LEAD_LINES     32u  /* prefetch lead with SHIFT_EN */

/* OVL_CTRL */
#define AJG_OVL_CTRL_EN                0x00000001u
#define AJG_OVL_CTRL_PREMULT           0x00000002u
#define AJG_OVL_CTRL_PLANE_ALPHA_SHIFT 8
#define AJG_OVL_CTRL_PLANE_ALPHA_MASK  0x0000FF00u
#define AJG_OVL_FMT_MASK               0x00000007u  /* RGB565, ARGB8888 or ARGB2101010 */

#endif

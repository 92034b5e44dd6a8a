// Timing generator DE pipeline fields, included inside module bodies

/* verilator lint_off UNUSEDPARAM */

// DE PIPELINE FIELDS
localparam TGEN_DE_W = 6;
localparam TGEN_DE_BIT = 0;
localparam TGEN_WIN_BIT = 1;
localparam TGEN_LINE_FIRST_BIT = 2;
localparam TGEN_FRAME_FIRST_BIT = 3;
localparam TGEN_FRAME_LAST_BIT = 4;
localparam TGEN_BAND_FIRST_BIT = 5;

/* verilator lint_on UNUSEDPARAM */

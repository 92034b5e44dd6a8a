// Transpose buffer regions, included inside module bodies that have MAX_LINE

/* verilator lint_off UNUSEDPARAM */

// TWO-PLANE REGIONS, in words of one bank
// A pair line holds MAX_LINE / 2 + 1 words at most, because an odd crop origin
// adds one word, and the stride is rounded up to a whole address row.
localparam AJG_PAIR_STRIDE = ((MAX_LINE / 2 + 1 + AJG_SUBBANKS - 1) / AJG_SUBBANKS) * AJG_SUBBANKS;
localparam AJG_LUMA_STRIDE_T = MAX_LINE;  // transposed luma: 8 pair lines
localparam AJG_CHROMA_BASE = AJG_BANK_LINES * AJG_PAIR_STRIDE;
localparam AJG_BANK_WORDS = AJG_BANK_LINES * MAX_LINE;

/* verilator lint_on UNUSEDPARAM */

// Frame, band and latch events and the DE timeline of the timing generator
module ajg_tgen_event (
    clk,
    rst_n,
    cfg_band_last,
    tgen_run,
    tgen_begin,
    tgen_frame_last,
    tgen_load_line,
    tgen_next_line,
    tgen_line_q,
    tgen_line_next_q,
    tgen_n_latch_q,
    tgen_n_prefetch_q,
    tgen_n_band,
    tgen_v_band,
    tgen_due,
    tgen_due_wrap,
    tgen_early_de,
    tgen_fix_de,
    tgen_fix_slot,
    tgen_fix_ovl,
    tgen_slot_ovl,
    tgen_ovl_row,
    tgen_apply_q,
    tgen_rebuild,
    tgen_frame_start,
    tgen_frame_end,
    tgen_latch,
    tgen_prefetch,
    tgen_band_due,
    tgen_band_due_band,
    tgen_band_due_line,
    tgen_shift_latch,
    tgen_shift_pair,
    tgen_shift_band,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    tgen_de_band_first,
    tgen_de_band,
    tgen_de_ovl
);

  `include "ajg_defs.vh"

  `include "ajg_tgen_fields.vh"

  localparam TGEN_PIPE_W = TGEN_DE_W * AJG_L;
  localparam TGEN_OUT_LSB = TGEN_DE_W * (AJG_L - 1);
  localparam TGEN_PRE_LSB = TGEN_DE_W * (AJG_L - 2);

  // WIDTHS
  localparam TGEN_LATE_W = 3;  // T + 2 to T + 4, until the registered slot limits hold the new copy

  // OVERLAY DELAY LINE
  localparam TGEN_OVL_EARLY = 4;  // stages before the row flag is applied
  localparam TGEN_OVL_EARLY_W = 3 * TGEN_OVL_EARLY;  // column flags and line tag
  localparam TGEN_OVL_PIPE_W = 2 * (AJG_L - 1 - TGEN_OVL_EARLY);

  input clk;
  input rst_n;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input tgen_run;
  input tgen_begin;
  input tgen_frame_last;
  input tgen_load_line;
  input tgen_next_line;
  input [AJG_COORD_W-1:0] tgen_line_q;
  input [AJG_COORD_W-1:0] tgen_line_next_q;
  input tgen_n_latch_q;
  input tgen_n_prefetch_q;
  input [AJG_BAND_W-1:0] tgen_n_band;  // band of the next line
  input [AJG_BAND_W-1:0] tgen_v_band;  // band of the current line
  input tgen_due;
  input tgen_due_wrap;  // the deadline falls on the next line
  input [TGEN_DE_W-1:0] tgen_early_de;
  input [TGEN_DE_W-1:0] tgen_fix_de;
  input tgen_fix_slot;
  input [1:0] tgen_fix_ovl;
  input [1:0] tgen_slot_ovl;
  input tgen_ovl_row;
  output tgen_apply_q;
  output tgen_rebuild;
  output tgen_frame_start;
  output tgen_frame_end;
  output tgen_latch;
  output tgen_prefetch;
  output tgen_band_due;
  output [AJG_BAND_W-1:0] tgen_band_due_band;
  output [AJG_COORD_W-1:0] tgen_band_due_line;
  output tgen_shift_latch;  // shift latch event of band tgen_shift_band
  output tgen_shift_pair;  // the event also latches band 1
  output [AJG_BAND_W-1:0] tgen_shift_band;
  output tgen_de;
  output tgen_de_win;
  output tgen_de_line_first;
  output tgen_de_frame_first;
  output tgen_de_frame_last;
  output tgen_de_band_first;
  output [AJG_BAND_W-1:0] tgen_de_band;
  output [1:0] tgen_de_ovl;  // pixel 1 and pixel 0 inside the overlay rectangle

  // FRAME EVENTS
  reg tgen_latched_q;
  reg tgen_prefetched_q;
  reg tgen_frame_start_q;
  reg tgen_frame_end_q;
  reg tgen_latch_q;
  reg tgen_apply_q;  // first cycle of a copy applied at the latch
  reg [TGEN_LATE_W-1:0] tgen_apply_late_q;
  reg tgen_prefetch_q;
  reg tgen_band_due_q;
  reg [AJG_BAND_W-1:0] tgen_band_due_band_q;
  reg [AJG_COORD_W-1:0] tgen_band_due_line_q;

  // DE TIMELINE
  reg [TGEN_PIPE_W-1:0] tgen_de_pipe_q;
  reg [AJG_BAND_W-1:0] tgen_de_band_q;

  wire tgen_prefetch_fire = tgen_next_line && tgen_latched_q && tgen_n_prefetch_q
      && !tgen_prefetched_q;

  assign tgen_rebuild = tgen_apply_q || (tgen_apply_late_q != {TGEN_LATE_W{1'b0}});

  // EARLY TIMELINE EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_latched_q <= 1'b0;
      tgen_prefetched_q <= 1'b0;
      tgen_frame_start_q <= 1'b0;
      tgen_frame_end_q <= 1'b0;
      tgen_latch_q <= 1'b0;
      tgen_apply_q <= 1'b0;
      tgen_apply_late_q <= {TGEN_LATE_W{1'b0}};
      tgen_prefetch_q <= 1'b0;
      tgen_band_due_q <= 1'b0;
      tgen_band_due_band_q <= {AJG_BAND_W{1'b0}};
      tgen_band_due_line_q <= {AJG_COORD_W{1'b0}};
    end else begin
      tgen_frame_start_q <= tgen_begin;
      tgen_frame_end_q <= tgen_frame_last;
      // Once a frame, because the copy applied at the latch can move LATCH_LINE to a later line.
      tgen_latch_q <= tgen_load_line && tgen_n_latch_q && (tgen_begin || !tgen_latched_q);
      tgen_apply_q <= tgen_latch_q;
      tgen_apply_late_q <= {tgen_apply_late_q[TGEN_LATE_W-2:0], tgen_apply_q};
      tgen_prefetch_q <= tgen_prefetch_fire;
      if (tgen_begin) begin
        tgen_latched_q <= tgen_n_latch_q;
        tgen_prefetched_q <= 1'b0;
      end else begin
        tgen_latched_q <= tgen_latched_q || (tgen_next_line && tgen_n_latch_q);
        tgen_prefetched_q <= tgen_prefetched_q || tgen_prefetch_fire;
      end

      tgen_band_due_q <= tgen_due;
      if (tgen_due) begin
        if (tgen_due_wrap) begin
          tgen_band_due_band_q <= tgen_n_band;
          tgen_band_due_line_q <= tgen_line_next_q;
        end else begin
          tgen_band_due_band_q <= tgen_v_band;
          tgen_band_due_line_q <= tgen_line_q;
        end
      end
    end
  end

  // DE TIMELINE
  // Flags travel AJG_L cycles. The band index is not carried along. It is
  // taken from the deadline, which falls on the cycle of the band's first
  // slot, one stage before the end. The next deadline is at least a line of
  // 64 cycles later, so the register still holds it.
  wire tgen_pre_band_first = tgen_de_pipe_q[TGEN_PRE_LSB+TGEN_BAND_FIRST_BIT];
  wire [TGEN_DE_W-1:0] tgen_de_first = tgen_fix_slot ? tgen_fix_de : tgen_de_pipe_q[TGEN_DE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_de_pipe_q <= {TGEN_PIPE_W{1'b0}};
      tgen_de_band_q <= {AJG_BAND_W{1'b0}};
    end else begin
      tgen_de_pipe_q <= {
        tgen_de_pipe_q[TGEN_PIPE_W-TGEN_DE_W-1:TGEN_DE_W], tgen_de_first, tgen_early_de
      };
      if (tgen_pre_band_first) begin
        tgen_de_band_q <= tgen_band_due_band_q;
      end
    end
  end

  // OVERLAY FLAGS
  // The window flag of the delay line's first stage and the slot's column
  // flags join a cycle after the slot, which keeps them off the cadence path.
  // The row flag of the slot's line is applied TGEN_OVL_EARLY stages later,
  // so that on the latch line it is formed from row limits that already hold
  // the new copy. A toggle tags the lines, and the row flag of the last line
  // of each tag is kept for the slots still before that stage.
  reg tgen_line_odd_q;
  reg tgen_ovl_odd_q;  // tag of the slot's line
  reg [1:0] tgen_ovl_slot_q;
  reg [1:0] tgen_ovl_rows_q;  // line in the rectangle's rows, for each tag
  reg [TGEN_OVL_EARLY_W-1:0] tgen_ovl_early_q;
  reg [TGEN_OVL_PIPE_W-1:0] tgen_ovl_pipe_q;

  wire [1:0] tgen_ovl_cols = tgen_fix_slot ? tgen_fix_ovl : tgen_ovl_slot_q;
  wire [2:0] tgen_ovl_first = {tgen_ovl_odd_q, {2{tgen_de_first[TGEN_WIN_BIT]}} & tgen_ovl_cols};
  wire [2:0] tgen_ovl_late = tgen_ovl_early_q[TGEN_OVL_EARLY_W-1-:3];
  wire [1:0] tgen_ovl_masked = {2{tgen_ovl_rows_q[tgen_ovl_late[2]]}} & tgen_ovl_late[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_line_odd_q  <= 1'b0;
      tgen_ovl_odd_q   <= 1'b0;
      tgen_ovl_slot_q  <= 2'b00;
      tgen_ovl_rows_q  <= 2'b00;
      tgen_ovl_early_q <= {TGEN_OVL_EARLY_W{1'b0}};
      tgen_ovl_pipe_q  <= {TGEN_OVL_PIPE_W{1'b0}};
    end else begin
      tgen_line_odd_q <= tgen_line_odd_q ^ tgen_load_line;
      tgen_ovl_odd_q  <= tgen_line_odd_q;
      tgen_ovl_slot_q <= tgen_slot_ovl;
      // Only while running, because the line counter is cleared at the
      // frame end before the tag changes.
      if (tgen_run) begin
        tgen_ovl_rows_q[tgen_line_odd_q] <= tgen_ovl_row;
      end
      tgen_ovl_early_q <= {tgen_ovl_early_q[TGEN_OVL_EARLY_W-4:0], tgen_ovl_first};
      tgen_ovl_pipe_q  <= {tgen_ovl_pipe_q[TGEN_OVL_PIPE_W-3:0], tgen_ovl_masked};
    end
  end

  // OUTPUTS
  assign tgen_frame_start = tgen_frame_start_q;
  assign tgen_frame_end = tgen_frame_end_q;
  assign tgen_latch = tgen_latch_q;
  assign tgen_prefetch = tgen_prefetch_q;
  assign tgen_band_due = tgen_band_due_q;
  assign tgen_band_due_band = tgen_band_due_band_q;
  assign tgen_band_due_line = tgen_band_due_line_q;
  assign tgen_de = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_DE_BIT];
  assign tgen_de_win = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_WIN_BIT];
  assign tgen_de_line_first = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_LINE_FIRST_BIT];
  assign tgen_de_frame_first = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_FRAME_FIRST_BIT];
  assign tgen_de_frame_last = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_FRAME_LAST_BIT];
  assign tgen_de_band_first = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_BAND_FIRST_BIT];
  assign tgen_de_band = tgen_de_band_q;
  assign tgen_de_ovl = tgen_ovl_pipe_q[TGEN_OVL_PIPE_W-1-:2];

  // SHIFT LATCH EVENTS
  // Decoded after the prefetch and deadline registers, which keeps the band compare off the
  // cadence path. A late prefetch that falls on the deadline of band 1 or later raises only its
  // own event. It latches both bank parities from the same SHIFT value, which covers that band.
  wire tgen_due_shift = tgen_band_due_q && (tgen_band_due_band_q != {AJG_BAND_W{1'b0}})
      && (tgen_band_due_band_q < cfg_band_last);

  assign tgen_shift_latch = tgen_prefetch_q || tgen_due_shift;
  assign tgen_shift_pair = tgen_prefetch_q;
  assign tgen_shift_band = tgen_prefetch_q ? {AJG_BAND_W{1'b0}}
      : tgen_band_due_band_q + {{(AJG_BAND_W - 1) {1'b0}}, 1'b1};

endmodule

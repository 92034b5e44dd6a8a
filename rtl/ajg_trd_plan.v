// Two-plane pair planner for the transpose buffer reader
module ajg_trd_plan (
    clk,
    rst_n,
    cfg_transposed,
    cfg_src_x_odd,
    cfg_src_y_odd,
    cfg_out_w,
    trd_down,
    trd_ascending,
    trd_line_first,
    trd_v_last,
    trd_restart,
    plan_start,
    asm_take,
    plan_valid,
    plan_luma_need2,
    plan_luma_retire,
    plan_luma_index0,
    plan_luma_index1,
    plan_luma_half0,
    plan_luma_half1,
    plan_chroma_need2,
    plan_chroma_retire,
    plan_chroma_index0,
    plan_chroma_index1,
    plan_chroma_index2,
    plan_line_last,
    plan_frame_last
);

  `include "ajg_defs.vh"

  localparam IDX_W = 4;  // index into a window of two blocks

  input clk;
  input rst_n;
  input cfg_transposed;
  input cfg_src_x_odd;
  input cfg_src_y_odd;
  input [AJG_COORD_W-1:0] cfg_out_w;
  input trd_down;
  input trd_ascending;
  input [3:0] trd_line_first;
  input [AJG_COORD_W-1:0] trd_v_last;
  input trd_restart;
  input plan_start;
  input asm_take;
  output plan_valid;
  output plan_luma_need2;
  output [1:0] plan_luma_retire;
  output [IDX_W-1:0] plan_luma_index0;
  output [IDX_W-1:0] plan_luma_index1;
  output plan_luma_half0;
  output plan_luma_half1;
  output plan_chroma_need2;
  output [1:0] plan_chroma_retire;
  output [IDX_W-1:0] plan_chroma_index0;
  output [IDX_W-1:0] plan_chroma_index1;
  output [IDX_W-1:0] plan_chroma_index2;
  output plan_line_last;
  output plan_frame_last;

  // FRAME SETTINGS
  // Positions count from the crop edge, so every line walks the same
  // positions and only their low three bits are tracked.
  reg plan_transposed_q;
  reg plan_down_q;
  reg plan_x_odd_q;
  reg [AJG_COORD_W-1:0] plan_pair_last_q;  // OUT_W / 2 - 1
  reg [1:0] plan_luma_span_q;  // positions of a pair minus one
  reg [1:0] plan_luma_step_q;
  reg [1:0] plan_chroma_span_q;
  reg plan_clamp_low_q;  // first chroma position below the crop
  reg plan_clamp_high_q;  // last chroma position above the crop
  reg [2:0] plan_luma_start_q;
  reg [2:0] plan_chroma_start_q;

  wire [2:0] plan_half_w = cfg_out_w[3:1];  // OUT_W / 2 mod 8

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_transposed_q   <= 1'b0;
      plan_down_q         <= 1'b0;
      plan_x_odd_q        <= 1'b0;
      plan_pair_last_q    <= {AJG_COORD_W{1'b0}};
      plan_luma_span_q    <= 2'd0;
      plan_luma_step_q    <= 2'd1;
      plan_chroma_span_q  <= 2'd1;
      plan_clamp_low_q    <= 1'b0;
      plan_clamp_high_q   <= 1'b0;
      plan_luma_start_q   <= 3'd0;
      plan_chroma_start_q <= 3'd0;
    end else begin
      plan_transposed_q <= cfg_transposed;
      plan_down_q <= trd_down;
      plan_x_odd_q <= cfg_src_x_odd;
      plan_pair_last_q <= {1'b0, cfg_out_w[AJG_COORD_W-1:1]} - 1'b1;
      if (cfg_transposed) begin
        plan_luma_span_q   <= 2'd1;
        plan_luma_step_q   <= 2'd2;
        plan_chroma_span_q <= cfg_src_y_odd ? 2'd1 : 2'd2;
        plan_clamp_low_q   <= !cfg_src_y_odd;
        plan_clamp_high_q  <= !cfg_src_y_odd;
      end else begin
        plan_luma_span_q   <= {1'b0, cfg_src_x_odd};
        plan_luma_step_q   <= 2'd1;
        plan_chroma_span_q <= 2'd1;
        plan_clamp_low_q   <= 1'b0;
        plan_clamp_high_q  <= !cfg_src_x_odd;
      end

      // First position of the walk, mod 8
      if (!trd_down) begin
        plan_luma_start_q   <= 3'd0;
        plan_chroma_start_q <= (cfg_transposed && !cfg_src_y_odd) ? 3'd7 : 3'd0;
      end else if (cfg_transposed) begin
        plan_luma_start_q   <= cfg_out_w[2:0] - 3'd2;
        plan_chroma_start_q <= plan_half_w - 3'd2 + {2'd0, cfg_src_y_odd};
      end else begin
        plan_luma_start_q   <= plan_half_w - 3'd1;
        plan_chroma_start_q <= plan_half_w - 3'd1;
      end
    end
  end

  // PLANNER STATE
  reg plan_run_q;
  reg [AJG_COORD_W-1:0] plan_v_q;
  reg [AJG_COORD_W-1:0] plan_pair_q;
  reg [3:0] plan_l_q;
  reg [2:0] plan_luma_pos_q;  // lowest position of the pair, mod 8
  reg [2:0] plan_chroma_pos_q;

  reg plan_valid_q;
  reg plan_luma_need2_q;
  reg [1:0] plan_luma_retire_q;
  reg [IDX_W-1:0] plan_luma_index0_q;
  reg [IDX_W-1:0] plan_luma_index1_q;
  reg plan_luma_half0_q;
  reg plan_luma_half1_q;
  reg plan_chroma_need2_q;
  reg [1:0] plan_chroma_retire_q;
  reg [IDX_W-1:0] plan_chroma_index0_q;
  reg [IDX_W-1:0] plan_chroma_index1_q;
  reg [IDX_W-1:0] plan_chroma_index2_q;
  reg plan_line_last_q;
  reg plan_frame_last_q;

  wire plan_load = plan_run_q && (!plan_valid_q || asm_take);
  wire plan_first = (plan_pair_q == {AJG_COORD_W{1'b0}});
  wire plan_last = (plan_pair_q == plan_pair_last_q);
  wire plan_v_end = (plan_v_q == trd_v_last);

  // STREAM WINDOW
  // A pair needs the block of its first position in walking order (the
  // head) and possibly the next one. The window index runs over both
  // blocks in ascending position order, so the head is the lower half when
  // ascending and the upper half when descending. A clamped position
  // repeats its neighbour and needs no block of its own.
  function [6:0] window;  // {need2, retire, base index}
    input [2:0] pos;
    input [1:0] span;
    input [1:0] step;
    input clamp_low;
    input clamp_high;
    input down;
    input last;
    reg [2:0] low;
    reg [2:0] high;
    reg [1:0] span_eff;
    reg [1:0] advance;
    reg need2;
    reg retire_step;
    reg [3:0] base;
    begin
      low = pos + {2'd0, clamp_low};
      high = pos + {1'b0, span} - {2'd0, clamp_high};
      span_eff = span - {1'b0, clamp_low} - {1'b0, clamp_high};
      if (!down) begin
        advance = step - {1'b0, clamp_low};
        need2 = (low > 3'd7 - {1'b0, span_eff});
        retire_step = (low > 3'd7 - {1'b0, advance});
        base = {1'b0, low};
      end else begin
        advance = step - {1'b0, clamp_high};
        need2 = (high < {1'b0, span_eff});
        retire_step = (high < {1'b0, advance});
        base = 4'd8 + {1'b0, high} - {2'd0, span_eff};
      end
      window = {need2, last ? {need2, !need2} : {1'b0, retire_step}, base};
    end
  endfunction

  // LUMA
  wire [6:0] plan_luma_window = window(
      plan_luma_pos_q, plan_luma_span_q, plan_luma_step_q, 1'b0, 1'b0, plan_down_q, plan_last
  );
  wire [3:0] plan_luma_base = plan_luma_window[3:0];

  // Pixel 0 takes the higher position of the pair when u runs down.
  wire plan_luma_upper0 = plan_down_q && (plan_transposed_q || plan_x_odd_q);
  wire plan_luma_upper1 = !plan_down_q && (plan_transposed_q || plan_x_odd_q);
  wire plan_half0 = plan_transposed_q ? plan_l_q[0] : (plan_down_q ^ plan_x_odd_q);
  wire plan_half1 = plan_transposed_q ? plan_l_q[0] : !(plan_down_q ^ plan_x_odd_q);

  // CHROMA
  wire plan_low_edge = plan_down_q ? plan_last : plan_first;
  wire plan_high_edge = plan_down_q ? plan_first : plan_last;
  wire plan_chroma_clamp_low = plan_clamp_low_q && plan_low_edge;
  wire plan_chroma_clamp_high = plan_clamp_high_q && plan_high_edge;
  wire [6:0] plan_chroma_window = window(
      plan_chroma_pos_q,
      plan_chroma_span_q,
      2'd1,
      plan_chroma_clamp_low,
      plan_chroma_clamp_high,
      plan_down_q,
      plan_last
  );
  wire [3:0] plan_chroma_base = plan_chroma_window[3:0];
  wire [1:0] plan_chroma_span = plan_chroma_span_q - {1'b0, plan_chroma_clamp_low} -
      {1'b0, plan_chroma_clamp_high};

  // Slot k holds position k of the pair, clamped onto its neighbour.
  wire [1:0] plan_slot1 = plan_chroma_clamp_low ? 2'd0 : ((plan_chroma_span == 2'd0) ? 2'd0 : 2'd1);
  wire [1:0] plan_slot2_raw = plan_chroma_clamp_low ? 2'd1 : 2'd2;
  wire [1:0] plan_slot2 = (plan_slot2_raw > plan_chroma_span) ? plan_chroma_span : plan_slot2_raw;

  // DESCRIPTOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (trd_restart) begin
      plan_valid_q <= 1'b0;
    end else if (plan_load) begin
      plan_valid_q <= 1'b1;
    end else if (asm_take) begin
      plan_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (plan_load) begin
      plan_luma_need2_q    <= plan_luma_window[6];
      plan_luma_retire_q   <= plan_luma_window[5:4];
      plan_luma_index0_q   <= plan_luma_base + {3'd0, plan_luma_upper0};
      plan_luma_index1_q   <= plan_luma_base + {3'd0, plan_luma_upper1};
      plan_luma_half0_q    <= plan_half0;
      plan_luma_half1_q    <= plan_half1;
      plan_chroma_need2_q  <= plan_chroma_window[6];
      plan_chroma_retire_q <= plan_chroma_window[5:4];
      plan_chroma_index0_q <= plan_chroma_base;
      plan_chroma_index1_q <= plan_chroma_base + {2'd0, plan_slot1};
      plan_chroma_index2_q <= plan_chroma_base + {2'd0, plan_slot2};
      plan_line_last_q     <= plan_last;
      plan_frame_last_q    <= plan_last && plan_v_end;
    end
  end

  // PAIR AND LINE WALK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_run_q        <= 1'b0;
      plan_v_q          <= {AJG_COORD_W{1'b0}};
      plan_pair_q       <= {AJG_COORD_W{1'b0}};
      plan_l_q          <= 4'd0;
      plan_luma_pos_q   <= 3'd0;
      plan_chroma_pos_q <= 3'd0;
    end else if (trd_restart) begin
      plan_run_q <= 1'b0;
    end else if (plan_start) begin
      plan_run_q        <= 1'b1;
      plan_v_q          <= {AJG_COORD_W{1'b0}};
      plan_pair_q       <= {AJG_COORD_W{1'b0}};
      plan_l_q          <= trd_line_first;
      plan_luma_pos_q   <= plan_luma_start_q;
      plan_chroma_pos_q <= plan_chroma_start_q;
    end else if (plan_load) begin
      if (plan_last) begin
        plan_run_q        <= !plan_v_end;
        plan_v_q          <= plan_v_q + 1'b1;
        plan_pair_q       <= {AJG_COORD_W{1'b0}};
        plan_l_q          <= trd_ascending ? plan_l_q + 4'd1 : plan_l_q - 4'd1;
        plan_luma_pos_q   <= plan_luma_start_q;
        plan_chroma_pos_q <= plan_chroma_start_q;
      end else begin
        plan_pair_q <= plan_pair_q + 1'b1;
        if (plan_down_q) begin
          plan_luma_pos_q   <= plan_luma_pos_q - {1'b0, plan_luma_step_q};
          plan_chroma_pos_q <= plan_chroma_pos_q - 3'd1;
        end else begin
          plan_luma_pos_q   <= plan_luma_pos_q + {1'b0, plan_luma_step_q};
          plan_chroma_pos_q <= plan_chroma_pos_q + 3'd1;
        end
      end
    end
  end

  assign plan_valid = plan_valid_q;
  assign plan_luma_need2 = plan_luma_need2_q;
  assign plan_luma_retire = plan_luma_retire_q;
  assign plan_luma_index0 = plan_luma_index0_q;
  assign plan_luma_index1 = plan_luma_index1_q;
  assign plan_luma_half0 = plan_luma_half0_q;
  assign plan_luma_half1 = plan_luma_half1_q;
  assign plan_chroma_need2 = plan_chroma_need2_q;
  assign plan_chroma_retire = plan_chroma_retire_q;
  assign plan_chroma_index0 = plan_chroma_index0_q;
  assign plan_chroma_index1 = plan_chroma_index1_q;
  assign plan_chroma_index2 = plan_chroma_index2_q;
  assign plan_line_last = plan_line_last_q;
  assign plan_frame_last = plan_frame_last_q;

endmodule

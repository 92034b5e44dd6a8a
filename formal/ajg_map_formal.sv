// Proof harness for the bank mapping functions alone
module ajg_map_formal (
    input logic layout,
    input logic ovl_layout,
    input logic transposed,
    input logic two_plane,
    input logic region_a,
    input logic region_b,
    input logic layer_a,
    input logic layer_b,
    input logic [3:0] line_a,
    input logic [3:0] line_b,
    input logic [11:0] pos_a,
    input logic [11:0] pos_b,
    input logic [3:0] block_line,
    input logic [11:0] block_pos,
    input logic [2:0] lane_a,
    input logic [2:0] lane_b,
    input logic [12:0] crop_origin,
    input logic [12:0] crop_extent,
    input logic [13:0] element
);

  parameter MAX_LINE = 2160;
  parameter TWO_PLANE = 1;  // also check the rows of the two-plane tables

  localparam W = 20;
  localparam PS = ((MAX_LINE / 2 + 1 + 7) / 8) * 8;
  localparam LUMA = 1'b0;
  localparam CHROMA = 1'b1;
  localparam LINEAR = 1'b0;

  // TABLE ROWS
  // The skew factor and the shape of a scatter cycle, lines by positions,
  // of one region in one layout and orientation. Overlay words sit in RAMs of
  // their own and take the RGB rows with the overlay's layout, whatever the
  // base layer's format.
  function automatic logic layout_of(input logic layer);
    return layer ? ovl_layout : layout;
  endfunction

  function automatic logic [2:0] skew_of(input logic planar, input logic region, input logic layer);
    if (planar && region == LUMA) begin
      if (layout_of(layer) == LINEAR) return transposed ? 3'd1 : 3'd0;
      return transposed ? 3'd4 : 3'd2;
    end
    if (layout_of(layer) == LINEAR) return transposed ? 3'd1 : 3'd0;
    return transposed ? 3'd2 : 3'd4;
  endfunction

  function automatic logic [3:0] block_lines(input logic planar, input logic region,
                                             input logic layer);
    if (layout_of(layer) == LINEAR) return transposed ? 4'd8 : 4'd1;
    if (planar && region == LUMA) return transposed ? 4'd2 : 4'd4;
    return transposed ? 4'd4 : 4'd2;
  endfunction

  function automatic logic [W-1:0] base_of(input logic planar, input logic region);
    return (planar && region == CHROMA) ? W'(16 * PS) : W'(0);
  endfunction

  function automatic logic [W-1:0] stride_of(input logic planar, input logic region);
    if (!planar || (region == LUMA && transposed)) return W'(MAX_LINE);
    return W'(PS);
  endfunction

  function automatic logic [W-1:0] lines_of(input logic planar, input logic region);
    if (!planar) return W'(16);
    if (region == CHROMA) return W'(10);
    return transposed ? W'(8) : W'(16);
  endfunction

  // LOCATIONS
  function automatic logic [2:0] sub_bank(input logic planar, input logic region, input logic layer,
                                          input logic [W-1:0] line, input logic [W-1:0] pos);
    return 3'(pos + W'(skew_of(planar, region, layer)) * line);
  endfunction

  function automatic logic [W-1:0] address(input logic planar, input logic region,
                                           input logic [W-1:0] line, input logic [W-1:0] pos);
    return (base_of(planar, region) + line * stride_of(planar, region) + pos) >> 3;
  endfunction

  wire base_planar = two_plane && TWO_PLANE != 0;
  wire planar_a = base_planar && !layer_a;
  wire planar_b = base_planar && !layer_b;
  wire region_a_used = planar_a ? region_a : LUMA;
  wire region_b_used = planar_b ? region_b : LUMA;

  // TWO WORDS OF ONE BANK
  // Words of the two layers sit in different RAMs, so only words of one
  // layer are compared.
  wire [W-1:0] word_line_a = W'(line_a);
  wire [W-1:0] word_line_b = W'(line_b);
  wire [W-1:0] word_pos_a = W'(pos_a);
  wire [W-1:0] word_pos_b = W'(pos_b);
  wire word_a_valid = word_line_a < lines_of(
      planar_a, region_a_used
  ) && word_pos_a < stride_of(
      planar_a, region_a_used
  );
  wire word_b_valid = word_line_b < lines_of(
      planar_b, region_b_used
  ) && word_pos_b < stride_of(
      planar_b, region_b_used
  );
  wire same_word = region_a_used == region_b_used && line_a == line_b && pos_a == pos_b;

  always_comb begin
    if (word_a_valid && word_b_valid && layer_a == layer_b && !same_word) begin
      a_location_unique :
      assert (sub_bank(
          planar_a, region_a_used, layer_a, word_line_a, word_pos_a
      ) != sub_bank(
          planar_b, region_b_used, layer_b, word_line_b, word_pos_b
      ) || address(
          planar_a, region_a_used, word_line_a, word_pos_a
      ) != address(
          planar_b, region_b_used, word_line_b, word_pos_b
      ));
    end
    if (word_a_valid) begin
      a_address_range :
      assert (address(planar_a, region_a_used, word_line_a, word_pos_a) < 2 * MAX_LINE);
    end
  end

  // SCATTER CYCLE
  // Lane n of a block sits at line block_line + n / positions and position
  // block_pos + n % positions, for any start of the block. The lanes of a
  // cycle belong to one beat, so to one layer.
  function automatic logic [W-1:0] lane_line(input logic [3:0] lines, input logic [2:0] lane);
    case (lines)
      4'd1: return W'(block_line);
      4'd2: return W'(block_line) + W'(lane[2]);
      4'd4: return W'(block_line) + W'(lane[2:1]);
      default: return W'(block_line) + W'(lane);
    endcase
  endfunction

  function automatic logic [W-1:0] lane_pos(input logic [3:0] lines, input logic [2:0] lane);
    case (lines)
      4'd1: return W'(block_pos) + W'(lane);
      4'd2: return W'(block_pos) + W'(lane[1:0]);
      4'd4: return W'(block_pos) + W'(lane[0]);
      default: return W'(block_pos);
    endcase
  endfunction

  wire [  3:0] rows = block_lines(planar_a, region_a_used, layer_a);
  wire [W-1:0] scatter_line_a = lane_line(rows, lane_a);
  wire [W-1:0] scatter_line_b = lane_line(rows, lane_b);
  wire [W-1:0] scatter_pos_a = lane_pos(rows, lane_a);
  wire [W-1:0] scatter_pos_b = lane_pos(rows, lane_b);

  always_comb begin
    if (lane_a != lane_b) begin
      a_scatter_distinct :
      assert (sub_bank(
          planar_a, region_a_used, layer_a, scatter_line_a, scatter_pos_a
      ) != sub_bank(
          planar_a, region_a_used, layer_a, scatter_line_b, scatter_pos_b
      ));
    end
  end

  // READ CYCLE
  // Two-plane reads take positions 8q to 8q + 7 of one line at one address,
  // RGB reads, and every overlay read, positions u and u + 1 of one line.
  wire [W-1:0] read_pos_a = {W'(block_pos[11:3]), lane_a};
  wire [W-1:0] read_pos_b = {W'(block_pos[11:3]), lane_b};
  wire [W-1:0] read_line = W'(block_line);
  wire read_valid = read_line < lines_of(
      planar_a, region_a_used
  ) && W'({block_pos[11:3], 3'd7}) < stride_of(
      planar_a, region_a_used
  );

  always_comb begin
    if (planar_a && read_valid && lane_a != lane_b) begin
      a_read_distinct :
      assert (sub_bank(
          planar_a, region_a_used, layer_a, read_line, read_pos_a
      ) != sub_bank(
          planar_a, region_a_used, layer_a, read_line, read_pos_b
      ));
      a_read_one_address :
      assert (address(
          planar_a, region_a_used, read_line, read_pos_a
      ) == address(
          planar_a, region_a_used, read_line, read_pos_b
      ));
    end
    if (!planar_a) begin
      a_pair_distinct :
      assert (sub_bank(
          planar_a, LUMA, layer_a, W'(block_line), W'(block_pos)
      ) != sub_bank(
          planar_a, LUMA, layer_a, W'(block_line), W'(block_pos) + 1
      ));
    end
  end

  // POSITIONS OF A CROP
  // An element of a crop at most MAX_LINE long gets a position below the
  // stride: pairs and chroma elements count from the crop origin / 2.
  wire [W-1:0] origin = W'(crop_origin);
  wire [W-1:0] extent = W'(crop_extent);
  wire [W-1:0] column = W'(element);
  wire in_crop = extent != 0 && extent <= MAX_LINE && column >= origin && column < origin + extent;
  wire [W-1:0] half_column = column >> 1;
  wire [W-1:0] pair_pos = half_column - (origin >> 1);
  wire in_chroma = extent != 0 && extent <= MAX_LINE && half_column >= (origin >> 1) &&
      half_column <= ((origin + extent - 1) >> 1);

  always_comb begin
    if (base_planar && in_crop) begin
      a_luma_pos : assert (pair_pos < PS && column - origin < MAX_LINE);
    end
    if (base_planar && in_chroma) begin
      a_chroma_pos : assert (pair_pos < PS);
    end
  end

endmodule

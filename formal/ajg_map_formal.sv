// Proof harness for the bank mapping function alone
module ajg_map_formal (
    input logic [ 3:0] line_a,
    input logic [ 3:0] line_b,
    input logic [11:0] u_a,
    input logic [11:0] u_b,
    input logic [ 1:0] skew_select
);

  parameter MAX_LINE = 2160;

  localparam W = 18;

  // SKEW FACTORS OF THE MAPPING TABLE
  logic [2:0] skew;
  always_comb begin
    case (skew_select)
      2'd0: skew = 3'd0;
      2'd1: skew = 3'd1;
      2'd2: skew = 3'd2;
      default: skew = 3'd4;
    endcase
  end

  // LOCATIONS
  wire [W-1:0] word_a = W'(line_a) * MAX_LINE + W'(u_a);
  wire [W-1:0] word_b = W'(line_b) * MAX_LINE + W'(u_b);
  wire [  2:0] sub_bank_a = 3'(W'(u_a) + W'(skew) * W'(line_a));
  wire [  2:0] sub_bank_b = 3'(W'(u_b) + W'(skew) * W'(line_b));
  wire [W-1:0] address_a = word_a >> 3;
  wire [W-1:0] address_b = word_b >> 3;

  always_comb begin
    assume (u_a < MAX_LINE && u_b < MAX_LINE);
    assume (line_a != line_b || u_a != u_b);
    a_location_unique : assert (sub_bank_a != sub_bank_b || address_a != address_b);
    a_address_range : assert (address_a < 2 * MAX_LINE);
  end

endmodule

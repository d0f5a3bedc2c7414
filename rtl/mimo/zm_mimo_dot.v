// Four-term sum of products

module zm_mimo_dot #(
    parameter               A_W    = 12,
    parameter               B_W    = 16,
    parameter               OUT_W  = 30,
    parameter         [3:0] NEGATE = 4'b0000,
    parameter integer       ADD    = 0
) (
    input  wire                   clk,
    input  wire       [4*A_W-1:0] dt_a,
    input  wire       [4*B_W-1:0] dt_b,
    output reg signed [OUT_W-1:0] dt_sum_s1
);

  localparam TERMS = 4;
  localparam DIGITS = A_W / 2;
  localparam ROW_W = B_W + 1;

  // Every row enters the sum as an unsigned value with its sign bit
  // inverted, which is the row plus 2^(ROW_W-1). The offsets of all rows
  // are taken back in this one constant, so no row is sign-extended.
  localparam integer ROW_OFFSET = ((1 << (2 * DIGITS)) - 1) / 3;
  localparam integer BIAS_VALUE = ADD - TERMS * ROW_OFFSET * (1 << (ROW_W - 1));
  localparam [OUT_W-1:0] BIAS = BIAS_VALUE[OUT_W-1:0];

  reg     [    A_W:0] dt_digits;
  reg     [  B_W-1:0] dt_mult;
  reg     [ROW_W-1:0] dt_row;
  reg     [OUT_W-1:0] dt_carry;
  reg     [OUT_W-1:0] dt_acc;
  reg                 dt_neg;
  reg                 dt_one;
  reg                 dt_two;
  integer             term;
  integer             digit;

  // radix-4 Booth rows of every product, in one sum
  always @* begin
    dt_acc = BIAS;
    for (term = 0; term < TERMS; term = term + 1) begin
      dt_digits = {dt_a[term*A_W+:A_W], 1'b0};
      dt_mult   = dt_b[term*B_W+:B_W];
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        dt_neg = dt_digits[2*digit+2] ^ NEGATE[term];
        dt_one = dt_digits[2*digit+1] ^ dt_digits[2*digit];
        dt_two = (dt_digits[2*digit+2] & ~dt_digits[2*digit+1] & ~dt_digits[2*digit]) |
            (~dt_digits[2*digit+2] & dt_digits[2*digit+1] & dt_digits[2*digit]);

        // select the multiple, complement it for a negative digit
        if (dt_one) begin
          dt_row = {dt_mult[B_W-1], dt_mult};
        end else if (dt_two) begin
          dt_row = {dt_mult, 1'b0};
        end else begin
          dt_row = {ROW_W{1'b0}};
        end
        dt_row = dt_row ^ {ROW_W{dt_neg}};
        dt_row[ROW_W-1] = ~dt_row[ROW_W-1];

        // add the row and the carry-in that completes the negation
        dt_carry = {OUT_W{1'b0}};
        dt_carry[2*digit] = dt_neg;
        dt_acc = dt_acc + ({{(OUT_W - ROW_W) {1'b0}}, dt_row} << (2 * digit)) + dt_carry;
      end
    end
  end

  always @(posedge clk) begin
    dt_sum_s1 <= dt_acc;
  end

endmodule

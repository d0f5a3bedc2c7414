// Four-term sum of products

module zm_mimo_dot #(
    parameter               A_W    = 12,
    parameter               B_W    = 16,
    parameter               OUT_W  = 30,
    parameter         [3:0] NEGATE = 4'b0000,
    parameter integer       ADD    = 0
) (
    input  wire                       clk,
    input  wire       [4*5*A_W/3-1:0] dt_digits,
    input  wire       [    4*B_W-1:0] dt_b,
    input  wire       [4*(B_W+2)-1:0] dt_b3,
    output reg signed [    OUT_W-1:0] dt_sum_s1
);

  localparam TERMS = 4;
  localparam DIGITS = A_W / 3;
  localparam DIGIT_W = 5;
  localparam TRIPLE_W = B_W + 2;
  localparam ROW_W = B_W + 3;
  localparam SEL_ONE = 0;
  localparam SEL_TWO = 1;
  localparam SEL_THREE = 2;
  localparam SEL_FOUR = 3;
  localparam SEL_NEG = 4;

  // Every row enters the sum as an unsigned value with its sign bit
  // inverted, which is the row plus 2^(ROW_W-1). The offsets of all rows
  // are taken back in this one constant, so no row is sign-extended.
  localparam integer ROW_OFFSET = ((1 << (3 * DIGITS)) - 1) / 7;
  localparam integer BIAS_VALUE = ADD - TERMS * ROW_OFFSET * (1 << (ROW_W - 1));
  localparam [OUT_W-1:0] BIAS = BIAS_VALUE[OUT_W-1:0];
  localparam [ROW_W-1:0] SIGN_FLIP = {1'b1, {ROW_W - 1{1'b0}}};

  reg     [ DIGIT_W-1:0] dt_digit;
  reg     [     B_W-1:0] dt_mult;
  reg     [TRIPLE_W-1:0] dt_triple;
  reg     [   ROW_W-1:0] dt_row;
  reg     [   OUT_W-1:0] dt_acc;
  reg                    dt_neg;
  integer                term;
  integer                digit;

  // radix-8 Booth rows of every product, in one sum
  always @* begin
    dt_acc = BIAS;
    for (term = 0; term < TERMS; term = term + 1) begin
      dt_mult   = dt_b[term*B_W+:B_W];
      dt_triple = dt_b3[term*TRIPLE_W+:TRIPLE_W];
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        dt_digit = dt_digits[(term*DIGITS+digit)*DIGIT_W+:DIGIT_W];
        dt_neg = dt_digit[SEL_NEG] ^ NEGATE[term];

        // select the multiple, complement it for a negative digit
        dt_row = ({ROW_W{dt_digit[SEL_ONE]}} & {{3{dt_mult[B_W-1]}}, dt_mult}) |
            ({ROW_W{dt_digit[SEL_TWO]}} & {{2{dt_mult[B_W-1]}}, dt_mult, 1'b0}) |
            ({ROW_W{dt_digit[SEL_THREE]}} & {dt_triple[TRIPLE_W-1], dt_triple}) |
            ({ROW_W{dt_digit[SEL_FOUR]}} & {dt_mult[B_W-1], dt_mult, 2'b00});
        dt_row = dt_row ^ {ROW_W{dt_neg}} ^ SIGN_FLIP;

        // add the row and the carry-in that completes the negation
        dt_acc = dt_acc + ({{(OUT_W - ROW_W) {1'b0}}, dt_row} << (3 * digit)) +
            ({{(OUT_W - 1) {1'b0}}, dt_neg} << (3 * digit));
      end
    end
  end

  always @(posedge clk) begin
    dt_sum_s1 <= dt_acc;
  end

endmodule

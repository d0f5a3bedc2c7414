// Radix-8 Booth recoder

module zm_mimo_recode #(
    parameter A_W = 12
) (
    input  wire [    A_W-1:0] rc_sample,
    output reg  [5*A_W/3-1:0] rc_digits
);

  localparam DIGITS = A_W / 3;
  localparam DIGIT_W = 5;
  localparam SEL_ONE = 0;
  localparam SEL_TWO = 1;
  localparam SEL_THREE = 2;
  localparam SEL_FOUR = 3;
  localparam SEL_NEG = 4;

  reg     [A_W:0] rc_bits;
  reg     [  3:0] rc_window;
  integer         digit;

  // digit j is -4 b[3j+2] + 2 b[3j+1] + b[3j] + b[3j-1], one-hot magnitude and sign
  always @* begin
    rc_bits   = {rc_sample, 1'b0};
    rc_digits = {DIGIT_W * DIGITS{1'b0}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      rc_window = rc_bits[3*digit+:4];
      rc_digits[digit*DIGIT_W+SEL_NEG] = rc_window[3];
      case (rc_window)
        4'b0001, 4'b0010, 4'b1101, 4'b1110: rc_digits[digit*DIGIT_W+SEL_ONE] = 1'b1;
        4'b0011, 4'b0100, 4'b1011, 4'b1100: rc_digits[digit*DIGIT_W+SEL_TWO] = 1'b1;
        4'b0101, 4'b0110, 4'b1001, 4'b1010: rc_digits[digit*DIGIT_W+SEL_THREE] = 1'b1;
        4'b0111, 4'b1000: rc_digits[digit*DIGIT_W+SEL_FOUR] = 1'b1;
        default: ;
      endcase
    end
  end

endmodule

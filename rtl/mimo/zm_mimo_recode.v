// Radix-8 Booth recoder

module zm_mimo_recode #(
    parameter A_W = 12
) (
    input  wire [    A_W-1:0] rc_sample,
    output wire [5*A_W/3-1:0] rc_digits
);

  localparam DIGITS = A_W / 3;
  localparam DIGIT_W = 5;
  localparam SEL_ONE = 0;
  localparam SEL_TWO = 1;
  localparam SEL_THREE = 2;
  localparam SEL_FOUR = 3;
  localparam SEL_NEG = 4;

  wire [A_W:0] rc_bits;

  assign rc_bits = {rc_sample, 1'b0};

  // digit j is -4 b[3j+2] + 2 b[3j+1] + b[3j] + b[3j-1], as sign and one-hot magnitude
  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [3:0] rc_window;
      wire [2:0] rc_value;
      wire [2:0] rc_magnitude;

      assign rc_window = rc_bits[3*digit+:4];
      assign rc_value = {rc_window[2], 1'b0} + {2'b00, rc_window[1]} + {2'b00, rc_window[0]};
      assign rc_magnitude = rc_window[3] ? 3'd4 - rc_value : rc_value;

      assign rc_digits[digit*DIGIT_W+SEL_NEG] = rc_window[3];
      assign rc_digits[digit*DIGIT_W+SEL_ONE] = rc_magnitude == 3'd1;
      assign rc_digits[digit*DIGIT_W+SEL_TWO] = rc_magnitude == 3'd2;
      assign rc_digits[digit*DIGIT_W+SEL_THREE] = rc_magnitude == 3'd3;
      assign rc_digits[digit*DIGIT_W+SEL_FOUR] = rc_magnitude == 3'd4;
    end
  endgenerate

endmodule

// Variable shift, half to even

module zm_adapt_round #(
    parameter W = 34
) (
    input  wire signed [W-1:0] rn_value,
    input  wire        [  4:0] rn_shift,
    output wire signed [W-1:0] rn_floor,
    output wire                rn_up
);

  wire [W-1:0] rn_half_bit;
  wire [W-1:0] rn_low_bits;
  wire [W-1:0] rn_lsb_bit;

  // bit masks of the dropped half, the bits below it and the kept LSB
  assign rn_half_bit = {{(W - 1) {1'b0}}, 1'b1} << (rn_shift - 5'd1);
  assign rn_low_bits = ~({W{1'b1}} << (rn_shift - 5'd1));
  assign rn_lsb_bit = {{(W - 1) {1'b0}}, 1'b1} << rn_shift;

  assign rn_floor = rn_value >>> rn_shift;
  assign rn_up = |(rn_value & rn_half_bit) && (|(rn_value & rn_lsb_bit) || |(rn_value & rn_low_bits));

endmodule

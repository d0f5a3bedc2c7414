// Complex 2x2 matrix on one sample pair

module zm_mimo_mat (
    input  wire        clk,
    input  wire [63:0] mt_mat_re,
    input  wire [63:0] mt_mat_im,
    input  wire [71:0] mt_mat3_re,
    input  wire [71:0] mt_mat3_im,
    input  wire [11:0] mt_x_re,
    input  wire [11:0] mt_x_im,
    input  wire [11:0] mt_y_re,
    input  wire [11:0] mt_y_im,
    output wire [11:0] mt_out_x_re,
    output wire [11:0] mt_out_x_im,
    output wire [11:0] mt_out_y_re,
    output wire [11:0] mt_out_y_im
);

  localparam SAMPLE_W = 12;
  localparam COEF_W = 16;
  localparam TRIPLE_W = COEF_W + 2;
  localparam DIGITS_W = 5 * SAMPLE_W / 3;
  localparam COEF_SHIFT = 14;
  localparam SUM_W = SAMPLE_W + COEF_W + 2;
  localparam OUT_W = 4 * SAMPLE_W;
  localparam ROUND = 1 << (COEF_SHIFT - 1);
  localparam signed [SUM_W-1:0] OUT_MAX = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] OUT_MIN = -(1 <<< (SAMPLE_W - 1));
  localparam [3:0] REAL_SIGNS = 4'b1010;
  localparam [3:0] IMAG_SIGNS = 4'b0000;

  wire        [4*DIGITS_W-1:0] mt_digits;
  wire        [    COEF_W-1:0] mt_re          [0:3];
  wire        [    COEF_W-1:0] mt_im          [0:3];
  wire        [  TRIPLE_W-1:0] mt_re3         [0:3];
  wire        [  TRIPLE_W-1:0] mt_im3         [0:3];
  wire signed [     SUM_W-1:0] mt_sum_x_re_s1;
  wire signed [     SUM_W-1:0] mt_sum_x_im_s1;
  wire signed [     SUM_W-1:0] mt_sum_y_re_s1;
  wire signed [     SUM_W-1:0] mt_sum_y_im_s1;
  reg         [     OUT_W-1:0] mt_out_s2;
  wire        [     OUT_W-1:0] mt_out_s5;

  // recode each sample once for the four sums
  zm_mimo_recode #(
      .A_W(SAMPLE_W)
  ) u_recode_x_re (
      .rc_sample(mt_x_re),
      .rc_digits(mt_digits[0*DIGITS_W+:DIGITS_W])
  );

  zm_mimo_recode #(
      .A_W(SAMPLE_W)
  ) u_recode_x_im (
      .rc_sample(mt_x_im),
      .rc_digits(mt_digits[1*DIGITS_W+:DIGITS_W])
  );

  zm_mimo_recode #(
      .A_W(SAMPLE_W)
  ) u_recode_y_re (
      .rc_sample(mt_y_re),
      .rc_digits(mt_digits[2*DIGITS_W+:DIGITS_W])
  );

  zm_mimo_recode #(
      .A_W(SAMPLE_W)
  ) u_recode_y_im (
      .rc_sample(mt_y_im),
      .rc_digits(mt_digits[3*DIGITS_W+:DIGITS_W])
  );

  genvar element;
  generate
    for (element = 0; element < 4; element = element + 1) begin : g_element
      assign mt_re[element]  = mt_mat_re[element*COEF_W+:COEF_W];
      assign mt_im[element]  = mt_mat_im[element*COEF_W+:COEF_W];
      assign mt_re3[element] = mt_mat3_re[element*TRIPLE_W+:TRIPLE_W];
      assign mt_im3[element] = mt_mat3_im[element*TRIPLE_W+:TRIPLE_W];
    end
  endgenerate

  // exact row sums m00 x + m01 y and m10 x + m11 y, rounding constant included
  zm_mimo_dot #(
      .A_W   (SAMPLE_W),
      .B_W   (COEF_W),
      .OUT_W (SUM_W),
      .NEGATE(REAL_SIGNS),
      .ADD   (ROUND)
  ) u_x_re (
      .clk      (clk),
      .dt_digits(mt_digits),
      .dt_b     ({mt_im[1], mt_re[1], mt_im[0], mt_re[0]}),
      .dt_b3    ({mt_im3[1], mt_re3[1], mt_im3[0], mt_re3[0]}),
      .dt_sum_s1(mt_sum_x_re_s1)
  );

  zm_mimo_dot #(
      .A_W   (SAMPLE_W),
      .B_W   (COEF_W),
      .OUT_W (SUM_W),
      .NEGATE(IMAG_SIGNS),
      .ADD   (ROUND)
  ) u_x_im (
      .clk      (clk),
      .dt_digits(mt_digits),
      .dt_b     ({mt_re[1], mt_im[1], mt_re[0], mt_im[0]}),
      .dt_b3    ({mt_re3[1], mt_im3[1], mt_re3[0], mt_im3[0]}),
      .dt_sum_s1(mt_sum_x_im_s1)
  );

  zm_mimo_dot #(
      .A_W   (SAMPLE_W),
      .B_W   (COEF_W),
      .OUT_W (SUM_W),
      .NEGATE(REAL_SIGNS),
      .ADD   (ROUND)
  ) u_y_re (
      .clk      (clk),
      .dt_digits(mt_digits),
      .dt_b     ({mt_im[3], mt_re[3], mt_im[2], mt_re[2]}),
      .dt_b3    ({mt_im3[3], mt_re3[3], mt_im3[2], mt_re3[2]}),
      .dt_sum_s1(mt_sum_y_re_s1)
  );

  zm_mimo_dot #(
      .A_W   (SAMPLE_W),
      .B_W   (COEF_W),
      .OUT_W (SUM_W),
      .NEGATE(IMAG_SIGNS),
      .ADD   (ROUND)
  ) u_y_im (
      .clk      (clk),
      .dt_digits(mt_digits),
      .dt_b     ({mt_re[3], mt_im[3], mt_re[2], mt_im[2]}),
      .dt_b3    ({mt_re3[3], mt_im3[3], mt_re3[2], mt_im3[2]}),
      .dt_sum_s1(mt_sum_y_im_s1)
  );

  // drop the coefficient scale and saturate
  // The three clocks after the saturation keep the matrix at five clocks,
  // the latency of the rotation and tracker stages of the unit.
  always @(posedge clk) begin
    mt_out_s2 <= {
      saturate(mt_sum_y_im_s1 >>> COEF_SHIFT),
      saturate(mt_sum_y_re_s1 >>> COEF_SHIFT),
      saturate(mt_sum_x_im_s1 >>> COEF_SHIFT),
      saturate(mt_sum_x_re_s1 >>> COEF_SHIFT)
    };
  end

  zm_delay #(
      .WIDTH(OUT_W),
      .DEPTH(3)
  ) u_out_pad (
      .clk   (clk),
      .dl_in (mt_out_s2),
      .dl_out(mt_out_s5)
  );

  assign mt_out_x_re = mt_out_s5[0*SAMPLE_W+:SAMPLE_W];
  assign mt_out_x_im = mt_out_s5[1*SAMPLE_W+:SAMPLE_W];
  assign mt_out_y_re = mt_out_s5[2*SAMPLE_W+:SAMPLE_W];
  assign mt_out_y_im = mt_out_s5[3*SAMPLE_W+:SAMPLE_W];

  function [SAMPLE_W-1:0] saturate;
    input signed [SUM_W-1:0] value;
    begin
      if (value > OUT_MAX) begin
        saturate = OUT_MAX[SAMPLE_W-1:0];
      end else if (value < OUT_MIN) begin
        saturate = OUT_MIN[SAMPLE_W-1:0];
      end else begin
        saturate = value[SAMPLE_W-1:0];
      end
    end
  endfunction

endmodule

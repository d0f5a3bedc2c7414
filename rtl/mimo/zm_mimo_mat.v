// Complex 2x2 matrix on one sample pair

module zm_mimo_mat (
    input  wire        clk,
    input  wire [63:0] mt_mat_re,
    input  wire [63:0] mt_mat_im,
    input  wire [11:0] mt_x_re,
    input  wire [11:0] mt_x_im,
    input  wire [11:0] mt_y_re,
    input  wire [11:0] mt_y_im,
    output reg  [11:0] mt_out_x_re,
    output reg  [11:0] mt_out_x_im,
    output reg  [11:0] mt_out_y_re,
    output reg  [11:0] mt_out_y_im
);

  localparam SAMPLE_W = 12;
  localparam COEF_W = 16;
  localparam COEF_SHIFT = 14;
  localparam PROD_W = SAMPLE_W + COEF_W;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (COEF_SHIFT - 1);
  localparam signed [SUM_W-1:0] OUT_MAX = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] OUT_MIN = -(1 <<< (SAMPLE_W - 1));

  wire signed [PROD_W-1:0] mt_prod_re_s3[0:3];
  wire signed [PROD_W-1:0] mt_prod_im_s3[0:3];
  reg signed [SUM_W-1:0] mt_sum_x_re_s4;
  reg signed [SUM_W-1:0] mt_sum_x_im_s4;
  reg signed [SUM_W-1:0] mt_sum_y_re_s4;
  reg signed [SUM_W-1:0] mt_sum_y_im_s4;
  wire signed [SUM_W-1:0] mt_shift_x_re_s4;
  wire signed [SUM_W-1:0] mt_shift_x_im_s4;
  wire signed [SUM_W-1:0] mt_shift_y_re_s4;
  wire signed [SUM_W-1:0] mt_shift_y_im_s4;

  // exact products m00 x, m01 y, m10 x, m11 y
  genvar element;
  generate
    for (element = 0; element < 4; element = element + 1) begin : g_prod
      zm_cmul #(
          .A_W  (SAMPLE_W),
          .B_W  (COEF_W),
          .OUT_W(PROD_W),
          .SHIFT(0)
      ) u_cmul (
          .clk (clk),
          .a_re((element % 2 == 0) ? mt_x_re : mt_y_re),
          .a_im((element % 2 == 0) ? mt_x_im : mt_y_im),
          .b_re(mt_mat_re[element*COEF_W+:COEF_W]),
          .b_im(mt_mat_im[element*COEF_W+:COEF_W]),
          .p_re(mt_prod_re_s3[element]),
          .p_im(mt_prod_im_s3[element])
      );
    end
  endgenerate

  // add the row pairs with the rounding constant
  always @(posedge clk) begin
    mt_sum_x_re_s4 <= mt_prod_re_s3[0] + mt_prod_re_s3[1] + ROUND;
    mt_sum_x_im_s4 <= mt_prod_im_s3[0] + mt_prod_im_s3[1] + ROUND;
    mt_sum_y_re_s4 <= mt_prod_re_s3[2] + mt_prod_re_s3[3] + ROUND;
    mt_sum_y_im_s4 <= mt_prod_im_s3[2] + mt_prod_im_s3[3] + ROUND;
  end

  assign mt_shift_x_re_s4 = mt_sum_x_re_s4 >>> COEF_SHIFT;
  assign mt_shift_x_im_s4 = mt_sum_x_im_s4 >>> COEF_SHIFT;
  assign mt_shift_y_re_s4 = mt_sum_y_re_s4 >>> COEF_SHIFT;
  assign mt_shift_y_im_s4 = mt_sum_y_im_s4 >>> COEF_SHIFT;

  // saturate to the sample width
  always @(posedge clk) begin
    mt_out_x_re <= saturate(mt_shift_x_re_s4);
    mt_out_x_im <= saturate(mt_shift_x_im_s4);
    mt_out_y_re <= saturate(mt_shift_y_re_s4);
    mt_out_y_im <= saturate(mt_shift_y_im_s4);
  end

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

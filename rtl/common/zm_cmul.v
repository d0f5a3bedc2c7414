// Pipelined complex multiplier

module zm_cmul #(
    parameter A_W   = 12,
    parameter B_W   = 16,
    parameter OUT_W = 12,
    parameter SHIFT = 14
) (
    input  wire                    clk,
    input  wire signed [  A_W-1:0] a_re,
    input  wire signed [  A_W-1:0] a_im,
    input  wire signed [  B_W-1:0] b_re,
    input  wire signed [  B_W-1:0] b_im,
    output reg signed  [OUT_W-1:0] p_re,
    output reg signed  [OUT_W-1:0] p_im
);

  localparam PROD_W = A_W + B_W;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [SUM_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));
  localparam signed [SUM_W-1:0] ROUND = (SHIFT > 0) ? (1 <<< (SHIFT - 1)) : 0;

  reg signed  [PROD_W-1:0] cm_rr_s1;
  reg signed  [PROD_W-1:0] cm_ii_s1;
  reg signed  [PROD_W-1:0] cm_ri_s1;
  reg signed  [PROD_W-1:0] cm_ir_s1;
  reg signed  [ SUM_W-1:0] cm_re_s2;
  reg signed  [ SUM_W-1:0] cm_im_s2;
  wire signed [ SUM_W-1:0] cm_re_shift_s2;
  wire signed [ SUM_W-1:0] cm_im_shift_s2;

  // form the four products
  always @(posedge clk) begin
    cm_rr_s1 <= a_re * b_re;
    cm_ii_s1 <= a_im * b_im;
    cm_ri_s1 <= a_re * b_im;
    cm_ir_s1 <= a_im * b_re;
  end

  // add with the rounding constant
  always @(posedge clk) begin
    cm_re_s2 <= cm_rr_s1 - cm_ii_s1 + ROUND;
    cm_im_s2 <= cm_ri_s1 + cm_ir_s1 + ROUND;
  end

  assign cm_re_shift_s2 = cm_re_s2 >>> SHIFT;
  assign cm_im_shift_s2 = cm_im_s2 >>> SHIFT;

  // saturate to the output width
  always @(posedge clk) begin
    if (cm_re_shift_s2 > OUT_MAX) begin
      p_re <= OUT_MAX[OUT_W-1:0];
    end else if (cm_re_shift_s2 < OUT_MIN) begin
      p_re <= OUT_MIN[OUT_W-1:0];
    end else begin
      p_re <= cm_re_shift_s2[OUT_W-1:0];
    end
    if (cm_im_shift_s2 > OUT_MAX) begin
      p_im <= OUT_MAX[OUT_W-1:0];
    end else if (cm_im_shift_s2 < OUT_MIN) begin
      p_im <= OUT_MIN[OUT_W-1:0];
    end else begin
      p_im <= cm_im_shift_s2[OUT_W-1:0];
    end
  end

endmodule

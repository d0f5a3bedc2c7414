// Butterfly FIR lane

module zm_mimo_lane #(
    parameter NTAPS = 15
) (
    input  wire                  clk,
    input  wire [  NTAPS*12-1:0] fl_x_re,
    input  wire [  NTAPS*12-1:0] fl_x_im,
    input  wire [  NTAPS*12-1:0] fl_y_re,
    input  wire [  NTAPS*12-1:0] fl_y_im,
    input  wire [4*NTAPS*16-1:0] fl_taps_re,
    input  wire [4*NTAPS*16-1:0] fl_taps_im,
    input  wire [4*NTAPS*18-1:0] fl_taps3_re,
    input  wire [4*NTAPS*18-1:0] fl_taps3_im,
    input  wire [     NTAPS-1:0] fl_mask_s1,
    output wire [          11:0] fl_out_x_re,
    output wire [          11:0] fl_out_x_im,
    output wire [          11:0] fl_out_y_re,
    output wire [          11:0] fl_out_y_im
);

  localparam SAMPLE_W = 12;
  localparam TAP_W = 16;
  localparam TRIPLE_W = TAP_W + 2;
  localparam DIGITS_W = 5 * SAMPLE_W / 3;
  localparam TAP_SHIFT = 14;
  localparam TERM_W = SAMPLE_W + TAP_W + 2;
  localparam SUM_W = TERM_W + 6;
  localparam OUT_W = 4 * SAMPLE_W;
  localparam signed [SUM_W-1:0] OUT_MAX = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] OUT_MIN = -(1 <<< (SAMPLE_W - 1));
  localparam FILTER_XX = 0;
  localparam FILTER_XY = 1;
  localparam FILTER_YX = 2;
  localparam FILTER_YY = 3;
  localparam [3:0] REAL_SIGNS = 4'b1010;
  localparam [3:0] IMAG_SIGNS = 4'b0000;

  wire        [NTAPS*TERM_W-1:0] fl_terms_x_re_s1;
  wire        [NTAPS*TERM_W-1:0] fl_terms_x_im_s1;
  wire        [NTAPS*TERM_W-1:0] fl_terms_y_re_s1;
  wire        [NTAPS*TERM_W-1:0] fl_terms_y_im_s1;
  wire signed [       SUM_W-1:0] fl_sum_x_re_s4;
  wire signed [       SUM_W-1:0] fl_sum_x_im_s4;
  wire signed [       SUM_W-1:0] fl_sum_y_re_s4;
  wire signed [       SUM_W-1:0] fl_sum_y_im_s4;
  reg         [       OUT_W-1:0] fl_out_s5;
  wire        [       OUT_W-1:0] fl_out_s7;

  // one exact four-product term per tap and output part
  genvar tap;
  generate
    for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
      wire        [4*DIGITS_W-1:0] fl_digits;
      wire        [     TAP_W-1:0] fl_xx_re;
      wire        [     TAP_W-1:0] fl_xx_im;
      wire        [     TAP_W-1:0] fl_xy_re;
      wire        [     TAP_W-1:0] fl_xy_im;
      wire        [     TAP_W-1:0] fl_yx_re;
      wire        [     TAP_W-1:0] fl_yx_im;
      wire        [     TAP_W-1:0] fl_yy_re;
      wire        [     TAP_W-1:0] fl_yy_im;
      wire        [  TRIPLE_W-1:0] fl_xx3_re;
      wire        [  TRIPLE_W-1:0] fl_xx3_im;
      wire        [  TRIPLE_W-1:0] fl_xy3_re;
      wire        [  TRIPLE_W-1:0] fl_xy3_im;
      wire        [  TRIPLE_W-1:0] fl_yx3_re;
      wire        [  TRIPLE_W-1:0] fl_yx3_im;
      wire        [  TRIPLE_W-1:0] fl_yy3_re;
      wire        [  TRIPLE_W-1:0] fl_yy3_im;
      wire signed [    TERM_W-1:0] fl_x_re_s1;
      wire signed [    TERM_W-1:0] fl_x_im_s1;
      wire signed [    TERM_W-1:0] fl_y_re_s1;
      wire signed [    TERM_W-1:0] fl_y_im_s1;

      // recode each sample once for its four sums
      zm_mimo_recode #(
          .A_W(SAMPLE_W)
      ) u_recode_x_re (
          .rc_sample(fl_x_re[tap*SAMPLE_W+:SAMPLE_W]),
          .rc_digits(fl_digits[0*DIGITS_W+:DIGITS_W])
      );

      zm_mimo_recode #(
          .A_W(SAMPLE_W)
      ) u_recode_x_im (
          .rc_sample(fl_x_im[tap*SAMPLE_W+:SAMPLE_W]),
          .rc_digits(fl_digits[1*DIGITS_W+:DIGITS_W])
      );

      zm_mimo_recode #(
          .A_W(SAMPLE_W)
      ) u_recode_y_re (
          .rc_sample(fl_y_re[tap*SAMPLE_W+:SAMPLE_W]),
          .rc_digits(fl_digits[2*DIGITS_W+:DIGITS_W])
      );

      zm_mimo_recode #(
          .A_W(SAMPLE_W)
      ) u_recode_y_im (
          .rc_sample(fl_y_im[tap*SAMPLE_W+:SAMPLE_W]),
          .rc_digits(fl_digits[3*DIGITS_W+:DIGITS_W])
      );

      assign fl_xx_re  = fl_taps_re[(FILTER_XX*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_xx_im  = fl_taps_im[(FILTER_XX*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_xy_re  = fl_taps_re[(FILTER_XY*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_xy_im  = fl_taps_im[(FILTER_XY*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_yx_re  = fl_taps_re[(FILTER_YX*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_yx_im  = fl_taps_im[(FILTER_YX*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_yy_re  = fl_taps_re[(FILTER_YY*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_yy_im  = fl_taps_im[(FILTER_YY*NTAPS+tap)*TAP_W+:TAP_W];
      assign fl_xx3_re = fl_taps3_re[(FILTER_XX*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_xx3_im = fl_taps3_im[(FILTER_XX*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_xy3_re = fl_taps3_re[(FILTER_XY*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_xy3_im = fl_taps3_im[(FILTER_XY*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_yx3_re = fl_taps3_re[(FILTER_YX*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_yx3_im = fl_taps3_im[(FILTER_YX*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_yy3_re = fl_taps3_re[(FILTER_YY*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];
      assign fl_yy3_im = fl_taps3_im[(FILTER_YY*NTAPS+tap)*TRIPLE_W+:TRIPLE_W];

      // X: hxx x + hxy y
      zm_mimo_dot #(
          .A_W   (SAMPLE_W),
          .B_W   (TAP_W),
          .OUT_W (TERM_W),
          .NEGATE(REAL_SIGNS)
      ) u_x_re (
          .clk      (clk),
          .dt_digits(fl_digits),
          .dt_b     ({fl_xy_im, fl_xy_re, fl_xx_im, fl_xx_re}),
          .dt_b3    ({fl_xy3_im, fl_xy3_re, fl_xx3_im, fl_xx3_re}),
          .dt_sum_s1(fl_x_re_s1)
      );

      zm_mimo_dot #(
          .A_W   (SAMPLE_W),
          .B_W   (TAP_W),
          .OUT_W (TERM_W),
          .NEGATE(IMAG_SIGNS)
      ) u_x_im (
          .clk      (clk),
          .dt_digits(fl_digits),
          .dt_b     ({fl_xy_re, fl_xy_im, fl_xx_re, fl_xx_im}),
          .dt_b3    ({fl_xy3_re, fl_xy3_im, fl_xx3_re, fl_xx3_im}),
          .dt_sum_s1(fl_x_im_s1)
      );

      // Y: hyx x + hyy y
      zm_mimo_dot #(
          .A_W   (SAMPLE_W),
          .B_W   (TAP_W),
          .OUT_W (TERM_W),
          .NEGATE(REAL_SIGNS)
      ) u_y_re (
          .clk      (clk),
          .dt_digits(fl_digits),
          .dt_b     ({fl_yy_im, fl_yy_re, fl_yx_im, fl_yx_re}),
          .dt_b3    ({fl_yy3_im, fl_yy3_re, fl_yx3_im, fl_yx3_re}),
          .dt_sum_s1(fl_y_re_s1)
      );

      zm_mimo_dot #(
          .A_W   (SAMPLE_W),
          .B_W   (TAP_W),
          .OUT_W (TERM_W),
          .NEGATE(IMAG_SIGNS)
      ) u_y_im (
          .clk      (clk),
          .dt_digits(fl_digits),
          .dt_b     ({fl_yy_re, fl_yy_im, fl_yx_re, fl_yx_im}),
          .dt_b3    ({fl_yy3_re, fl_yy3_im, fl_yx3_re, fl_yx3_im}),
          .dt_sum_s1(fl_y_im_s1)
      );

      // drop inactive taps
      assign fl_terms_x_re_s1[tap*TERM_W+:TERM_W] = fl_mask_s1[tap] ? fl_x_re_s1 : {TERM_W{1'b0}};
      assign fl_terms_x_im_s1[tap*TERM_W+:TERM_W] = fl_mask_s1[tap] ? fl_x_im_s1 : {TERM_W{1'b0}};
      assign fl_terms_y_re_s1[tap*TERM_W+:TERM_W] = fl_mask_s1[tap] ? fl_y_re_s1 : {TERM_W{1'b0}};
      assign fl_terms_y_im_s1[tap*TERM_W+:TERM_W] = fl_mask_s1[tap] ? fl_y_im_s1 : {TERM_W{1'b0}};
    end
  endgenerate

  // sum each output part with the rounding constant
  zm_mimo_sum #(
      .N    (NTAPS),
      .IN_W (TERM_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_x_re (
      .clk   (clk),
      .sm_in (fl_terms_x_re_s1),
      .sm_out(fl_sum_x_re_s4)
  );

  zm_mimo_sum #(
      .N    (NTAPS),
      .IN_W (TERM_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_x_im (
      .clk   (clk),
      .sm_in (fl_terms_x_im_s1),
      .sm_out(fl_sum_x_im_s4)
  );

  zm_mimo_sum #(
      .N    (NTAPS),
      .IN_W (TERM_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_y_re (
      .clk   (clk),
      .sm_in (fl_terms_y_re_s1),
      .sm_out(fl_sum_y_re_s4)
  );

  zm_mimo_sum #(
      .N    (NTAPS),
      .IN_W (TERM_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_y_im (
      .clk   (clk),
      .sm_in (fl_terms_y_im_s1),
      .sm_out(fl_sum_y_im_s4)
  );

  // drop the tap scale and saturate
  // The two clocks after the saturation keep the lane at seven clocks,
  // the FIR latency of the unit, and sit on the 12-bit outputs where they
  // cost the fewest flops.
  always @(posedge clk) begin
    fl_out_s5 <= {
      saturate(fl_sum_y_im_s4 >>> TAP_SHIFT),
      saturate(fl_sum_y_re_s4 >>> TAP_SHIFT),
      saturate(fl_sum_x_im_s4 >>> TAP_SHIFT),
      saturate(fl_sum_x_re_s4 >>> TAP_SHIFT)
    };
  end

  zm_delay #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out_pad (
      .clk   (clk),
      .dl_in (fl_out_s5),
      .dl_out(fl_out_s7)
  );

  assign fl_out_x_re = fl_out_s7[0*SAMPLE_W+:SAMPLE_W];
  assign fl_out_x_im = fl_out_s7[1*SAMPLE_W+:SAMPLE_W];
  assign fl_out_y_re = fl_out_s7[2*SAMPLE_W+:SAMPLE_W];
  assign fl_out_y_im = fl_out_s7[3*SAMPLE_W+:SAMPLE_W];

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

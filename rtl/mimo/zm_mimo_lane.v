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
    input  wire [     NTAPS-1:0] fl_mask_s3,
    output reg  [          11:0] fl_out_x_re,
    output reg  [          11:0] fl_out_x_im,
    output reg  [          11:0] fl_out_y_re,
    output reg  [          11:0] fl_out_y_im
);

  localparam SAMPLE_W = 12;
  localparam TAP_W = 16;
  localparam TAP_SHIFT = 14;
  localparam PROD_W = SAMPLE_W + TAP_W;
  localparam TERMS = 2 * NTAPS;
  localparam SUM_W = PROD_W + 6;
  localparam signed [SUM_W-1:0] OUT_MAX = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] OUT_MIN = -(1 <<< (SAMPLE_W - 1));
  localparam FILTER_XX = 0;
  localparam FILTER_XY = 1;

  wire [TERMS*PROD_W-1:0] fl_terms_x_re_s3;
  wire [TERMS*PROD_W-1:0] fl_terms_x_im_s3;
  wire [TERMS*PROD_W-1:0] fl_terms_y_re_s3;
  wire [TERMS*PROD_W-1:0] fl_terms_y_im_s3;
  wire signed [SUM_W-1:0] fl_sum_x_re_s6;
  wire signed [SUM_W-1:0] fl_sum_x_im_s6;
  wire signed [SUM_W-1:0] fl_sum_y_re_s6;
  wire signed [SUM_W-1:0] fl_sum_y_im_s6;

  // exact products, inactive taps forced to zero
  genvar tap;
  genvar filter;
  generate
    for (filter = 0; filter < 4; filter = filter + 1) begin : g_filter
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
        wire [PROD_W-1:0] fl_prod_re_s3;
        wire [PROD_W-1:0] fl_prod_im_s3;
        wire [PROD_W-1:0] fl_term_re_s3;
        wire [PROD_W-1:0] fl_term_im_s3;
        localparam TERM = (filter % 2) * NTAPS + tap;

        zm_cmul #(
            .A_W  (SAMPLE_W),
            .B_W  (TAP_W),
            .OUT_W(PROD_W),
            .SHIFT(0)
        ) u_cmul (
            .clk(clk),
            .a_re((filter % 2 == 0) ? fl_x_re[tap*SAMPLE_W+:SAMPLE_W] :
                                      fl_y_re[tap*SAMPLE_W+:SAMPLE_W]),
            .a_im((filter % 2 == 0) ? fl_x_im[tap*SAMPLE_W+:SAMPLE_W] :
                                      fl_y_im[tap*SAMPLE_W+:SAMPLE_W]),
            .b_re(fl_taps_re[(filter*NTAPS+tap)*TAP_W+:TAP_W]),
            .b_im(fl_taps_im[(filter*NTAPS+tap)*TAP_W+:TAP_W]),
            .p_re(fl_prod_re_s3),
            .p_im(fl_prod_im_s3)
        );

        assign fl_term_re_s3 = fl_mask_s3[tap] ? fl_prod_re_s3 : {PROD_W{1'b0}};
        assign fl_term_im_s3 = fl_mask_s3[tap] ? fl_prod_im_s3 : {PROD_W{1'b0}};

        if (filter == FILTER_XX || filter == FILTER_XY) begin : g_to_x
          assign fl_terms_x_re_s3[TERM*PROD_W+:PROD_W] = fl_term_re_s3;
          assign fl_terms_x_im_s3[TERM*PROD_W+:PROD_W] = fl_term_im_s3;
        end else begin : g_to_y
          assign fl_terms_y_re_s3[TERM*PROD_W+:PROD_W] = fl_term_re_s3;
          assign fl_terms_y_im_s3[TERM*PROD_W+:PROD_W] = fl_term_im_s3;
        end
      end
    end
  endgenerate

  // sum each output part with the rounding constant
  zm_mimo_sum #(
      .N    (TERMS),
      .IN_W (PROD_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_x_re (
      .clk   (clk),
      .sm_in (fl_terms_x_re_s3),
      .sm_out(fl_sum_x_re_s6)
  );

  zm_mimo_sum #(
      .N    (TERMS),
      .IN_W (PROD_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_x_im (
      .clk   (clk),
      .sm_in (fl_terms_x_im_s3),
      .sm_out(fl_sum_x_im_s6)
  );

  zm_mimo_sum #(
      .N    (TERMS),
      .IN_W (PROD_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_y_re (
      .clk   (clk),
      .sm_in (fl_terms_y_re_s3),
      .sm_out(fl_sum_y_re_s6)
  );

  zm_mimo_sum #(
      .N    (TERMS),
      .IN_W (PROD_W),
      .ROUND(1 << (TAP_SHIFT - 1))
  ) u_sum_y_im (
      .clk   (clk),
      .sm_in (fl_terms_y_im_s3),
      .sm_out(fl_sum_y_im_s6)
  );

  // drop the tap scale and saturate
  always @(posedge clk) begin
    fl_out_x_re <= saturate(fl_sum_x_re_s6 >>> TAP_SHIFT);
    fl_out_x_im <= saturate(fl_sum_x_im_s6 >>> TAP_SHIFT);
    fl_out_y_re <= saturate(fl_sum_y_re_s6 >>> TAP_SHIFT);
    fl_out_y_im <= saturate(fl_sum_y_im_s6 >>> TAP_SHIFT);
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

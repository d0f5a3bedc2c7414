// Unitary matrix step

module zm_adapt_skew (
    input wire clk,

    input  wire [    16:0] sk_k_re,
    input  wire [    16:0] sk_k_im,
    input  wire [    16:0] sk_d,
    input  wire [2*16-1:0] sk_e,
    input  wire [4*16-1:0] sk_b_re,
    input  wire [4*16-1:0] sk_b_im,
    output wire [4*34-1:0] sk_p_re,
    output wire [4*34-1:0] sk_p_im
);

  localparam K_W = 17;
  localparam W = 16;
  localparam PROD_W = K_W + W;
  localparam SUM_W = 34;

  genvar col;

  // K = [e0 + j d, k; -conj(k), e1 - j d], column col of K B
  generate
    for (col = 0; col < 2; col = col + 1) begin : g_col
      wire signed [K_W-1:0] k_re = sk_k_re;
      wire signed [K_W-1:0] k_im = sk_k_im;
      wire signed [K_W-1:0] d = sk_d;
      wire signed [  W-1:0] e0 = sk_e[0+:W];
      wire signed [  W-1:0] e1 = sk_e[W+:W];
      wire signed [  W-1:0] b0_re = sk_b_re[col*W+:W];
      wire signed [  W-1:0] b0_im = sk_b_im[col*W+:W];
      wire signed [  W-1:0] b1_re = sk_b_re[(2+col)*W+:W];
      wire signed [  W-1:0] b1_im = sk_b_im[(2+col)*W+:W];

      reg signed [PROD_W-1:0] d_b0re_s1, d_b0im_s1, d_b1re_s1, d_b1im_s1;
      reg signed [PROD_W-1:0] kr_b1re_s1, ki_b1im_s1, kr_b1im_s1, ki_b1re_s1;
      reg signed [PROD_W-1:0] kr_b0re_s1, ki_b0im_s1, kr_b0im_s1, ki_b0re_s1;
      reg signed [PROD_W-1:0] e_b0re_s1, e_b0im_s1, e_b1re_s1, e_b1im_s1;
      reg signed [SUM_W-1:0] top_re_s2, top_im_s2, bottom_re_s2, bottom_im_s2;

      // products
      always @(posedge clk) begin
        d_b0re_s1  <= d * b0_re;
        d_b0im_s1  <= d * b0_im;
        d_b1re_s1  <= d * b1_re;
        d_b1im_s1  <= d * b1_im;
        kr_b1re_s1 <= k_re * b1_re;
        ki_b1im_s1 <= k_im * b1_im;
        kr_b1im_s1 <= k_re * b1_im;
        ki_b1re_s1 <= k_im * b1_re;
        kr_b0re_s1 <= k_re * b0_re;
        ki_b0im_s1 <= k_im * b0_im;
        kr_b0im_s1 <= k_re * b0_im;
        ki_b0re_s1 <= k_im * b0_re;
        e_b0re_s1  <= e0 * b0_re;
        e_b0im_s1  <= e0 * b0_im;
        e_b1re_s1  <= e1 * b1_re;
        e_b1im_s1  <= e1 * b1_im;
      end

      // row 0: (e0 + j d) b0 + k b1, row 1: -conj(k) b0 + (e1 - j d) b1
      always @(posedge clk) begin
        top_re_s2 <= (widen(
            kr_b1re_s1
        ) - widen(
            ki_b1im_s1
        )) + (widen(
            e_b0re_s1
        ) - widen(
            d_b0im_s1
        ));
        top_im_s2 <= (widen(
            kr_b1im_s1
        ) + widen(
            ki_b1re_s1
        )) + (widen(
            e_b0im_s1
        ) + widen(
            d_b0re_s1
        ));
        bottom_re_s2 <= (widen(
            e_b1re_s1
        ) + widen(
            d_b1im_s1
        )) - (widen(
            kr_b0re_s1
        ) + widen(
            ki_b0im_s1
        ));
        bottom_im_s2 <= (widen(
            ki_b0re_s1
        ) - widen(
            kr_b0im_s1
        )) + (widen(
            e_b1im_s1
        ) - widen(
            d_b1re_s1
        ));
      end

      assign sk_p_re[col*SUM_W+:SUM_W] = top_re_s2;
      assign sk_p_im[col*SUM_W+:SUM_W] = top_im_s2;
      assign sk_p_re[(2+col)*SUM_W+:SUM_W] = bottom_re_s2;
      assign sk_p_im[(2+col)*SUM_W+:SUM_W] = bottom_im_s2;
    end
  endgenerate

  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {value[PROD_W-1], value};
    end
  endfunction

endmodule

// Ingress sample: Gram-Schmidt, AGC and block-sum terms

module zm_ingress_sample #(
    parameter STAT = 1
) (
    input  wire               clk,
    input  wire signed [15:0] sa_coef_a,
    input  wire signed [15:0] sa_coef_b,
    input  wire        [15:0] sa_coef_g,
    input  wire signed [ 7:0] sa_di_s2,
    input  wire signed [ 7:0] sa_dq_s2,
    input  wire signed [12:0] sa_vi_s3,
    input  wire signed [12:0] sa_vq_s3,
    output reg signed  [11:0] sa_out_i_s7,
    output reg signed  [11:0] sa_out_q_s7,
    output reg         [ 2:0] sa_clip_s3,
    output wire signed [17:0] sa_raw_s3,
    output wire signed [12:0] sa_i_s6,
    output wire signed [12:0] sa_q_s6,
    output wire signed [26:0] sa_ii_s6,
    output wire signed [26:0] sa_qq_s6,
    output wire signed [26:0] sa_iq_s6,
    output wire signed [24:0] sa_out_s8
);

  wire signed [16:0] sa_gain;
  wire signed [29:0] sa_gsop_sum;
  wire signed [15:0] sa_gsop_shift;
  wire signed [29:0] sa_agc_round_i;
  wire signed [29:0] sa_agc_round_q;
  reg signed  [28:0] sa_prod_a_s4;
  reg signed  [28:0] sa_prod_b_s4;
  reg signed  [12:0] sa_vi_s4;
  reg signed  [12:0] sa_gi_s5;
  reg signed  [12:0] sa_gq_s5;
  reg signed  [29:0] sa_mi_s6;
  reg signed  [29:0] sa_mq_s6;

  assign sa_gain = {1'b0, sa_coef_g};

  // count clipped ADC samples
  always @(posedge clk) begin
    sa_clip_s3 <= {2'b00, (sa_di_s2 == -8'sd128) || (sa_di_s2 == 8'sd127)} +
        {2'b00, (sa_dq_s2 == -8'sd128) || (sa_dq_s2 == 8'sd127)};
  end

  // orthogonalize the quadrature lane
  always @(posedge clk) begin
    sa_prod_a_s4 <= sa_coef_a * sa_vq_s3;
    sa_prod_b_s4 <= sa_coef_b * sa_vi_s3;
    sa_vi_s4 <= sa_vi_s3;
  end

  assign sa_gsop_sum = ($signed(
      {sa_prod_a_s4[28], sa_prod_a_s4}
  ) + $signed(
      {sa_prod_b_s4[28], sa_prod_b_s4}
  ) + 30'sd8192) >>> 14;
  assign sa_gsop_shift = sa_gsop_sum[15:0];

  always @(posedge clk) begin
    sa_gi_s5 <= sa_vi_s4;
    if (sa_gsop_sum > 30'sd4095) begin
      sa_gq_s5 <= 13'sd4095;
    end else if (sa_gsop_sum < -30'sd4096) begin
      sa_gq_s5 <= -13'sd4096;
    end else begin
      sa_gq_s5 <= sa_gsop_shift[12:0];
    end
  end

  // scale to the target level
  always @(posedge clk) begin
    sa_mi_s6 <= sa_gain * sa_gi_s5;
    sa_mq_s6 <= sa_gain * sa_gq_s5;
  end

  assign sa_agc_round_i = (sa_mi_s6 + 30'sd512) >>> 10;
  assign sa_agc_round_q = (sa_mq_s6 + 30'sd512) >>> 10;

  always @(posedge clk) begin
    sa_out_i_s7 <= (sa_agc_round_i > 30'sd2047) ? 12'sd2047 :
        (sa_agc_round_i < -30'sd2048) ? -12'sd2048 : sa_agc_round_i[11:0];
    sa_out_q_s7 <= (sa_agc_round_q > 30'sd2047) ? 12'sd2047 :
        (sa_agc_round_q < -30'sd2048) ? -12'sd2048 : sa_agc_round_q[11:0];
  end

  // block-sum terms, on the statistics lanes only
  generate
    if (STAT != 0) begin : g_stat
      wire signed [15:0] sa_di_square;
      wire signed [15:0] sa_dq_square;
      wire signed [25:0] sa_ii_product;
      wire signed [25:0] sa_qq_product;
      wire signed [25:0] sa_iq_product;
      wire signed [23:0] sa_oi_square;
      wire signed [23:0] sa_oq_square;
      reg signed  [17:0] sa_raw_term_s3;
      reg signed  [12:0] sa_i_term_s6;
      reg signed  [12:0] sa_q_term_s6;
      reg signed  [26:0] sa_ii_term_s6;
      reg signed  [26:0] sa_qq_term_s6;
      reg signed  [26:0] sa_iq_term_s6;
      reg signed  [24:0] sa_out_term_s8;

      assign sa_di_square  = sa_di_s2 * sa_di_s2;
      assign sa_dq_square  = sa_dq_s2 * sa_dq_s2;
      assign sa_ii_product = sa_gi_s5 * sa_gi_s5;
      assign sa_qq_product = sa_gq_s5 * sa_gq_s5;
      assign sa_iq_product = sa_gi_s5 * sa_gq_s5;
      assign sa_oi_square  = sa_out_i_s7 * sa_out_i_s7;
      assign sa_oq_square  = sa_out_q_s7 * sa_out_q_s7;

      always @(posedge clk) begin
        sa_raw_term_s3 <= {{2{sa_di_square[15]}}, sa_di_square} + {{2{sa_dq_square[15]}}, sa_dq_square};
        sa_i_term_s6 <= sa_gi_s5;
        sa_q_term_s6 <= sa_gq_s5;
        sa_ii_term_s6 <= {sa_ii_product[25], sa_ii_product};
        sa_qq_term_s6 <= {sa_qq_product[25], sa_qq_product};
        sa_iq_term_s6 <= {sa_iq_product[25], sa_iq_product};
        sa_out_term_s8 <= {sa_oi_square[23], sa_oi_square} + {sa_oq_square[23], sa_oq_square};
      end

      assign sa_raw_s3 = sa_raw_term_s3;
      assign sa_i_s6   = sa_i_term_s6;
      assign sa_q_s6   = sa_q_term_s6;
      assign sa_ii_s6  = sa_ii_term_s6;
      assign sa_qq_s6  = sa_qq_term_s6;
      assign sa_iq_s6  = sa_iq_term_s6;
      assign sa_out_s8 = sa_out_term_s8;
    end else begin : g_no_stat
      assign sa_raw_s3 = 18'sd0;
      assign sa_i_s6   = 13'sd0;
      assign sa_q_s6   = 13'sd0;
      assign sa_ii_s6  = 27'sd0;
      assign sa_qq_s6  = 27'sd0;
      assign sa_iq_s6  = 27'sd0;
      assign sa_out_s8 = 25'sd0;
    end
  endgenerate

endmodule

// Cubic Farrow lane

module zm_tr_farrow_lane #(
    parameter P = 64,
    parameter RANGE = 8
) (
    input  wire                            clk,
    input  wire       [(2*RANGE+4)*12-1:0] fl_win_s1,
    input  wire       [               4:0] fl_sel_s1,
    input  wire       [               7:0] fl_mu_s4,
    input  wire       [               7:0] fl_mu_s6,
    input  wire       [               7:0] fl_mu_s8,
    output reg signed [              11:0] fl_y_s12
);

  `include "zm_tr.vh"

  localparam signed [15:0] ONE_SIXTH = ZM_TR_ONE_SIXTH;

  wire signed [ZM_TR_MU_W:0] fl_mu_signed_s4;
  wire signed [ZM_TR_MU_W:0] fl_mu_signed_s6;
  wire signed [ZM_TR_MU_W:0] fl_mu_signed_s8;

  reg signed [11:0] fl_a_s2;
  reg signed [11:0] fl_b_s2;
  reg signed [11:0] fl_c_s2;
  reg signed [11:0] fl_d_s2;
  reg signed [12:0] fl_p_s3;
  reg signed [12:0] fl_q_s3;
  reg signed [12:0] fl_r_s3;
  reg signed [13:0] fl_u_s3;
  reg signed [13:0] fl_v_s3;
  reg signed [11:0] fl_b_s3;
  reg signed [14:0] fl_h3_s4;
  reg signed [15:0] fl_g2_s4;
  reg signed [15:0] fl_g1_s4;
  reg signed [14:0] fl_b6_s4;
  reg signed [23:0] fl_m3_s5;
  reg signed [15:0] fl_g2_s5;
  reg signed [15:0] fl_g1_s5;
  reg signed [14:0] fl_b6_s5;
  reg signed [16:0] fl_h2_s6;
  reg signed [15:0] fl_g1_s6;
  reg signed [14:0] fl_b6_s6;
  reg signed [25:0] fl_m2_s7;
  reg signed [15:0] fl_g1_s7;
  reg signed [14:0] fl_b6_s7;
  reg signed [17:0] fl_h1_s8;
  reg signed [14:0] fl_b6_s8;
  reg signed [26:0] fl_m1_s9;
  reg signed [14:0] fl_b6_s9;
  reg signed [17:0] fl_h0_s10;
  reg signed [32:0] fl_prod_s11;
  wire signed [32:0] fl_rounded;
  wire signed [13:0] fl_w_s3;

  assign fl_mu_signed_s4 = {1'b0, fl_mu_s4};
  assign fl_mu_signed_s6 = {1'b0, fl_mu_s6};
  assign fl_mu_signed_s8 = {1'b0, fl_mu_s8};

  // select the four neighbours
  // The select stays within 0 to 2 RANGE because the loop wraps the offset
  // inside the elastic range, so the lane needs only 2 RANGE + 4 samples.
  always @(posedge clk) begin
    fl_a_s2 <= fl_win_s1[(fl_sel_s1)*12+:12];
    fl_b_s2 <= fl_win_s1[(fl_sel_s1+1)*12+:12];
    fl_c_s2 <= fl_win_s1[(fl_sel_s1+2)*12+:12];
    fl_d_s2 <= fl_win_s1[(fl_sel_s1+3)*12+:12];
  end

  // form the Farrow coefficients, six times scaled
  always @(posedge clk) begin
    fl_p_s3 <= {fl_d_s2[11], fl_d_s2} - {fl_a_s2[11], fl_a_s2};
    fl_q_s3 <= {fl_b_s2[11], fl_b_s2} - {fl_c_s2[11], fl_c_s2};
    fl_r_s3 <= {fl_a_s2[11], fl_a_s2} + {fl_c_s2[11], fl_c_s2};
    fl_u_s3 <= {fl_c_s2[11], fl_c_s2, 1'b0} - {{2{fl_b_s2[11]}}, fl_b_s2};
    fl_v_s3 <= {fl_a_s2[11], fl_a_s2, 1'b0} + {{2{fl_d_s2[11]}}, fl_d_s2};
    fl_b_s3 <= fl_b_s2;
  end

  assign fl_w_s3 = {fl_r_s3[12], fl_r_s3} - {fl_b_s3[11], fl_b_s3, 1'b0};

  always @(posedge clk) begin
    fl_h3_s4 <= {{2{fl_p_s3[12]}}, fl_p_s3} + {{2{fl_q_s3[12]}}, fl_q_s3} +
        {fl_q_s3[12], fl_q_s3, 1'b0};
    fl_g2_s4 <= {{2{fl_w_s3[13]}}, fl_w_s3} + {fl_w_s3[13], fl_w_s3, 1'b0};
    fl_g1_s4 <= {{2{fl_u_s3[13]}}, fl_u_s3} + {fl_u_s3[13], fl_u_s3, 1'b0} -
        {{2{fl_v_s3[13]}}, fl_v_s3};
    fl_b6_s4 <= {fl_b_s3[11], fl_b_s3, 2'b00} + {{2{fl_b_s3[11]}}, fl_b_s3, 1'b0};
  end

  // evaluate by Horner
  always @(posedge clk) begin
    fl_m3_s5  <= fl_h3_s4 * fl_mu_signed_s4;
    fl_g2_s5  <= fl_g2_s4;
    fl_g1_s5  <= fl_g1_s4;
    fl_b6_s5  <= fl_b6_s4;

    fl_h2_s6  <= {fl_g2_s5[15], fl_g2_s5} + {fl_m3_s5[23], fl_m3_s5[23:8]};
    fl_g1_s6  <= fl_g1_s5;
    fl_b6_s6  <= fl_b6_s5;

    fl_m2_s7  <= fl_h2_s6 * fl_mu_signed_s6;
    fl_g1_s7  <= fl_g1_s6;
    fl_b6_s7  <= fl_b6_s6;

    fl_h1_s8  <= {{2{fl_g1_s7[15]}}, fl_g1_s7} + fl_m2_s7[25:8];
    fl_b6_s8  <= fl_b6_s7;

    fl_m1_s9  <= fl_h1_s8 * fl_mu_signed_s8;
    fl_b6_s9  <= fl_b6_s8;

    fl_h0_s10 <= {{3{fl_b6_s9[14]}}, fl_b6_s9} + fl_m1_s9[25:8];
  end

  // divide by six and saturate
  assign fl_rounded = (fl_prod_s11 + 33'sd32768) >>> 16;

  always @(posedge clk) begin
    fl_prod_s11 <= fl_h0_s10 * ONE_SIXTH;
    if (fl_rounded > 33'sd2047) begin
      fl_y_s12 <= 12'sd2047;
    end else if (fl_rounded < -33'sd2048) begin
      fl_y_s12 <= -12'sd2048;
    end else begin
      fl_y_s12 <= fl_rounded[11:0];
    end
  end

endmodule

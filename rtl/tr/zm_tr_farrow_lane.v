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

  wire signed [ZM_TR_MU_W:0] mu_s4;
  wire signed [ZM_TR_MU_W:0] mu_s6;
  wire signed [ZM_TR_MU_W:0] mu_s8;

  reg signed [11:0] a_s2;
  reg signed [11:0] b_s2;
  reg signed [11:0] c_s2;
  reg signed [11:0] d_s2;
  reg signed [12:0] p_s3;
  reg signed [12:0] q_s3;
  reg signed [12:0] r_s3;
  reg signed [13:0] u_s3;
  reg signed [13:0] v_s3;
  reg signed [11:0] b_s3;
  reg signed [14:0] h3_s4;
  reg signed [15:0] g2_s4;
  reg signed [15:0] g1_s4;
  reg signed [14:0] b6_s4;
  reg signed [23:0] m3_s5;
  reg signed [15:0] g2_s5;
  reg signed [15:0] g1_s5;
  reg signed [14:0] b6_s5;
  reg signed [16:0] h2_s6;
  reg signed [15:0] g1_s6;
  reg signed [14:0] b6_s6;
  reg signed [25:0] m2_s7;
  reg signed [15:0] g1_s7;
  reg signed [14:0] b6_s7;
  reg signed [17:0] h1_s8;
  reg signed [14:0] b6_s8;
  reg signed [26:0] m1_s9;
  reg signed [14:0] b6_s9;
  reg signed [17:0] h0_s10;
  reg signed [32:0] prod_s11;
  wire signed [32:0] rounded;
  wire signed [13:0] w_s3;

  assign mu_s4 = {1'b0, fl_mu_s4};
  assign mu_s6 = {1'b0, fl_mu_s6};
  assign mu_s8 = {1'b0, fl_mu_s8};

  // select the four neighbours
  // The select stays within 0 to 2 RANGE because the loop wraps the offset
  // inside the elastic range, so the lane needs only 2 RANGE + 4 samples.
  always @(posedge clk) begin
    a_s2 <= fl_win_s1[(fl_sel_s1)*12+:12];
    b_s2 <= fl_win_s1[(fl_sel_s1+1)*12+:12];
    c_s2 <= fl_win_s1[(fl_sel_s1+2)*12+:12];
    d_s2 <= fl_win_s1[(fl_sel_s1+3)*12+:12];
  end

  // form the Farrow coefficients, six times scaled
  always @(posedge clk) begin
    p_s3 <= {d_s2[11], d_s2} - {a_s2[11], a_s2};
    q_s3 <= {b_s2[11], b_s2} - {c_s2[11], c_s2};
    r_s3 <= {a_s2[11], a_s2} + {c_s2[11], c_s2};
    u_s3 <= {c_s2[11], c_s2, 1'b0} - {{2{b_s2[11]}}, b_s2};
    v_s3 <= {a_s2[11], a_s2, 1'b0} + {{2{d_s2[11]}}, d_s2};
    b_s3 <= b_s2;
  end

  assign w_s3 = {r_s3[12], r_s3} - {b_s3[11], b_s3, 1'b0};

  always @(posedge clk) begin
    h3_s4 <= {{2{p_s3[12]}}, p_s3} + {{2{q_s3[12]}}, q_s3} + {q_s3[12], q_s3, 1'b0};
    g2_s4 <= {{2{w_s3[13]}}, w_s3} + {w_s3[13], w_s3, 1'b0};
    g1_s4 <= {{2{u_s3[13]}}, u_s3} + {u_s3[13], u_s3, 1'b0} - {{2{v_s3[13]}}, v_s3};
    b6_s4 <= {b_s3[11], b_s3, 2'b00} + {{2{b_s3[11]}}, b_s3, 1'b0};
  end

  // evaluate by Horner
  always @(posedge clk) begin
    m3_s5  <= h3_s4 * mu_s4;
    g2_s5  <= g2_s4;
    g1_s5  <= g1_s4;
    b6_s5  <= b6_s4;

    h2_s6  <= {g2_s5[15], g2_s5} + {m3_s5[23], m3_s5[23:8]};
    g1_s6  <= g1_s5;
    b6_s6  <= b6_s5;

    m2_s7  <= h2_s6 * mu_s6;
    g1_s7  <= g1_s6;
    b6_s7  <= b6_s6;

    h1_s8  <= {{2{g1_s7[15]}}, g1_s7} + m2_s7[25:8];
    b6_s8  <= b6_s7;

    m1_s9  <= h1_s8 * mu_s8;
    b6_s9  <= b6_s8;

    h0_s10 <= {{3{b6_s9[14]}}, b6_s9} + m1_s9[25:8];
  end

  // divide by six and saturate
  assign rounded = (prod_s11 + 33'sd32768) >>> 16;

  always @(posedge clk) begin
    prod_s11 <= h0_s10 * ONE_SIXTH;
    if (rounded > 33'sd2047) begin
      fl_y_s12 <= 12'sd2047;
    end else if (rounded < -33'sd2048) begin
      fl_y_s12 <= -12'sd2048;
    end else begin
      fl_y_s12 <= rounded[11:0];
    end
  end

endmodule

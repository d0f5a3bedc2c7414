// Blind error and tracker gradient

module zm_adapt_blind #(
    parameter NADAPT = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                 bl_valid,
    input wire                 bl_rde,
    input wire                 bl_qam,
    input wire [NADAPT*12-1:0] bl_xi,
    input wire [NADAPT*12-1:0] bl_xq,
    input wire [NADAPT*12-1:0] bl_yi,
    input wire [NADAPT*12-1:0] bl_yq,

    output wire                 bl_err_valid,
    output reg  [NADAPT*12-1:0] bl_ex_re,
    output reg  [NADAPT*12-1:0] bl_ex_im,
    output reg  [NADAPT*12-1:0] bl_ey_re,
    output reg  [NADAPT*12-1:0] bl_ey_im,
    output reg  [NADAPT*12-1:0] bl_cx_re,
    output reg  [NADAPT*12-1:0] bl_cx_im,
    output reg  [NADAPT*12-1:0] bl_cy_re,
    output reg  [NADAPT*12-1:0] bl_cy_im,

    output wire                 bl_pair_valid,
    output reg  [NADAPT*16-1:0] bl_dp,
    output reg  [NADAPT*16-1:0] bl_w_re,
    output reg  [NADAPT*16-1:0] bl_w_im
);

  localparam SW = 12;
  localparam SQ_W = 2 * SW;
  localparam PW_W = SQ_W + 1;
  localparam D_W = PW_W + 2;
  localparam Q_W = 16;
  localparam EP_W = SW + Q_W;
  localparam PAIR_SHIFT = 9;

  // radii and RDE decision levels, 1.0 = 2^20
  localparam signed [D_W-1:0] R_QPSK = 1048576;
  localparam signed [D_W-1:0] R_QAM = 1384120;
  localparam signed [D_W-1:0] R_INNER = 209715;
  localparam signed [D_W-1:0] R_MIDDLE = 1048576;
  localparam signed [D_W-1:0] R_OUTER = 1887437;
  localparam signed [D_W-1:0] T_LOW = 629146;
  localparam signed [D_W-1:0] T_HIGH = 1468006;

  reg [4:0] bl_valid_q;
  reg bl_rde_s1;
  reg bl_qam_s1;
  reg bl_rde_s2;

  genvar lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bl_valid_q <= 5'd0;
    end else begin
      bl_valid_q <= {bl_valid_q[3:0], bl_valid};
    end
  end

  always @(posedge clk) begin
    bl_rde_s1 <= bl_rde;
    bl_qam_s1 <= bl_qam;
    bl_rde_s2 <= bl_rde_s1;
  end

  generate
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
      wire signed [SW-1:0] bl_xi_s0 = bl_xi[lane*SW+:SW];
      wire signed [SW-1:0] bl_xq_s0 = bl_xq[lane*SW+:SW];
      wire signed [SW-1:0] bl_yi_s0 = bl_yi[lane*SW+:SW];
      wire signed [SW-1:0] bl_yq_s0 = bl_yq[lane*SW+:SW];

      reg signed [SQ_W-1:0] bl_xi_sq_s1;
      reg signed [SQ_W-1:0] bl_xq_sq_s1;
      reg signed [SQ_W-1:0] bl_yi_sq_s1;
      reg signed [SQ_W-1:0] bl_yq_sq_s1;
      reg signed [SQ_W-1:0] bl_cross_ii_s1;
      reg signed [SQ_W-1:0] bl_cross_qq_s1;
      reg signed [SQ_W-1:0] bl_cross_qi_s1;
      reg signed [SQ_W-1:0] bl_cross_iq_s1;
      reg signed [SW-1:0] bl_xi_s1;
      reg signed [SW-1:0] bl_xq_s1;
      reg signed [SW-1:0] bl_yi_s1;
      reg signed [SW-1:0] bl_yq_s1;
      reg signed [SW-1:0] bl_xi_s2;
      reg signed [SW-1:0] bl_xq_s2;
      reg signed [SW-1:0] bl_yi_s2;
      reg signed [SW-1:0] bl_yq_s2;
      reg signed [SW-1:0] bl_xi_s3;
      reg signed [SW-1:0] bl_xq_s3;
      reg signed [SW-1:0] bl_yi_s3;
      reg signed [SW-1:0] bl_yq_s3;
      reg signed [D_W-1:0] bl_dx_cma_s2;
      reg signed [D_W-1:0] bl_dx_inner_s2;
      reg signed [D_W-1:0] bl_dx_middle_s2;
      reg signed [D_W-1:0] bl_dx_outer_s2;
      reg signed [D_W-1:0] bl_dy_cma_s2;
      reg signed [D_W-1:0] bl_dy_inner_s2;
      reg signed [D_W-1:0] bl_dy_middle_s2;
      reg signed [D_W-1:0] bl_dy_outer_s2;
      reg bl_x_low_s2;
      reg bl_x_high_s2;
      reg bl_y_low_s2;
      reg bl_y_high_s2;
      reg signed [Q_W-1:0] bl_dx_s3;
      reg signed [Q_W-1:0] bl_dy_s3;
      reg signed [Q_W-1:0] bl_dx_cma_s3;
      reg signed [Q_W-1:0] bl_dy_cma_s3;
      reg signed [EP_W-1:0] bl_ex_re_s4;
      reg signed [EP_W-1:0] bl_ex_im_s4;
      reg signed [EP_W-1:0] bl_ey_re_s4;
      reg signed [EP_W-1:0] bl_ey_im_s4;
      reg signed [EP_W-1:0] bl_cx_re_s4;
      reg signed [EP_W-1:0] bl_cx_im_s4;
      reg signed [EP_W-1:0] bl_cy_re_s4;
      reg signed [EP_W-1:0] bl_cy_im_s4;

      wire signed [D_W-1:0] bl_dx_s2;
      wire signed [D_W-1:0] bl_dy_s2;
      wire signed [PW_W-1:0] bl_power_x_s1;
      wire signed [PW_W-1:0] bl_power_y_s1;
      wire signed [PW_W-1:0] bl_cross_re_s1;
      wire signed [PW_W-1:0] bl_cross_im_s1;

      // squares and cross products
      always @(posedge clk) begin
        bl_xi_sq_s1 <= bl_xi_s0 * bl_xi_s0;
        bl_xq_sq_s1 <= bl_xq_s0 * bl_xq_s0;
        bl_yi_sq_s1 <= bl_yi_s0 * bl_yi_s0;
        bl_yq_sq_s1 <= bl_yq_s0 * bl_yq_s0;
        bl_cross_ii_s1 <= bl_xi_s0 * bl_yi_s0;
        bl_cross_qq_s1 <= bl_xq_s0 * bl_yq_s0;
        bl_cross_qi_s1 <= bl_xq_s0 * bl_yi_s0;
        bl_cross_iq_s1 <= bl_xi_s0 * bl_yq_s0;
        bl_xi_s1 <= bl_xi_s0;
        bl_xq_s1 <= bl_xq_s0;
        bl_yi_s1 <= bl_yi_s0;
        bl_yq_s1 <= bl_yq_s0;
      end

      assign bl_power_x_s1  = widen_sq(bl_xi_sq_s1) + widen_sq(bl_xq_sq_s1);
      assign bl_power_y_s1  = widen_sq(bl_yi_sq_s1) + widen_sq(bl_yq_sq_s1);
      assign bl_cross_re_s1 = widen_sq(bl_cross_ii_s1) + widen_sq(bl_cross_qq_s1);
      assign bl_cross_im_s1 = widen_sq(bl_cross_qi_s1) - widen_sq(bl_cross_iq_s1);

      // tracker inputs: power difference and x conj(y)
      always @(posedge clk) begin
        bl_dp[lane*Q_W+:Q_W]   <= power_top(bl_power_y_s1) - power_top(bl_power_x_s1);
        bl_w_re[lane*Q_W+:Q_W] <= round_even9(bl_cross_re_s1);
        bl_w_im[lane*Q_W+:Q_W] <= round_even9(bl_cross_im_s1);
      end

      // radius distances
      always @(posedge clk) begin
        bl_dx_cma_s2 <= (bl_qam_s1 ? R_QAM : R_QPSK) - widen_d(bl_xi_sq_s1) - widen_d(bl_xq_sq_s1);
        bl_dx_inner_s2 <= R_INNER - widen_d(bl_xi_sq_s1) - widen_d(bl_xq_sq_s1);
        bl_dx_middle_s2 <= R_MIDDLE - widen_d(bl_xi_sq_s1) - widen_d(bl_xq_sq_s1);
        bl_dx_outer_s2 <= R_OUTER - widen_d(bl_xi_sq_s1) - widen_d(bl_xq_sq_s1);
        bl_x_low_s2 <= (T_LOW - widen_d(bl_xi_sq_s1) - widen_d(bl_xq_sq_s1)) > 0;
        bl_x_high_s2 <= (T_HIGH - widen_d(bl_xi_sq_s1) - widen_d(bl_xq_sq_s1)) > 0;
        bl_dy_cma_s2 <= (bl_qam_s1 ? R_QAM : R_QPSK) - widen_d(bl_yi_sq_s1) - widen_d(bl_yq_sq_s1);
        bl_dy_inner_s2 <= R_INNER - widen_d(bl_yi_sq_s1) - widen_d(bl_yq_sq_s1);
        bl_dy_middle_s2 <= R_MIDDLE - widen_d(bl_yi_sq_s1) - widen_d(bl_yq_sq_s1);
        bl_dy_outer_s2 <= R_OUTER - widen_d(bl_yi_sq_s1) - widen_d(bl_yq_sq_s1);
        bl_y_low_s2 <= (T_LOW - widen_d(bl_yi_sq_s1) - widen_d(bl_yq_sq_s1)) > 0;
        bl_y_high_s2 <= (T_HIGH - widen_d(bl_yi_sq_s1) - widen_d(bl_yq_sq_s1)) > 0;
        bl_xi_s2 <= bl_xi_s1;
        bl_xq_s2 <= bl_xq_s1;
        bl_yi_s2 <= bl_yi_s1;
        bl_yq_s2 <= bl_yq_s1;
      end

      // select the radius and scale the distances
      assign bl_dx_s2 = !bl_rde_s2 ? bl_dx_cma_s2 :
          bl_x_low_s2 ? bl_dx_inner_s2 : bl_x_high_s2 ? bl_dx_middle_s2 : bl_dx_outer_s2;
      assign bl_dy_s2 = !bl_rde_s2 ? bl_dy_cma_s2 :
          bl_y_low_s2 ? bl_dy_inner_s2 : bl_y_high_s2 ? bl_dy_middle_s2 : bl_dy_outer_s2;

      always @(posedge clk) begin
        bl_dx_s3 <= sat_d(bl_dx_s2 >>> 6);
        bl_dy_s3 <= sat_d(bl_dy_s2 >>> 6);
        bl_dx_cma_s3 <= sat_d(bl_dx_cma_s2 >>> 6);
        bl_dy_cma_s3 <= sat_d(bl_dy_cma_s2 >>> 6);
        bl_xi_s3 <= bl_xi_s2;
        bl_xq_s3 <= bl_xq_s2;
        bl_yi_s3 <= bl_yi_s2;
        bl_yq_s3 <= bl_yq_s2;
      end

      // error products
      always @(posedge clk) begin
        bl_ex_re_s4 <= bl_xi_s3 * bl_dx_s3;
        bl_ex_im_s4 <= bl_xq_s3 * bl_dx_s3;
        bl_ey_re_s4 <= bl_yi_s3 * bl_dy_s3;
        bl_ey_im_s4 <= bl_yq_s3 * bl_dy_s3;
        bl_cx_re_s4 <= bl_xi_s3 * bl_dx_cma_s3;
        bl_cx_im_s4 <= bl_xq_s3 * bl_dx_cma_s3;
        bl_cy_re_s4 <= bl_yi_s3 * bl_dy_cma_s3;
        bl_cy_im_s4 <= bl_yq_s3 * bl_dy_cma_s3;
      end

      // round the errors to the symbol scale
      always @(posedge clk) begin
        bl_ex_re[lane*SW+:SW] <= round14(bl_ex_re_s4);
        bl_ex_im[lane*SW+:SW] <= round14(bl_ex_im_s4);
        bl_ey_re[lane*SW+:SW] <= round14(bl_ey_re_s4);
        bl_ey_im[lane*SW+:SW] <= round14(bl_ey_im_s4);
        bl_cx_re[lane*SW+:SW] <= round14(bl_cx_re_s4);
        bl_cx_im[lane*SW+:SW] <= round14(bl_cx_im_s4);
        bl_cy_re[lane*SW+:SW] <= round14(bl_cy_re_s4);
        bl_cy_im[lane*SW+:SW] <= round14(bl_cy_im_s4);
      end
    end
  endgenerate

  assign bl_err_valid  = bl_valid_q[4];
  assign bl_pair_valid = bl_valid_q[1];

  function signed [PW_W-1:0] widen_sq;
    input signed [SQ_W-1:0] value;
    begin
      widen_sq = {value[SQ_W-1], value};
    end
  endfunction

  function signed [D_W-1:0] widen_d;
    input signed [SQ_W-1:0] value;
    begin
      widen_d = {{(D_W - SQ_W) {value[SQ_W-1]}}, value};
    end
  endfunction

  function signed [Q_W-1:0] sat_d;
    input signed [D_W-1:0] value;
    begin
      if (value > 32767) begin
        sat_d = 16'sd32767;
      end else if (value < -32768) begin
        sat_d = -16'sd32768;
      end else begin
        sat_d = value[Q_W-1:0];
      end
    end
  endfunction

  // floor(p / 2^9); both powers lose the same fraction on average
  function signed [Q_W-1:0] power_top;
    input signed [PW_W-1:0] power;
    begin
      power_top = power[PAIR_SHIFT+:Q_W];
    end
  endfunction

  // x conj(y) / 2^9, half to even; 2^23 / 2^9 still fits 16 bits
  function signed [Q_W-1:0] round_even9;
    input signed [PW_W-1:0] value;
    reg up;
    begin
      up = value[PAIR_SHIFT-1] && (value[PAIR_SHIFT] || (value[PAIR_SHIFT-2:0] != 0));
      round_even9 = value[PAIR_SHIFT+:Q_W] + {{(Q_W - 1) {1'b0}}, up};
    end
  endfunction

  function signed [SW-1:0] round14;
    input signed [EP_W-1:0] value;
    reg signed [EP_W-1:0] shifted;
    begin
      shifted = (value >>> 14) + $signed({{(EP_W - 1) {1'b0}}, value[13]});
      if (shifted > 2047) begin
        round14 = 12'sd2047;
      end else if (shifted < -2048) begin
        round14 = -12'sd2048;
      end else begin
        round14 = shifted[SW-1:0];
      end
    end
  endfunction

endmodule

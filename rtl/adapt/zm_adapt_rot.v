// Rotation stage step in the special unitary form

module zm_adapt_rot #(
    parameter P = 8,
    parameter NADAPT = 8
) (
    input wire clk,
    input wire rst_n,

    input wire rt_rate_we,
    input wire rt_rate_double,
    input wire rt_rate_clear,

    input wire                 rt_valid,
    input wire [          3:0] rt_mu,
    input wire [NADAPT*12-1:0] rt_ex_re,
    input wire [NADAPT*12-1:0] rt_ex_im,
    input wire [NADAPT*12-1:0] rt_ey_re,
    input wire [NADAPT*12-1:0] rt_ey_im,
    input wire [NADAPT*12-1:0] rt_ux_re,
    input wire [NADAPT*12-1:0] rt_ux_im,
    input wire [NADAPT*12-1:0] rt_uy_re,
    input wire [NADAPT*12-1:0] rt_uy_im,

    input wire [4*16-1:0] rt_back_re,
    input wire [4*16-1:0] rt_back_im,
    input wire [2*16-1:0] rt_c,
    input wire [2*16-1:0] rt_d,

    output wire            rt_step_valid,
    output reg  [4*27-1:0] rt_step,
    output reg  [     3:0] rt_step_up
);

  localparam SW = 12;
  localparam W = 16;
  localparam PROD_W = 2 * SW;
  localparam LANE_BITS = (NADAPT > 1) ? $clog2(NADAPT) : 0;
  localparam SUM_W = PROD_W + LANE_BITS + 2;
  localparam PAIRS = (NADAPT + 1) / 2;
  localparam GROUPS = (PAIRS + 3) / 4;
  localparam S_SHIFT = 6 + LANE_BITS;
  localparam MM_W = 34;
  localparam P_SHIFT = 14;
  localparam MP_W = 2 * W;
  localparam V_W = MP_W + 2;
  localparam STEP_W = 27;
  // Below eight lanes the step shrinks with the lanes, so every P takes the per-symbol step of P = 8.
  localparam STEP_BITS = (LANE_BITS < 3) ? 3 : LANE_BITS;
  localparam MU_BASE = 7 + STEP_BITS - LANE_BITS;
  // valid from the lane products to the rounded step
  localparam LAT = 10;
  // rate path above P = 8
  localparam RATE = (P > 8);
  localparam RATE_W = 24;
  localparam RATE_SHIFT = 6;
  localparam TERM_W = RATE_W - RATE_SHIFT + 1;
  localparam signed [RATE_W:0] RATE_HIGH = 32767 * (1 << RATE_SHIFT);
  localparam signed [RATE_W:0] RATE_LOW = -RATE_HIGH;
  localparam PK_W = MM_W + 2;
  localparam GRAD_LAT = 4;

  // parts of the step: c re, c im, d re, d im
  localparam C_RE = 0;
  localparam C_IM = 1;
  localparam D_RE = 2;
  localparam D_IM = 3;

  reg [LAT-1:0] rt_valid_q;
  reg [4*(LAT-1)-1:0] rt_mu_q;

  wire [4*16-1:0] rt_s_re;
  wire [4*16-1:0] rt_s_im;
  wire [4*MM_W-1:0] rt_k_re;
  wire [4*MM_W-1:0] rt_k_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_q <= {LAT{1'b0}};
    end else begin
      rt_valid_q <= {rt_valid_q[LAT-2:0], rt_valid};
    end
  end

  always @(posedge clk) begin
    rt_mu_q <= {rt_mu_q[4*(LAT-2)-1:0], rt_mu};
  end

  assign rt_step_valid = rt_valid_q[LAT-1];

  // S(i, j) = lane average of e_i conj(u_j)
  genvar entry;
  genvar lane;
  genvar pair;
  genvar group;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      localparam integer ROW = entry / 2;
      localparam integer COL = entry % 2;
      wire signed [SUM_W-1:0] rt_lane_re_s1[0:2*PAIRS-1];
      wire signed [SUM_W-1:0] rt_lane_im_s1[0:2*PAIRS-1];
      wire signed [SUM_W-1:0] rt_pair_re_s2[0:4*GROUPS-1];
      wire signed [SUM_W-1:0] rt_pair_im_s2[0:4*GROUPS-1];
      wire signed [SUM_W-1:0] rt_group_re_s3[0:1];
      wire signed [SUM_W-1:0] rt_group_im_s3[0:1];
      reg signed [W-1:0] rt_s_re_s4;
      reg signed [W-1:0] rt_s_im_s4;

      // lane products, padded to whole pairs
      for (lane = 0; lane < 2 * PAIRS; lane = lane + 1) begin : g_lane
        if (lane < NADAPT) begin : g_used
          wire signed [SW-1:0] rt_e_re = (ROW == 0) ? rt_ex_re[lane*SW+:SW] : rt_ey_re[lane*SW+:SW];
          wire signed [SW-1:0] rt_e_im = (ROW == 0) ? rt_ex_im[lane*SW+:SW] : rt_ey_im[lane*SW+:SW];
          wire signed [SW-1:0] rt_u_re = (COL == 0) ? rt_ux_re[lane*SW+:SW] : rt_uy_re[lane*SW+:SW];
          wire signed [SW-1:0] rt_u_im = (COL == 0) ? rt_ux_im[lane*SW+:SW] : rt_uy_im[lane*SW+:SW];
          reg signed [PROD_W-1:0] rt_rr_s1;
          reg signed [PROD_W-1:0] rt_ii_s1;
          reg signed [PROD_W-1:0] rt_ir_s1;
          reg signed [PROD_W-1:0] rt_ri_s1;
          always @(posedge clk) begin
            rt_rr_s1 <= rt_e_re * rt_u_re;
            rt_ii_s1 <= rt_e_im * rt_u_im;
            rt_ir_s1 <= rt_e_im * rt_u_re;
            rt_ri_s1 <= rt_e_re * rt_u_im;
          end
          assign rt_lane_re_s1[lane] = widen(rt_rr_s1) + widen(rt_ii_s1);
          assign rt_lane_im_s1[lane] = widen(rt_ir_s1) - widen(rt_ri_s1);
        end else begin : g_pad
          assign rt_lane_re_s1[lane] = {SUM_W{1'b0}};
          assign rt_lane_im_s1[lane] = {SUM_W{1'b0}};
        end
      end

      // combine the parts of two lanes
      for (pair = 0; pair < 4 * GROUPS; pair = pair + 1) begin : g_pair
        if (pair < PAIRS) begin : g_used
          reg signed [SUM_W-1:0] rt_pair_sum_re_s2;
          reg signed [SUM_W-1:0] rt_pair_sum_im_s2;
          always @(posedge clk) begin
            rt_pair_sum_re_s2 <= rt_lane_re_s1[2*pair] + rt_lane_re_s1[2*pair+1];
            rt_pair_sum_im_s2 <= rt_lane_im_s1[2*pair] + rt_lane_im_s1[2*pair+1];
          end
          assign rt_pair_re_s2[pair] = rt_pair_sum_re_s2;
          assign rt_pair_im_s2[pair] = rt_pair_sum_im_s2;
        end else begin : g_pad
          assign rt_pair_re_s2[pair] = {SUM_W{1'b0}};
          assign rt_pair_im_s2[pair] = {SUM_W{1'b0}};
        end
      end

      // sums of four pairs
      for (group = 0; group < 2; group = group + 1) begin : g_group
        if (group < GROUPS) begin : g_used
          reg signed [SUM_W-1:0] rt_group_sum_re_s3;
          reg signed [SUM_W-1:0] rt_group_sum_im_s3;
          always @(posedge clk) begin
            rt_group_sum_re_s3 <= (rt_pair_re_s2[4*group] + rt_pair_re_s2[4*group+1]) +
                (rt_pair_re_s2[4*group+2] + rt_pair_re_s2[4*group+3]);
            rt_group_sum_im_s3 <= (rt_pair_im_s2[4*group] + rt_pair_im_s2[4*group+1]) +
                (rt_pair_im_s2[4*group+2] + rt_pair_im_s2[4*group+3]);
          end
          assign rt_group_re_s3[group] = rt_group_sum_re_s3;
          assign rt_group_im_s3[group] = rt_group_sum_im_s3;
        end else begin : g_pad
          assign rt_group_re_s3[group] = {SUM_W{1'b0}};
          assign rt_group_im_s3[group] = {SUM_W{1'b0}};
        end
      end

      // last sum and the lane average
      always @(posedge clk) begin
        rt_s_re_s4 <= s_round(rt_group_re_s3[0] + rt_group_re_s3[1]);
        rt_s_im_s4 <= s_round(rt_group_im_s3[0] + rt_group_im_s3[1]);
      end

      assign rt_s_re[entry*W+:W] = rt_s_re_s4;
      assign rt_s_im[entry*W+:W] = rt_s_im_s4;
    end
  endgenerate

  // K = Q S
  zm_adapt_matmul u_qs (
      .clk    (clk),
      .mm_a_re(rt_back_re),
      .mm_a_im(rt_back_im),
      .mm_b_re(rt_s_re),
      .mm_b_im(rt_s_im),
      .mm_p_re(rt_k_re),
      .mm_p_im(rt_k_im)
  );

  // 2 Im p and 2 q of the form
  localparam K00 = 0;
  localparam K01 = 1;
  localparam K10 = 2;
  localparam K11 = 3;

  reg signed [W-1:0] rt_p2_s7;
  reg signed [W-1:0] rt_q2_re_s7;
  reg signed [W-1:0] rt_q2_im_s7;

  wire signed [MM_W:0] rt_p_diff_s6 = k_part(rt_k_im, K00) - k_part(rt_k_im, K11);
  wire signed [MM_W:0] rt_q_re_diff_s6 = k_part(rt_k_re, K01) - k_part(rt_k_re, K10);
  wire signed [MM_W:0] rt_q_im_sum_s6 = k_part(rt_k_im, K01) + k_part(rt_k_im, K10);

  // rate sums Vp, Re Vq and Im Vq
  wire [3*RATE_W-1:0] rt_rate_sums;

  generate
    if (RATE) begin : g_rate
      reg signed [RATE_W-1:0] rt_rate_q[0:2];
      reg signed [TERM_W-1:0] rt_term_s6[0:2];
      reg [3*W-1:0] rt_grad_q[0:GRAD_LAT-1];
      wire signed [W-1:0] rt_grad_s10[0:2];

      // rate terms from the sums of the clock before p2
      integer sum;
      always @(posedge clk) begin
        for (sum = 0; sum < 3; sum = sum + 1) begin
          rt_term_s6[sum] <= rate_round(rt_rate_sums[sum*RATE_W+:RATE_W]);
        end
      end

      // gradient of the beat and the step with its rate term
      always @(posedge clk) begin
        rt_grad_q[0] <= {k_round(rt_q_im_sum_s6), k_round(rt_q_re_diff_s6), k_round(rt_p_diff_s6)};
        rt_p2_s7 <= pk_round(widen_k(rt_p_diff_s6) + lift(rt_term_s6[0]));
        rt_q2_re_s7 <= pk_round(widen_k(rt_q_re_diff_s6) + lift(rt_term_s6[1]));
        rt_q2_im_s7 <= pk_round(widen_k(rt_q_im_sum_s6) + lift(rt_term_s6[2]));
      end

      // carry the gradient to the clock of the rotation write
      integer stage;
      always @(posedge clk) begin
        for (stage = 1; stage < GRAD_LAT; stage = stage + 1) begin
          rt_grad_q[stage] <= rt_grad_q[stage-1];
        end
      end

      // add the gradient of each write made, twice before DD with the tracker on, and clear while the loop is off
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (sum = 0; sum < 3; sum = sum + 1) begin
            rt_rate_q[sum] <= {RATE_W{1'b0}};
          end
        end else if (rt_rate_clear) begin
          for (sum = 0; sum < 3; sum = sum + 1) begin
            rt_rate_q[sum] <= {RATE_W{1'b0}};
          end
        end else if (rt_rate_we) begin
          for (sum = 0; sum < 3; sum = sum + 1) begin
            rt_rate_q[sum] <= rate_add(rt_rate_q[sum], rt_grad_s10[sum], rt_rate_double);
          end
        end
      end

      genvar component;
      for (component = 0; component < 3; component = component + 1) begin : g_sum
        assign rt_grad_s10[component] = rt_grad_q[GRAD_LAT-1][component*W+:W];
        assign rt_rate_sums[component*RATE_W+:RATE_W] = rt_rate_q[component];
      end
    end else begin : g_no_rate
      always @(posedge clk) begin
        rt_p2_s7 <= k_round(rt_p_diff_s6);
        rt_q2_re_s7 <= k_round(rt_q_re_diff_s6);
        rt_q2_im_s7 <= k_round(rt_q_im_sum_s6);
      end

      assign rt_rate_sums = {3 * RATE_W{1'b0}};
    end
  endgenerate

  // Dc = j p2 c - q2 conj(d), Dd = j p2 d + q2 conj(c) on the views of this clock
  wire signed [W-1:0] rt_c_re = rt_c[0+:W];
  wire signed [W-1:0] rt_c_im = rt_c[W+:W];
  wire signed [W-1:0] rt_d_re = rt_d[0+:W];
  wire signed [W-1:0] rt_d_im = rt_d[W+:W];

  reg [12*MP_W-1:0] rt_prod_s8;
  reg [4*V_W-1:0] rt_v_s9;
  wire signed [V_W-1:0] rt_term_s8[0:11];

  genvar term;
  generate
    for (term = 0; term < 12; term = term + 1) begin : g_term
      wire [MP_W-1:0] rt_product_s8 = rt_prod_s8[term*MP_W+:MP_W];
      assign rt_term_s8[term] = {{(V_W - MP_W) {rt_product_s8[MP_W-1]}}, rt_product_s8};
    end
  endgenerate

  always @(posedge clk) begin
    rt_prod_s8[0*MP_W+:MP_W]  <= rt_p2_s7 * rt_c_im;
    rt_prod_s8[1*MP_W+:MP_W]  <= rt_q2_re_s7 * rt_d_re;
    rt_prod_s8[2*MP_W+:MP_W]  <= rt_q2_im_s7 * rt_d_im;
    rt_prod_s8[3*MP_W+:MP_W]  <= rt_p2_s7 * rt_c_re;
    rt_prod_s8[4*MP_W+:MP_W]  <= rt_q2_im_s7 * rt_d_re;
    rt_prod_s8[5*MP_W+:MP_W]  <= rt_q2_re_s7 * rt_d_im;
    rt_prod_s8[6*MP_W+:MP_W]  <= rt_p2_s7 * rt_d_im;
    rt_prod_s8[7*MP_W+:MP_W]  <= rt_q2_re_s7 * rt_c_re;
    rt_prod_s8[8*MP_W+:MP_W]  <= rt_q2_im_s7 * rt_c_im;
    rt_prod_s8[9*MP_W+:MP_W]  <= rt_p2_s7 * rt_d_re;
    rt_prod_s8[10*MP_W+:MP_W] <= rt_q2_im_s7 * rt_c_re;
    rt_prod_s8[11*MP_W+:MP_W] <= rt_q2_re_s7 * rt_c_im;
  end

  always @(posedge clk) begin
    rt_v_s9[C_RE*V_W+:V_W] <= -rt_term_s8[0] - (rt_term_s8[1] + rt_term_s8[2]);
    rt_v_s9[C_IM*V_W+:V_W] <= rt_term_s8[3] - (rt_term_s8[4] - rt_term_s8[5]);
    rt_v_s9[D_RE*V_W+:V_W] <= -rt_term_s8[6] + (rt_term_s8[7] + rt_term_s8[8]);
    rt_v_s9[D_IM*V_W+:V_W] <= rt_term_s8[9] + (rt_term_s8[10] - rt_term_s8[11]);
  end

  // scale by the step size, rounding half to even in the write
  wire [4:0] rt_shift_s9 = {1'b0, rt_mu_q[4*(LAT-1)-1-:4]} + MU_BASE[4:0];
  wire [4*V_W-1:0] rt_floor_s9;
  wire [3:0] rt_up_s9;

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      zm_adapt_round #(
          .W(V_W)
      ) u_round (
          .rn_value(rt_v_s9[part*V_W+:V_W]),
          .rn_shift(rt_shift_s9),
          .rn_floor(rt_floor_s9[part*V_W+:V_W]),
          .rn_up   (rt_up_s9[part])
      );
    end
  endgenerate

  integer index;
  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      rt_step[index*STEP_W+:STEP_W] <= rt_floor_s9[index*V_W+:STEP_W];
    end
    rt_step_up <= rt_up_s9;
  end

  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  function signed [MM_W:0] k_part;
    input [4*MM_W-1:0] bus;
    input integer element;
    begin
      k_part = {bus[element*MM_W+MM_W-1], bus[element*MM_W+:MM_W]};
    end
  endfunction

  function signed [W-1:0] s_round;
    input signed [SUM_W-1:0] value;
    reg up;
    reg signed [SUM_W-1:0] shifted;
    begin
      up = value[S_SHIFT-1] && (value[S_SHIFT] || (value[S_SHIFT-2:0] != 0));
      shifted = (value >>> S_SHIFT) + $signed({{(SUM_W - 1) {1'b0}}, up});
      s_round = sat16_s(shifted);
    end
  endfunction

  function signed [W-1:0] sat16_s;
    input signed [SUM_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16_s = 16'sh7FFF;
      end else if (value < -32768) begin
        sat16_s = 16'sh8000;
      end else begin
        sat16_s = value[W-1:0];
      end
    end
  endfunction

  function signed [PK_W-1:0] widen_k;
    input signed [MM_W:0] value;
    begin
      widen_k = {value[MM_W], value};
    end
  endfunction

  function signed [PK_W-1:0] lift;
    input signed [TERM_W-1:0] value;
    begin
      lift = {{(PK_W - TERM_W - P_SHIFT) {value[TERM_W-1]}}, value, {P_SHIFT{1'b0}}};
    end
  endfunction

  // rne_6 of a rate sum
  function signed [TERM_W-1:0] rate_round;
    input signed [RATE_W-1:0] value;
    reg up;
    reg signed [TERM_W-1:0] shifted;
    begin
      up = value[RATE_SHIFT-1] && (value[RATE_SHIFT] || (value[RATE_SHIFT-2:0] != 0));
      shifted = {value[RATE_W-1], value[RATE_W-1:RATE_SHIFT]};
      rate_round = shifted + $signed({{(TERM_W - 1) {1'b0}}, up});
    end
  endfunction

  // a rate sum and one or two gradients, clamped where the rate term reaches 16 bits
  function signed [RATE_W-1:0] rate_add;
    input signed [RATE_W-1:0] rate;
    input signed [W-1:0] grad;
    input twice;
    reg signed [RATE_W:0] step;
    reg signed [RATE_W:0] sum;
    begin
      step = twice ? {{(RATE_W - W) {grad[W-1]}}, grad, 1'b0} : {{(RATE_W + 1 - W) {grad[W-1]}}, grad};
      sum = {rate[RATE_W-1], rate} + step;
      if (sum > RATE_HIGH) begin
        rate_add = RATE_HIGH[RATE_W-1:0];
      end else if (sum < RATE_LOW) begin
        rate_add = RATE_LOW[RATE_W-1:0];
      end else begin
        rate_add = sum[RATE_W-1:0];
      end
    end
  endfunction

  // sat16(rne_14) of a K difference with its rate term
  function signed [W-1:0] pk_round;
    input signed [PK_W-1:0] value;
    reg up;
    reg signed [PK_W-1:0] shifted;
    begin
      up = value[P_SHIFT-1] && (value[P_SHIFT] || (value[P_SHIFT-2:0] != 0));
      shifted = (value >>> P_SHIFT) + $signed({{(PK_W - 1) {1'b0}}, up});
      if (shifted > 32767) begin
        pk_round = 16'sh7FFF;
      end else if (shifted < -32768) begin
        pk_round = 16'sh8000;
      end else begin
        pk_round = shifted[W-1:0];
      end
    end
  endfunction

  function signed [W-1:0] k_round;
    input signed [MM_W:0] value;
    reg up;
    reg signed [MM_W:0] shifted;
    begin
      up = value[P_SHIFT-1] && (value[P_SHIFT] || (value[P_SHIFT-2:0] != 0));
      shifted = (value >>> P_SHIFT) + $signed({{MM_W{1'b0}}, up});
      if (shifted > 32767) begin
        k_round = 16'sh7FFF;
      end else if (shifted < -32768) begin
        k_round = 16'sh8000;
      end else begin
        k_round = shifted[W-1:0];
      end
    end
  endfunction

endmodule

// Tracker step in the special unitary form

module zm_adapt_trk #(
    parameter NADAPT = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                 tk_valid,
    input wire [          3:0] tk_mu,
    input wire [NADAPT*16-1:0] tk_dp,
    input wire [NADAPT*16-1:0] tk_w_re,
    input wire [NADAPT*16-1:0] tk_w_im,

    input wire [2*16-1:0] tk_a,
    input wire [2*16-1:0] tk_b,

    output wire            tk_step_valid,
    output reg  [4*27-1:0] tk_step,
    output reg  [     3:0] tk_step_up
);

  localparam W = 16;
  localparam Z_W = 2 * W;
  localparam LANE_BITS = (NADAPT > 1) ? $clog2(NADAPT) : 0;
  localparam SUM_W = Z_W + LANE_BITS;
  localparam TREE_LEVELS = (NADAPT > 1) ? $clog2(NADAPT) : 1;
  localparam TREE_LAT = (TREE_LEVELS + 1) / 2;
  localparam TREE_PAD = 2 - TREE_LAT;
  localparam Q_SHIFT = 9 + LANE_BITS;
  localparam PROD_W = 2 * W;
  localparam V_W = PROD_W + 1;
  localparam STEP_W = 27;
  // Below eight lanes the step shrinks with the lanes, so every P takes the per-symbol step of P = 8.
  localparam STEP_BITS = (LANE_BITS < 3) ? 3 : LANE_BITS;
  localparam MU_BASE = 6 + STEP_BITS - LANE_BITS;
  // valid through z, lane sum, q, products, step
  localparam LAT = 6;

  // parts of the step: a re, a im, b re, b im
  localparam A_RE = 0;
  localparam A_IM = 1;
  localparam B_RE = 2;
  localparam B_IM = 3;

  reg [LAT-1:0] tk_valid_q;
  reg [4*(LAT-1)-1:0] tk_mu_q;
  reg signed [W-1:0] tk_q_re_s4;
  reg signed [W-1:0] tk_q_im_s4;
  reg signed [PROD_W-1:0] tk_qr_br_s5;
  reg signed [PROD_W-1:0] tk_qi_bi_s5;
  reg signed [PROD_W-1:0] tk_qr_bi_s5;
  reg signed [PROD_W-1:0] tk_qi_br_s5;
  reg signed [PROD_W-1:0] tk_qr_ar_s5;
  reg signed [PROD_W-1:0] tk_qi_ai_s5;
  reg signed [PROD_W-1:0] tk_qi_ar_s5;
  reg signed [PROD_W-1:0] tk_qr_ai_s5;
  reg [NADAPT*Z_W-1:0] tk_z_re_s1;
  reg [NADAPT*Z_W-1:0] tk_z_im_s1;

  wire signed [SUM_W-1:0] tk_tree_re;
  wire signed [SUM_W-1:0] tk_tree_im;
  wire signed [SUM_W-1:0] tk_sum_re_s3;
  wire signed [SUM_W-1:0] tk_sum_im_s3;
  wire signed [V_W-1:0] tk_v_s5[0:3];
  wire [4*V_W-1:0] tk_floor_s5;
  wire [3:0] tk_up_s5;
  wire [4:0] tk_shift_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_q <= {LAT{1'b0}};
    end else begin
      tk_valid_q <= {tk_valid_q[LAT-2:0], tk_valid};
    end
  end

  always @(posedge clk) begin
    tk_mu_q <= {tk_mu_q[4*(LAT-2)-1:0], tk_mu};
  end

  assign tk_step_valid = tk_valid_q[LAT-1];

  // power difference times x conj(y), per lane
  genvar lane;
  generate
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
      wire signed [W-1:0] tk_dp_lane = tk_dp[lane*W+:W];
      wire signed [W-1:0] tk_w_re_lane = tk_w_re[lane*W+:W];
      wire signed [W-1:0] tk_w_im_lane = tk_w_im[lane*W+:W];
      always @(posedge clk) begin
        tk_z_re_s1[lane*Z_W+:Z_W] <= tk_dp_lane * tk_w_re_lane;
        tk_z_im_s1[lane*Z_W+:Z_W] <= tk_dp_lane * tk_w_im_lane;
      end
    end
  endgenerate

  // lane sums
  zm_sum_tree #(
      .N    (NADAPT),
      .IN_W (Z_W),
      .OUT_W(SUM_W)
  ) u_tree_re (
      .clk     (clk),
      .tree_in (tk_z_re_s1),
      .tree_sum(tk_tree_re)
  );

  zm_sum_tree #(
      .N    (NADAPT),
      .IN_W (Z_W),
      .OUT_W(SUM_W)
  ) u_tree_im (
      .clk     (clk),
      .tree_in (tk_z_im_s1),
      .tree_sum(tk_tree_im)
  );

  zm_delay #(
      .WIDTH(2 * SUM_W),
      .DEPTH(TREE_PAD)
  ) u_pad (
      .clk   (clk),
      .dl_in ({tk_tree_im, tk_tree_re}),
      .dl_out({tk_sum_im_s3, tk_sum_re_s3})
  );

  // q, the lane average halved, 1.0 = 2^14
  always @(posedge clk) begin
    tk_q_re_s4 <= q_round(tk_sum_re_s3);
    tk_q_im_s4 <= q_round(tk_sum_im_s3);
  end

  // Da = -q conj(b), Db = q conj(a) on the views of this clock
  wire signed [W-1:0] tk_a_re = tk_a[0+:W];
  wire signed [W-1:0] tk_a_im = tk_a[W+:W];
  wire signed [W-1:0] tk_b_re = tk_b[0+:W];
  wire signed [W-1:0] tk_b_im = tk_b[W+:W];

  always @(posedge clk) begin
    tk_qr_br_s5 <= tk_q_re_s4 * tk_b_re;
    tk_qi_bi_s5 <= tk_q_im_s4 * tk_b_im;
    tk_qr_bi_s5 <= tk_q_re_s4 * tk_b_im;
    tk_qi_br_s5 <= tk_q_im_s4 * tk_b_re;
    tk_qr_ar_s5 <= tk_q_re_s4 * tk_a_re;
    tk_qi_ai_s5 <= tk_q_im_s4 * tk_a_im;
    tk_qi_ar_s5 <= tk_q_im_s4 * tk_a_re;
    tk_qr_ai_s5 <= tk_q_re_s4 * tk_a_im;
  end

  assign tk_v_s5[A_RE] = -(widen(tk_qr_br_s5) + widen(tk_qi_bi_s5));
  assign tk_v_s5[A_IM] = widen(tk_qr_bi_s5) - widen(tk_qi_br_s5);
  assign tk_v_s5[B_RE] = widen(tk_qr_ar_s5) + widen(tk_qi_ai_s5);
  assign tk_v_s5[B_IM] = widen(tk_qi_ar_s5) - widen(tk_qr_ai_s5);

  // scale by the step size, rounding half to even in the write
  assign tk_shift_s5   = {1'b0, tk_mu_q[4*(LAT-1)-1-:4]} + MU_BASE[4:0];

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      zm_adapt_round #(
          .W(V_W)
      ) u_round (
          .rn_value(tk_v_s5[part]),
          .rn_shift(tk_shift_s5),
          .rn_floor(tk_floor_s5[part*V_W+:V_W]),
          .rn_up   (tk_up_s5[part])
      );
    end
  endgenerate

  integer index;
  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      tk_step[index*STEP_W+:STEP_W] <= tk_floor_s5[index*V_W+:STEP_W];
    end
    tk_step_up <= tk_up_s5;
  end

  function signed [V_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {value[PROD_W-1], value};
    end
  endfunction

  function signed [W-1:0] q_round;
    input signed [SUM_W-1:0] value;
    reg up;
    reg signed [SUM_W-1:0] shifted;
    begin
      up = value[Q_SHIFT-1] && (value[Q_SHIFT] || (value[Q_SHIFT-2:0] != 0));
      shifted = (value >>> Q_SHIFT) + $signed({{(SUM_W - 1) {1'b0}}, up});
      if (shifted > 32767) begin
        q_round = 16'sh7FFF;
      end else if (shifted < -32768) begin
        q_round = 16'sh8000;
      end else begin
        q_round = shifted[W-1:0];
      end
    end
  endfunction

endmodule

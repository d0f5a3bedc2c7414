// Ingress polarization: Gram-Schmidt, AGC and statistics

module zm_ingress_pol #(
    parameter P = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              pl_gsop_en,
    input  wire [       3:0] pl_gsop_min,
    input  wire [       3:0] pl_gsop_shift,
    input  wire              pl_agc_en,
    input  wire [       3:0] pl_agc_min,
    input  wire [      10:0] pl_agc_target,
    input  wire              pl_load_s2,
    input  wire              pl_load_s4,
    input  wire              pl_valid_s3,
    input  wire              pl_first_s3,
    input  wire              pl_meas_s3,
    input  wire              pl_last_s3,
    input  wire              pl_valid_s6,
    input  wire              pl_first_s6,
    input  wire              pl_meas_s6,
    input  wire              pl_last_s6,
    input  wire              pl_valid_s8,
    input  wire              pl_first_s8,
    input  wire              pl_meas_s8,
    input  wire              pl_last_s8,
    input  wire [ 2*P*8-1:0] pl_di_s2,
    input  wire [ 2*P*8-1:0] pl_dq_s2,
    input  wire [2*P*13-1:0] pl_vi_s3,
    input  wire [2*P*13-1:0] pl_vq_s3,
    output wire [2*P*12-1:0] pl_out_i_s7,
    output wire [2*P*12-1:0] pl_out_q_s7,
    output reg               pl_stat_valid,
    output reg  [      31:0] pl_power,
    output reg  [      15:0] pl_clip,
    output wire              pl_gsop_busy,
    output wire              pl_agc_busy
);

  `include "zm_params.vh"
  `include "zm_ingress.vh"

  localparam GROUPS = (ZM_NS + ZM_IG_GROUP - 1) / ZM_IG_GROUP;
  localparam SW = ZM_IG_STAT_W;
  localparam NUM_W = 28;
  localparam DEN_W = 27;
  localparam signed [17:0] E_MAX = 18'sd32767;
  localparam signed [17:0] E_MIN = -18'sd32768;
  localparam signed [17:0] C_MAX = 18'sd65535;
  localparam signed [17:0] C_ONE = 18'sd16384;
  localparam MEAN_W = 18;
  localparam GEAR_W = 3;
  localparam [GEAR_W-1:0] GEAR_LAST = ZM_IG_GEAR;
  localparam signed [34:0] A_MAX = 35'sd32767;
  localparam signed [34:0] A_MIN = ZM_IG_A_MIN;
  localparam signed [34:0] B_MAX = 35'sd32767;
  localparam signed [34:0] B_MIN = -35'sd32768;
  localparam signed [34:0] G_MAX = 35'sd65535;
  localparam signed [34:0] G_MIN = 35'sd1;
  localparam signed [SW-1:0] CLIP_MAX = 65535;

  // coefficient state, written once per period
  reg signed [       ZM_IG_COEF_W-1:0] pl_a_next_q;
  reg signed [       ZM_IG_COEF_W-1:0] pl_b_next_q;
  reg        [       ZM_IG_COEF_W-1:0] pl_g_next_q;

  // coefficient copies per lane group
  reg        [GROUPS*ZM_IG_COEF_W-1:0] pl_a_q;
  reg        [GROUPS*ZM_IG_COEF_W-1:0] pl_b_q;
  reg        [GROUPS*ZM_IG_COEF_W-1:0] pl_g_q;

  genvar group;
  genvar lane;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_coef
      // Keep every group copy, so that each drives only its own lanes. Yosys
      // merges identical registers, and one merged copy drove all 128 lanes
      // at P = 64.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pl_a_q[group*ZM_IG_COEF_W+:ZM_IG_COEF_W] <= ZM_IG_A_ONE;
          pl_b_q[group*ZM_IG_COEF_W+:ZM_IG_COEF_W] <= {ZM_IG_COEF_W{1'b0}};
          pl_g_q[group*ZM_IG_COEF_W+:ZM_IG_COEF_W] <= ZM_IG_G_ONE;
        end else begin
          if (pl_load_s2) begin
            pl_a_q[group*ZM_IG_COEF_W+:ZM_IG_COEF_W] <= pl_a_next_q;
            pl_b_q[group*ZM_IG_COEF_W+:ZM_IG_COEF_W] <= pl_b_next_q;
          end
          if (pl_load_s4) begin
            pl_g_q[group*ZM_IG_COEF_W+:ZM_IG_COEF_W] <= pl_g_next_q;
          end
        end
      end
    end
  endgenerate

  // sample datapath
  wire [ZM_IG_NST*18-1:0] pl_raw_terms_s3;
  wire [ZM_NS*3-1:0] pl_clip_terms_s3;
  wire [ZM_IG_NST*ZM_IG_V_W-1:0] pl_i_terms_s6;
  wire [ZM_IG_NST*ZM_IG_V_W-1:0] pl_q_terms_s6;
  wire [ZM_IG_NST*27-1:0] pl_ii_terms_s6;
  wire [ZM_IG_NST*27-1:0] pl_qq_terms_s6;
  wire [ZM_IG_NST*27-1:0] pl_iq_terms_s6;
  wire [ZM_IG_NST*25-1:0] pl_out_terms_s8;

  generate
    for (lane = 0; lane < ZM_NS; lane = lane + 1) begin : g_lane
      localparam LANE_GROUP = lane / ZM_IG_GROUP;
      localparam COEF_BASE = LANE_GROUP * ZM_IG_COEF_W;

      if (lane < ZM_IG_NST) begin : g_stat
        zm_ingress_sample #(
            .STAT(1)
        ) u_sample (
            .clk        (clk),
            .sa_coef_a  (pl_a_q[COEF_BASE+:ZM_IG_COEF_W]),
            .sa_coef_b  (pl_b_q[COEF_BASE+:ZM_IG_COEF_W]),
            .sa_coef_g  (pl_g_q[COEF_BASE+:ZM_IG_COEF_W]),
            .sa_di_s2   (pl_di_s2[lane*8+:8]),
            .sa_dq_s2   (pl_dq_s2[lane*8+:8]),
            .sa_vi_s3   (pl_vi_s3[lane*13+:13]),
            .sa_vq_s3   (pl_vq_s3[lane*13+:13]),
            .sa_out_i_s7(pl_out_i_s7[lane*12+:12]),
            .sa_out_q_s7(pl_out_q_s7[lane*12+:12]),
            .sa_clip_s3 (pl_clip_terms_s3[lane*3+:3]),
            .sa_raw_s3  (pl_raw_terms_s3[lane*18+:18]),
            .sa_i_s6    (pl_i_terms_s6[lane*13+:13]),
            .sa_q_s6    (pl_q_terms_s6[lane*13+:13]),
            .sa_ii_s6   (pl_ii_terms_s6[lane*27+:27]),
            .sa_qq_s6   (pl_qq_terms_s6[lane*27+:27]),
            .sa_iq_s6   (pl_iq_terms_s6[lane*27+:27]),
            .sa_out_s8  (pl_out_terms_s8[lane*25+:25])
        );
      end else begin : g_plain
        zm_ingress_sample #(
            .STAT(0)
        ) u_sample (
            .clk        (clk),
            .sa_coef_a  (pl_a_q[COEF_BASE+:ZM_IG_COEF_W]),
            .sa_coef_b  (pl_b_q[COEF_BASE+:ZM_IG_COEF_W]),
            .sa_coef_g  (pl_g_q[COEF_BASE+:ZM_IG_COEF_W]),
            .sa_di_s2   (pl_di_s2[lane*8+:8]),
            .sa_dq_s2   (pl_dq_s2[lane*8+:8]),
            .sa_vi_s3   (pl_vi_s3[lane*13+:13]),
            .sa_vq_s3   (pl_vq_s3[lane*13+:13]),
            .sa_out_i_s7(pl_out_i_s7[lane*12+:12]),
            .sa_out_q_s7(pl_out_q_s7[lane*12+:12]),
            .sa_clip_s3 (pl_clip_terms_s3[lane*3+:3]),
            .sa_raw_s3  (),
            .sa_i_s6    (),
            .sa_q_s6    (),
            .sa_ii_s6   (),
            .sa_qq_s6   (),
            .sa_iq_s6   (),
            .sa_out_s8  ()
        );
      end
    end
  endgenerate

  // block sums
  wire pl_raw_done;
  wire pl_clip_done;
  wire pl_i_done;
  wire pl_q_done;
  wire pl_ii_done;
  wire pl_qq_done;
  wire pl_iq_done;
  wire pl_out_done;
  wire signed [SW-1:0] pl_raw_sum;
  wire signed [SW-1:0] pl_clip_sum;
  wire signed [SW-1:0] pl_i_sum;
  wire signed [SW-1:0] pl_q_sum;
  wire signed [SW-1:0] pl_ii_sum;
  wire signed [SW-1:0] pl_qq_sum;
  wire signed [SW-1:0] pl_iq_sum;
  wire signed [SW-1:0] pl_out_sum;

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (18),
      .SUM_W(SW)
  ) u_raw_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s3),
      .st_first(pl_first_s3),
      .st_meas (pl_meas_s3),
      .st_last (pl_last_s3),
      .st_terms(pl_raw_terms_s3),
      .st_done (pl_raw_done),
      .st_sum  (pl_raw_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_NS),
      .IN_W (3),
      .SUM_W(SW)
  ) u_clip_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s3),
      .st_first(pl_first_s3),
      .st_meas (pl_meas_s3),
      .st_last (pl_last_s3),
      .st_terms(pl_clip_terms_s3),
      .st_done (pl_clip_done),
      .st_sum  (pl_clip_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (ZM_IG_V_W),
      .SUM_W(SW)
  ) u_i_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s6),
      .st_first(pl_first_s6),
      .st_meas (pl_meas_s6),
      .st_last (pl_last_s6),
      .st_terms(pl_i_terms_s6),
      .st_done (pl_i_done),
      .st_sum  (pl_i_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (ZM_IG_V_W),
      .SUM_W(SW)
  ) u_q_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s6),
      .st_first(pl_first_s6),
      .st_meas (pl_meas_s6),
      .st_last (pl_last_s6),
      .st_terms(pl_q_terms_s6),
      .st_done (pl_q_done),
      .st_sum  (pl_q_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (27),
      .SUM_W(SW)
  ) u_ii_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s6),
      .st_first(pl_first_s6),
      .st_meas (pl_meas_s6),
      .st_last (pl_last_s6),
      .st_terms(pl_ii_terms_s6),
      .st_done (pl_ii_done),
      .st_sum  (pl_ii_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (27),
      .SUM_W(SW)
  ) u_qq_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s6),
      .st_first(pl_first_s6),
      .st_meas (pl_meas_s6),
      .st_last (pl_last_s6),
      .st_terms(pl_qq_terms_s6),
      .st_done (pl_qq_done),
      .st_sum  (pl_qq_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (27),
      .SUM_W(SW)
  ) u_iq_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s6),
      .st_first(pl_first_s6),
      .st_meas (pl_meas_s6),
      .st_last (pl_last_s6),
      .st_terms(pl_iq_terms_s6),
      .st_done (pl_iq_done),
      .st_sum  (pl_iq_sum)
  );

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (25),
      .SUM_W(SW)
  ) u_out_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(pl_valid_s8),
      .st_first(pl_first_s8),
      .st_meas (pl_meas_s8),
      .st_last (pl_last_s8),
      .st_terms(pl_out_terms_s8),
      .st_done (pl_out_done),
      .st_sum  (pl_out_sum)
  );

  // publish power and clip count
  wire signed [SW-1:0] pl_power_mean;

  assign pl_power_mean = pl_raw_sum >>> (ZM_IG_LOG_N - 8);

  reg [31:0] pl_power_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_power_held_q <= 32'd0;
      pl_stat_valid <= 1'b0;
      pl_power <= 32'd0;
      pl_clip <= 16'd0;
    end else begin
      if (pl_raw_done) begin
        pl_power_held_q <= pl_power_mean[31:0];
      end
      pl_stat_valid <= pl_clip_done;
      if (pl_clip_done) begin
        pl_power <= pl_raw_done ? pl_power_mean[31:0] : pl_power_held_q;
        pl_clip  <= (pl_clip_sum > CLIP_MAX) ? 16'hFFFF : pl_clip_sum[15:0];
      end
    end
  end

  // means of the measurement block
  wire signed [SW-1:0] pl_ii_mean_wide;
  wire signed [SW-1:0] pl_qq_mean_wide;
  wire signed [SW-1:0] pl_iq_mean_wide;
  wire signed [SW-1:0] pl_out_mean_wide;
  wire [DEN_W-1:0] pl_ii_mean;
  wire [DEN_W-1:0] pl_qq_mean;
  wire signed [NUM_W-1:0] pl_iq_mean;
  wire [DEN_W-1:0] pl_out_mean;
  wire [DEN_W-1:0] pl_target_power;

  assign pl_ii_mean_wide = pl_ii_sum >>> ZM_IG_LOG_N;
  assign pl_qq_mean_wide = pl_qq_sum >>> ZM_IG_LOG_N;
  assign pl_iq_mean_wide = pl_iq_sum >>> ZM_IG_LOG_N;
  assign pl_out_mean_wide = pl_out_sum >>> ZM_IG_LOG_N;
  assign pl_ii_mean = pl_ii_mean_wide[DEN_W-1:0];
  assign pl_qq_mean = pl_qq_mean_wide[DEN_W-1:0];
  assign pl_iq_mean = pl_iq_mean_wide[NUM_W-1:0];
  assign pl_out_mean = pl_out_mean_wide[DEN_W-1:0];

  // target power, twice the square of the target rms
  reg [DEN_W-1:0] pl_target_power_q;
  wire [21:0] pl_target_square;

  assign pl_target_square = pl_agc_target * pl_agc_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_target_power_q <= {DEN_W{1'b0}};
    end else begin
      pl_target_power_q <= {{(DEN_W - 23) {1'b0}}, pl_target_square, 1'b0};
    end
  end

  assign pl_target_power = pl_target_power_q;

  // moments about the block means
  wire pl_moments_done;
  wire signed [SW-1:0] pl_i_mean_wide;
  wire signed [SW-1:0] pl_q_mean_wide;
  wire signed [MEAN_W-1:0] pl_i_mean;
  wire signed [MEAN_W-1:0] pl_q_mean;
  wire signed [2*MEAN_W-1:0] pl_ii_bias_product;
  wire signed [2*MEAN_W-1:0] pl_qq_bias_product;
  wire signed [2*MEAN_W-1:0] pl_iq_bias_product;
  wire signed [NUM_W-1:0] pl_ii_centered_diff;
  wire signed [NUM_W-1:0] pl_qq_centered_diff;
  reg pl_gsop_m1;
  reg pl_gsop_m2;
  reg pl_gsop_en_m1;
  reg [3:0] pl_gsop_min_m1;
  reg [3:0] pl_gsop_shift_m1;
  reg signed [NUM_W-1:0] pl_ii_bias_m1;
  reg signed [NUM_W-1:0] pl_qq_bias_m1;
  reg signed [NUM_W-1:0] pl_iq_bias_m1;
  reg [DEN_W-1:0] pl_ii_centered_m2;
  reg [DEN_W-1:0] pl_qq_centered_m2;
  reg signed [NUM_W-1:0] pl_iq_centered_m2;

  assign pl_moments_done = pl_i_done && pl_q_done && pl_ii_done && pl_qq_done && pl_iq_done;
  assign pl_i_mean_wide = pl_i_sum >>> (ZM_IG_LOG_N - ZM_IG_MEAN_FRAC);
  assign pl_q_mean_wide = pl_q_sum >>> (ZM_IG_LOG_N - ZM_IG_MEAN_FRAC);
  assign pl_i_mean = pl_i_mean_wide[MEAN_W-1:0];
  assign pl_q_mean = pl_q_mean_wide[MEAN_W-1:0];
  assign pl_ii_bias_product = pl_i_mean * pl_i_mean;
  assign pl_qq_bias_product = pl_q_mean * pl_q_mean;
  assign pl_iq_bias_product = pl_i_mean * pl_q_mean;
  assign pl_ii_centered_diff = $signed({1'b0, pl_ii_mean}) - pl_ii_bias_m1;
  assign pl_qq_centered_diff = $signed({1'b0, pl_qq_mean}) - pl_qq_bias_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_gsop_m1 <= 1'b0;
      pl_gsop_m2 <= 1'b0;
      pl_gsop_en_m1 <= 1'b0;
      pl_gsop_min_m1 <= 4'd0;
      pl_gsop_shift_m1 <= 4'd0;
      pl_ii_bias_m1 <= {NUM_W{1'b0}};
      pl_qq_bias_m1 <= {NUM_W{1'b0}};
      pl_iq_bias_m1 <= {NUM_W{1'b0}};
      pl_ii_centered_m2 <= {DEN_W{1'b0}};
      pl_qq_centered_m2 <= {DEN_W{1'b0}};
      pl_iq_centered_m2 <= {NUM_W{1'b0}};
    end else begin
      pl_gsop_m1 <= pl_moments_done;
      pl_gsop_m2 <= pl_gsop_m1;

      // take the fields and the mean products with the block
      if (pl_moments_done) begin
        pl_gsop_en_m1 <= pl_gsop_en;
        pl_gsop_min_m1 <= pl_gsop_min;
        pl_gsop_shift_m1 <= pl_gsop_shift;
        pl_ii_bias_m1 <= pl_ii_bias_product[2*MEAN_W-1:2*ZM_IG_MEAN_FRAC];
        pl_qq_bias_m1 <= pl_qq_bias_product[2*MEAN_W-1:2*ZM_IG_MEAN_FRAC];
        pl_iq_bias_m1 <= pl_iq_bias_product[2*MEAN_W-1:2*ZM_IG_MEAN_FRAC];
      end

      // subtract them, the powers no lower than zero
      if (pl_gsop_m1) begin
        pl_ii_centered_m2 <= pl_ii_centered_diff[NUM_W-1] ? {DEN_W{1'b0}} : pl_ii_centered_diff[DEN_W-1:0];
        pl_qq_centered_m2 <= pl_qq_centered_diff[NUM_W-1] ? {DEN_W{1'b0}} : pl_qq_centered_diff[DEN_W-1:0];
        pl_iq_centered_m2 <= pl_iq_mean - pl_iq_bias_m1;
      end
    end
  end

  // Gram-Schmidt update
  wire pl_gsop_low;
  wire pl_gsop_start;
  wire pl_e_busy;
  wire pl_c_busy;
  wire pl_e_done;
  wire pl_c_done;
  wire signed [17:0] pl_e_quot;
  wire signed [17:0] pl_c_quot;
  wire [NUM_W-1:0] pl_gsop_num;
  wire [DEN_W-1:0] pl_gsop_den;
  reg pl_gsop_busy_q;
  reg [GEAR_W-1:0] pl_gsop_updates_q;
  reg [3:0] pl_gsop_step_q;
  reg pl_gsop_r1;
  reg pl_gsop_r2;
  reg pl_gsop_r3;
  reg pl_gsop_r4;
  reg signed [17:0] pl_gsop_e_r1;
  reg signed [17:0] pl_gsop_c_delta_r1;
  reg signed [17:0] pl_gsop_e_r2;
  reg signed [17:0] pl_gsop_c_r2;
  reg signed [17:0] pl_gsop_c_r3;
  reg signed [ZM_IG_COEF_W-1:0] pl_gsop_t_r3;
  reg signed [34:0] pl_prod_a_r4;
  reg signed [34:0] pl_prod_b_r4;
  wire signed [17:0] pl_e_clamped;
  wire signed [17:0] pl_c_clamped;
  wire signed [17:0] pl_c_delta;
  wire signed [18:0] pl_t_sum;
  wire signed [18:0] pl_t_clamped;
  wire signed [34:0] pl_a_shift;
  wire signed [34:0] pl_b_shift;

  assign pl_gsop_low = ((pl_ii_centered_m2 >> pl_gsop_min_m1) == {DEN_W{1'b0}}) ||
      ((pl_qq_centered_m2 >> pl_gsop_min_m1) == {DEN_W{1'b0}});
  assign pl_gsop_start = pl_gsop_m2 && pl_gsop_en_m1 && !pl_gsop_low;
  assign pl_gsop_num = {pl_ii_centered_m2[DEN_W-2:0], 1'b0} + pl_ii_centered_m2 + {1'b0, pl_qq_centered_m2};
  assign pl_gsop_den = pl_ii_centered_m2 + {pl_qq_centered_m2[DEN_W-2:0], 1'b0} + pl_qq_centered_m2;

  zm_ingress_ratio #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_e_ratio (
      .clk     (clk),
      .rst_n   (rst_n),
      .rt_start(pl_gsop_start),
      .rt_num  (-pl_iq_centered_m2),
      .rt_den  (pl_ii_centered_m2),
      .rt_busy (pl_e_busy),
      .rt_done (pl_e_done),
      .rt_quot (pl_e_quot)
  );

  zm_ingress_ratio #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_c_ratio (
      .clk     (clk),
      .rst_n   (rst_n),
      .rt_start(pl_gsop_start),
      .rt_num  (pl_gsop_num),
      .rt_den  (pl_gsop_den),
      .rt_busy (pl_c_busy),
      .rt_done (pl_c_done),
      .rt_quot (pl_c_quot)
  );

  assign pl_e_clamped = (pl_e_quot > E_MAX) ? E_MAX : (pl_e_quot < E_MIN) ? E_MIN : pl_e_quot;
  assign pl_c_clamped = (pl_c_quot > C_MAX) ? C_MAX : (pl_c_quot < 18'sd0) ? 18'sd0 : pl_c_quot;
  assign pl_c_delta = pl_c_clamped - C_ONE;
  assign pl_t_sum = {{3{pl_b_next_q[ZM_IG_COEF_W-1]}}, pl_b_next_q} + {pl_gsop_e_r2[17], pl_gsop_e_r2};
  assign pl_t_clamped = (pl_t_sum > 19'sd32767) ? 19'sd32767 : (pl_t_sum < -19'sd32768) ? -19'sd32768 : pl_t_sum;
  assign pl_a_shift = pl_prod_a_r4 >>> 14;
  assign pl_b_shift = pl_prod_b_r4 >>> 14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_gsop_busy_q <= 1'b0;
      pl_gsop_updates_q <= {GEAR_W{1'b0}};
      pl_gsop_step_q <= 4'd0;
      pl_gsop_r1 <= 1'b0;
      pl_gsop_r2 <= 1'b0;
      pl_gsop_r3 <= 1'b0;
      pl_gsop_r4 <= 1'b0;
      pl_gsop_e_r1 <= 18'sd0;
      pl_gsop_c_delta_r1 <= 18'sd0;
      pl_gsop_e_r2 <= 18'sd0;
      pl_gsop_c_r2 <= 18'sd0;
      pl_gsop_c_r3 <= 18'sd0;
      pl_gsop_t_r3 <= {ZM_IG_COEF_W{1'b0}};
      pl_prod_a_r4 <= 35'sd0;
      pl_prod_b_r4 <= 35'sd0;
      pl_a_next_q <= ZM_IG_A_ONE;
      pl_b_next_q <= {ZM_IG_COEF_W{1'b0}};
    end else begin
      pl_gsop_r1 <= pl_c_done && pl_e_done;
      pl_gsop_r2 <= pl_gsop_r1;
      pl_gsop_r3 <= pl_gsop_r2;
      pl_gsop_r4 <= pl_gsop_r3;

      // Take full steps for the first updates after reset, so the pull-in
      // is not slowed, then steps of 2^-GSOP_SHIFT to filter the estimates.
      if (pl_gsop_m2 && !pl_gsop_en_m1) begin
        pl_gsop_updates_q <= {GEAR_W{1'b0}};
      end else if (pl_gsop_start) begin
        pl_gsop_step_q <= (pl_gsop_updates_q == GEAR_LAST) ? pl_gsop_shift_m1 : 4'd0;
        if (pl_gsop_updates_q != GEAR_LAST) begin
          pl_gsop_updates_q <= pl_gsop_updates_q + 1'b1;
        end
      end

      // clamp the ratios
      if (pl_c_done) begin
        pl_gsop_e_r1 <= pl_e_clamped;
        pl_gsop_c_delta_r1 <= pl_c_delta;
      end

      // scale the step
      if (pl_gsop_r1) begin
        pl_gsop_e_r2 <= pl_gsop_e_r1 >>> pl_gsop_step_q;
        pl_gsop_c_r2 <= C_ONE + (pl_gsop_c_delta_r1 >>> pl_gsop_step_q);
      end

      // add the correlation term
      if (pl_gsop_r2) begin
        pl_gsop_c_r3 <= pl_gsop_c_r2;
        pl_gsop_t_r3 <= pl_t_clamped[ZM_IG_COEF_W-1:0];
      end

      // form the products
      if (pl_gsop_r3) begin
        pl_prod_a_r4 <= pl_gsop_c_r3 * pl_a_next_q;
        pl_prod_b_r4 <= pl_gsop_c_r3 * pl_gsop_t_r3;
      end

      // write the coefficients for the next period
      if (pl_gsop_m2 && !pl_gsop_en_m1) begin
        pl_a_next_q <= ZM_IG_A_ONE;
        pl_b_next_q <= {ZM_IG_COEF_W{1'b0}};
      end else if (pl_gsop_r4) begin
        pl_a_next_q <= (pl_a_shift > A_MAX) ? A_MAX[15:0] : (pl_a_shift < A_MIN) ? A_MIN[15:0] : pl_a_shift[15:0];
        pl_b_next_q <= (pl_b_shift > B_MAX) ? B_MAX[15:0] : (pl_b_shift < B_MIN) ? B_MIN[15:0] : pl_b_shift[15:0];
      end

      // busy from the end of the block to the write, or to a held update
      if (pl_moments_done) begin
        pl_gsop_busy_q <= 1'b1;
      end else if ((pl_gsop_m2 && !pl_gsop_start) || pl_gsop_r4) begin
        pl_gsop_busy_q <= 1'b0;
      end
    end
  end

  assign pl_gsop_busy = pl_gsop_busy_q || pl_e_busy || pl_c_busy;

  // AGC update
  wire pl_agc_low;
  wire pl_agc_start;
  wire pl_g_busy;
  wire pl_g_done;
  wire signed [17:0] pl_g_quot;
  wire [NUM_W-1:0] pl_agc_num;
  wire [DEN_W-1:0] pl_agc_den;
  wire signed [17:0] pl_cg_clamped;
  wire signed [34:0] pl_g_shift;
  reg pl_agc_busy_q;
  reg pl_agc_r1;
  reg pl_agc_r2;
  reg signed [ZM_IG_COEF_W:0] pl_agc_c_r1;
  reg signed [34:0] pl_prod_g_r2;

  assign pl_agc_low   = (pl_out_mean >> pl_agc_min) == {DEN_W{1'b0}};
  assign pl_agc_start = pl_out_done && pl_agc_en && !pl_agc_low;
  assign pl_agc_num   = {pl_target_power[DEN_W-2:0], 1'b0} + pl_target_power + {1'b0, pl_out_mean};
  assign pl_agc_den   = pl_target_power + {pl_out_mean[DEN_W-2:0], 1'b0} + pl_out_mean;

  zm_ingress_ratio #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_g_ratio (
      .clk     (clk),
      .rst_n   (rst_n),
      .rt_start(pl_agc_start),
      .rt_num  (pl_agc_num),
      .rt_den  (pl_agc_den),
      .rt_busy (pl_g_busy),
      .rt_done (pl_g_done),
      .rt_quot (pl_g_quot)
  );

  assign pl_cg_clamped = (pl_g_quot > C_MAX) ? C_MAX : (pl_g_quot < 18'sd0) ? 18'sd0 : pl_g_quot;
  assign pl_g_shift = pl_prod_g_r2 >>> 14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_agc_busy_q <= 1'b0;
      pl_agc_r1 <= 1'b0;
      pl_agc_r2 <= 1'b0;
      pl_agc_c_r1 <= {(ZM_IG_COEF_W + 1) {1'b0}};
      pl_prod_g_r2 <= 35'sd0;
      pl_g_next_q <= ZM_IG_G_ONE;
    end else begin
      pl_agc_r1 <= pl_g_done;
      pl_agc_r2 <= pl_agc_r1;
      if (pl_g_done) begin
        pl_agc_c_r1 <= pl_cg_clamped[ZM_IG_COEF_W:0];
      end
      if (pl_agc_r1) begin
        pl_prod_g_r2 <= pl_agc_c_r1 * $signed({1'b0, pl_g_next_q});
      end
      if (pl_out_done && !pl_agc_en) begin
        pl_g_next_q <= ZM_IG_G_ONE;
      end else if (pl_agc_r2) begin
        pl_g_next_q <= (pl_g_shift > G_MAX) ? G_MAX[15:0] : (pl_g_shift < G_MIN) ? G_MIN[15:0] : pl_g_shift[15:0];
      end
      if (pl_agc_start) begin
        pl_agc_busy_q <= 1'b1;
      end else if (pl_agc_r2) begin
        pl_agc_busy_q <= 1'b0;
      end
    end
  end

  assign pl_agc_busy = pl_agc_busy_q || pl_g_busy;

endmodule

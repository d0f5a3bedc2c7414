// Ingress conditioning

module zm_ingress #(
    parameter P = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              adc_valid,
    input  wire [ 2*P*8-1:0] adc_xi,
    input  wire [ 2*P*8-1:0] adc_xq,
    input  wire [ 2*P*8-1:0] adc_yi,
    input  wire [ 2*P*8-1:0] adc_yq,
    input  wire              cm_tok,
    input  wire [       5:0] cm_tok_lane,
    input  wire [      31:0] cfg_ing_skew,
    input  wire [      31:0] cfg_ing_dc,
    input  wire [      31:0] cfg_ing_gsop,
    input  wire [      31:0] cfg_ing_agc,
    input  wire              seq_clear,
    output wire              ig_valid,
    output wire [2*P*12-1:0] ig_xi,
    output wire [2*P*12-1:0] ig_xq,
    output wire [2*P*12-1:0] ig_yi,
    output wire [2*P*12-1:0] ig_yq,
    output wire [       7:0] ig_sb,
    output wire              ig_stat_valid,
    output wire [      31:0] ig_power_x,
    output wire [      31:0] ig_power_y,
    output wire [      15:0] ig_clip_x,
    output wire [      15:0] ig_clip_y
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_ingress.vh"

  localparam STAGES = 8;
  localparam PERIOD_W = ZM_IG_HALF_W + 1;
  localparam integer HALF_LAST_INT = ZM_IG_HALF - 1;
  localparam [PERIOD_W-1:0] HALF_LAST = HALF_LAST_INT[PERIOD_W-1:0];

  // configuration fields
  wire [ZM_SKEW_W-1:0] ig_skew_xi;
  wire [ZM_SKEW_W-1:0] ig_skew_xq;
  wire [ZM_SKEW_W-1:0] ig_skew_yi;
  wire [ZM_SKEW_W-1:0] ig_skew_yq;
  wire [ZM_ING_DC_SHIFT_W-1:0] ig_dc_shift;
  wire ig_dc_en;
  wire ig_gsop_en;
  wire [ZM_ING_MIN_W-1:0] ig_gsop_min;
  wire [ZM_ING_GSOP_SHIFT_W-1:0] ig_gsop_shift;
  wire ig_agc_en;
  wire [ZM_ING_MIN_W-1:0] ig_agc_min;
  wire [ZM_ING_TARGET_W-1:0] ig_agc_target;

  assign ig_skew_xi = cfg_ing_skew[ZM_ING_SKEW_XI+:ZM_SKEW_W];
  assign ig_skew_xq = cfg_ing_skew[ZM_ING_SKEW_XQ+:ZM_SKEW_W];
  assign ig_skew_yi = cfg_ing_skew[ZM_ING_SKEW_YI+:ZM_SKEW_W];
  assign ig_skew_yq = cfg_ing_skew[ZM_ING_SKEW_YQ+:ZM_SKEW_W];
  assign ig_dc_shift = cfg_ing_dc[ZM_ING_DC_SHIFT+:ZM_ING_DC_SHIFT_W];
  assign ig_dc_en = cfg_ing_dc[ZM_ING_DC_EN];
  assign ig_gsop_en = cfg_ing_gsop[ZM_ING_GSOP_EN];
  assign ig_gsop_min = cfg_ing_gsop[ZM_ING_GSOP_MIN+:ZM_ING_MIN_W];
  assign ig_gsop_shift = cfg_ing_gsop[ZM_ING_GSOP_SHIFT+:ZM_ING_GSOP_SHIFT_W];
  assign ig_agc_en = cfg_ing_agc[ZM_ING_AGC_EN];
  assign ig_agc_min = cfg_ing_agc[ZM_ING_AGC_MIN+:ZM_ING_MIN_W];
  assign ig_agc_target = cfg_ing_agc[ZM_ING_AGC_TARGET+:ZM_ING_TARGET_W];

  // count valid beats into periods
  reg [PERIOD_W-1:0] ig_period_q;
  wire ig_meas_in;
  wire ig_first_in;
  wire ig_last_in;

  assign ig_first_in = ig_period_q == {PERIOD_W{1'b0}};
  assign ig_meas_in  = !ig_period_q[PERIOD_W-1];
  assign ig_last_in  = ig_period_q == HALF_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_period_q <= {PERIOD_W{1'b0}};
    end else if (adc_valid) begin
      ig_period_q <= ig_period_q + 1'b1;
    end
  end

  // beat flags and sideband down the pipeline
  reg [STAGES-1:0] ig_valid_q;
  reg [STAGES-1:0] ig_first_q;
  reg [STAGES-1:0] ig_meas_q;
  reg [STAGES-1:0] ig_last_q;
  reg [ZM_SB_W-1:0] ig_sb_q[2:ZM_IG_LAT];
  wire [ZM_SB_W-1:0] ig_sb_s1;
  integer stage;

  // zm_ctl sends the token and lane of a beat one clock after the beat, so
  // they join it after the input register.
  assign ig_sb_s1 = ig_valid_q[0] ? {cm_tok_lane, 1'b0, cm_tok} : {ZM_SB_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_q <= {STAGES{1'b0}};
      ig_first_q <= {STAGES{1'b0}};
      ig_meas_q  <= {STAGES{1'b0}};
      ig_last_q  <= {STAGES{1'b0}};
      for (stage = 2; stage <= ZM_IG_LAT; stage = stage + 1) begin
        ig_sb_q[stage] <= {ZM_SB_W{1'b0}};
      end
    end else begin
      ig_valid_q <= {ig_valid_q[STAGES-2:0], adc_valid};
      ig_first_q <= {ig_first_q[STAGES-2:0], ig_first_in};
      ig_meas_q  <= {ig_meas_q[STAGES-2:0], ig_meas_in};
      ig_last_q  <= {ig_last_q[STAGES-2:0], ig_last_in};
      ig_sb_q[2] <= ig_sb_s1;
      for (stage = 3; stage <= ZM_IG_LAT; stage = stage + 1) begin
        ig_sb_q[stage] <= ig_sb_q[stage-1];
      end
    end
  end

  // stage vectors: bit k is the beat at stage k
  wire [STAGES:0] ig_valid_st;
  wire [STAGES:0] ig_first_st;
  wire [STAGES:0] ig_meas_st;
  wire [STAGES:0] ig_last_st;

  assign ig_valid_st = {ig_valid_q, adc_valid};
  assign ig_first_st = {ig_first_q, ig_first_in};
  assign ig_meas_st  = {ig_meas_q, ig_meas_in};
  assign ig_last_st  = {ig_last_q, ig_last_in};

  // input register
  reg [ZM_ADC_BUS-1:0] ig_xi_s1;
  reg [ZM_ADC_BUS-1:0] ig_xq_s1;
  reg [ZM_ADC_BUS-1:0] ig_yi_s1;
  reg [ZM_ADC_BUS-1:0] ig_yq_s1;

  always @(posedge clk) begin
    if (adc_valid) begin
      ig_xi_s1 <= adc_xi;
      ig_xq_s1 <= adc_xq;
      ig_yi_s1 <= adc_yi;
      ig_yq_s1 <= adc_yq;
    end
  end

  // Take the skews with the beat, so that a register write in the clock
  // after a beat does not reach back to that beat.
  reg [ZM_SKEW_W-1:0] ig_skew_xi_s1;
  reg [ZM_SKEW_W-1:0] ig_skew_xq_s1;
  reg [ZM_SKEW_W-1:0] ig_skew_yi_s1;
  reg [ZM_SKEW_W-1:0] ig_skew_yq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_skew_xi_s1 <= {ZM_SKEW_W{1'b0}};
      ig_skew_xq_s1 <= {ZM_SKEW_W{1'b0}};
      ig_skew_yi_s1 <= {ZM_SKEW_W{1'b0}};
      ig_skew_yq_s1 <= {ZM_SKEW_W{1'b0}};
    end else if (adc_valid) begin
      ig_skew_xi_s1 <= ig_skew_xi;
      ig_skew_xq_s1 <= ig_skew_xq;
      ig_skew_yi_s1 <= ig_skew_yi;
      ig_skew_yq_s1 <= ig_skew_yq;
    end
  end

  // deskew and DC removal per ADC lane
  wire [ZM_ADC_BUS-1:0] ig_dxi_s2;
  wire [ZM_ADC_BUS-1:0] ig_dxq_s2;
  wire [ZM_ADC_BUS-1:0] ig_dyi_s2;
  wire [ZM_ADC_BUS-1:0] ig_dyq_s2;
  wire [ZM_NS*ZM_IG_V_W-1:0] ig_vxi_s3;
  wire [ZM_NS*ZM_IG_V_W-1:0] ig_vxq_s3;
  wire [ZM_NS*ZM_IG_V_W-1:0] ig_vyi_s3;
  wire [ZM_NS*ZM_IG_V_W-1:0] ig_vyq_s3;

  zm_ingress_lane #(
      .P(P)
  ) u_lane_xi (
      .clk        (clk),
      .rst_n      (rst_n),
      .ln_skew    (ig_skew_xi_s1),
      .ln_dc_shift(ig_dc_shift),
      .ln_dc_en   (ig_dc_en),
      .ln_valid_s1(ig_valid_st[1]),
      .ln_first_s1(ig_first_st[1]),
      .ln_raw_s1  (ig_xi_s1),
      .ln_valid_s2(ig_valid_st[2]),
      .ln_first_s2(ig_first_st[2]),
      .ln_meas_s2 (ig_meas_st[2]),
      .ln_last_s2 (ig_last_st[2]),
      .ln_dsk_s2  (ig_dxi_s2),
      .ln_v_s3    (ig_vxi_s3)
  );

  zm_ingress_lane #(
      .P(P)
  ) u_lane_xq (
      .clk        (clk),
      .rst_n      (rst_n),
      .ln_skew    (ig_skew_xq_s1),
      .ln_dc_shift(ig_dc_shift),
      .ln_dc_en   (ig_dc_en),
      .ln_valid_s1(ig_valid_st[1]),
      .ln_first_s1(ig_first_st[1]),
      .ln_raw_s1  (ig_xq_s1),
      .ln_valid_s2(ig_valid_st[2]),
      .ln_first_s2(ig_first_st[2]),
      .ln_meas_s2 (ig_meas_st[2]),
      .ln_last_s2 (ig_last_st[2]),
      .ln_dsk_s2  (ig_dxq_s2),
      .ln_v_s3    (ig_vxq_s3)
  );

  zm_ingress_lane #(
      .P(P)
  ) u_lane_yi (
      .clk        (clk),
      .rst_n      (rst_n),
      .ln_skew    (ig_skew_yi_s1),
      .ln_dc_shift(ig_dc_shift),
      .ln_dc_en   (ig_dc_en),
      .ln_valid_s1(ig_valid_st[1]),
      .ln_first_s1(ig_first_st[1]),
      .ln_raw_s1  (ig_yi_s1),
      .ln_valid_s2(ig_valid_st[2]),
      .ln_first_s2(ig_first_st[2]),
      .ln_meas_s2 (ig_meas_st[2]),
      .ln_last_s2 (ig_last_st[2]),
      .ln_dsk_s2  (ig_dyi_s2),
      .ln_v_s3    (ig_vyi_s3)
  );

  zm_ingress_lane #(
      .P(P)
  ) u_lane_yq (
      .clk        (clk),
      .rst_n      (rst_n),
      .ln_skew    (ig_skew_yq_s1),
      .ln_dc_shift(ig_dc_shift),
      .ln_dc_en   (ig_dc_en),
      .ln_valid_s1(ig_valid_st[1]),
      .ln_first_s1(ig_first_st[1]),
      .ln_raw_s1  (ig_yq_s1),
      .ln_valid_s2(ig_valid_st[2]),
      .ln_first_s2(ig_first_st[2]),
      .ln_meas_s2 (ig_meas_st[2]),
      .ln_last_s2 (ig_last_st[2]),
      .ln_dsk_s2  (ig_dyq_s2),
      .ln_v_s3    (ig_vyq_s3)
  );

  // Gram-Schmidt and AGC per polarization
  wire ig_stat_valid_x;
  wire ig_stat_valid_y;
  wire ig_gsop_busy_x;
  wire ig_gsop_busy_y;
  wire ig_agc_busy_x;
  wire ig_agc_busy_y;

  zm_ingress_pol #(
      .P(P)
  ) u_pol_x (
      .clk          (clk),
      .rst_n        (rst_n),
      .pl_gsop_en   (ig_gsop_en),
      .pl_gsop_min  (ig_gsop_min),
      .pl_gsop_shift(ig_gsop_shift),
      .pl_agc_en    (ig_agc_en),
      .pl_agc_min   (ig_agc_min),
      .pl_agc_target(ig_agc_target),
      .pl_load_s2   (ig_valid_st[2] && ig_first_st[2]),
      .pl_load_s4   (ig_valid_st[4] && ig_first_st[4]),
      .pl_valid_s3  (ig_valid_st[3]),
      .pl_first_s3  (ig_first_st[3]),
      .pl_meas_s3   (ig_meas_st[3]),
      .pl_last_s3   (ig_last_st[3]),
      .pl_valid_s6  (ig_valid_st[6]),
      .pl_first_s6  (ig_first_st[6]),
      .pl_meas_s6   (ig_meas_st[6]),
      .pl_last_s6   (ig_last_st[6]),
      .pl_valid_s8  (ig_valid_st[8]),
      .pl_first_s8  (ig_first_st[8]),
      .pl_meas_s8   (ig_meas_st[8]),
      .pl_last_s8   (ig_last_st[8]),
      .pl_di_s2     (ig_dxi_s2),
      .pl_dq_s2     (ig_dxq_s2),
      .pl_vi_s3     (ig_vxi_s3),
      .pl_vq_s3     (ig_vxq_s3),
      .pl_out_i_s7  (ig_xi),
      .pl_out_q_s7  (ig_xq),
      .pl_stat_valid(ig_stat_valid_x),
      .pl_power     (ig_power_x),
      .pl_clip      (ig_clip_x),
      .pl_gsop_busy (ig_gsop_busy_x),
      .pl_agc_busy  (ig_agc_busy_x)
  );

  zm_ingress_pol #(
      .P(P)
  ) u_pol_y (
      .clk          (clk),
      .rst_n        (rst_n),
      .pl_gsop_en   (ig_gsop_en),
      .pl_gsop_min  (ig_gsop_min),
      .pl_gsop_shift(ig_gsop_shift),
      .pl_agc_en    (ig_agc_en),
      .pl_agc_min   (ig_agc_min),
      .pl_agc_target(ig_agc_target),
      .pl_load_s2   (ig_valid_st[2] && ig_first_st[2]),
      .pl_load_s4   (ig_valid_st[4] && ig_first_st[4]),
      .pl_valid_s3  (ig_valid_st[3]),
      .pl_first_s3  (ig_first_st[3]),
      .pl_meas_s3   (ig_meas_st[3]),
      .pl_last_s3   (ig_last_st[3]),
      .pl_valid_s6  (ig_valid_st[6]),
      .pl_first_s6  (ig_first_st[6]),
      .pl_meas_s6   (ig_meas_st[6]),
      .pl_last_s6   (ig_last_st[6]),
      .pl_valid_s8  (ig_valid_st[8]),
      .pl_first_s8  (ig_first_st[8]),
      .pl_meas_s8   (ig_meas_st[8]),
      .pl_last_s8   (ig_last_st[8]),
      .pl_di_s2     (ig_dyi_s2),
      .pl_dq_s2     (ig_dyq_s2),
      .pl_vi_s3     (ig_vyi_s3),
      .pl_vq_s3     (ig_vyq_s3),
      .pl_out_i_s7  (ig_yi),
      .pl_out_q_s7  (ig_yq),
      .pl_stat_valid(ig_stat_valid_y),
      .pl_power     (ig_power_y),
      .pl_clip      (ig_clip_y),
      .pl_gsop_busy (ig_gsop_busy_y),
      .pl_agc_busy  (ig_agc_busy_y)
  );

  assign ig_stat_valid = ig_stat_valid_x || ig_stat_valid_y;
  assign ig_valid = ig_valid_st[ZM_IG_LAT];
  assign ig_sb = ig_sb_q[ZM_IG_LAT];

endmodule

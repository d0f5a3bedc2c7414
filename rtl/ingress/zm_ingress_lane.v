// Ingress lane deskew and DC removal

module zm_ingress_lane #(
    parameter P = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       4:0] ln_skew,
    input  wire [       3:0] ln_dc_shift,
    input  wire              ln_dc_en,
    input  wire              ln_valid_s1,
    input  wire              ln_first_s1,
    input  wire [ 2*P*8-1:0] ln_raw_s1,
    input  wire              ln_valid_s2,
    input  wire              ln_first_s2,
    input  wire              ln_meas_s2,
    input  wire              ln_last_s2,
    output reg  [ 2*P*8-1:0] ln_dsk_s2,
    output reg  [2*P*13-1:0] ln_v_s3
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_ingress.vh"

  localparam HIST = ZM_SKEW_MAX;
  localparam WIN = HIST + ZM_NS;
  localparam GROUPS = (ZM_NS + ZM_IG_GROUP - 1) / ZM_IG_GROUP;
  localparam DC_SUM_W = 24;
  localparam DC_W = 17;

  reg         [     HIST*ZM_ADC_W-1:0] ln_hist_q;
  wire        [      WIN*ZM_ADC_W-1:0] ln_window;
  wire        [                   4:0] ln_skew_clip;
  wire                                 ln_dc_done;
  wire signed [          DC_SUM_W-1:0] ln_dc_sum;
  reg signed  [              DC_W-1:0] ln_dc_next_q;
  wire signed [          DC_SUM_W-1:0] ln_dc_mean_wide;
  wire signed [              DC_W-1:0] ln_dc_mean;
  wire signed [              DC_W-1:0] ln_dcr_wide;
  wire signed [                DC_W:0] ln_dc_step;
  wire signed [              DC_W-1:0] ln_dc_update;
  wire signed [                  12:0] ln_dcr_next;
  reg         [         GROUPS*13-1:0] ln_dcr_q;
  wire        [ZM_IG_NST*ZM_ADC_W-1:0] ln_dc_terms;

  genvar lane;
  genvar group;

  // keep the last 16 samples across beats
  assign ln_window = {ln_raw_s1, ln_hist_q};
  assign ln_skew_clip = (ln_skew > HIST[4:0]) ? HIST[4:0] : ln_skew;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_hist_q <= {(HIST * ZM_ADC_W) {1'b0}};
    end else if (ln_valid_s1) begin
      ln_hist_q <= ln_window[WIN*ZM_ADC_W-1-:HIST*ZM_ADC_W];
    end
  end

  // pick each sample s positions back
  generate
    for (lane = 0; lane < ZM_NS; lane = lane + 1) begin : g_deskew
      localparam [7:0] LANE_BASE = HIST + lane;
      wire [7:0] ln_source;
      assign ln_source = LANE_BASE - {3'b000, ln_skew_clip};
      always @(posedge clk) begin
        ln_dsk_s2[lane*ZM_ADC_W+:ZM_ADC_W] <= ln_window[ln_source*ZM_ADC_W+:ZM_ADC_W];
      end
    end
  endgenerate

  // measure the block mean
  assign ln_dc_terms = ln_dsk_s2[ZM_IG_NST*ZM_ADC_W-1:0];

  zm_ingress_stat #(
      .N    (ZM_IG_NST),
      .IN_W (ZM_ADC_W),
      .SUM_W(DC_SUM_W)
  ) u_dc_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(ln_valid_s2),
      .st_first(ln_first_s2),
      .st_meas (ln_meas_s2),
      .st_last (ln_last_s2),
      .st_terms(ln_dc_terms),
      .st_done (ln_dc_done),
      .st_sum  (ln_dc_sum)
  );

  // filter the block means
  assign ln_dc_mean_wide = ln_dc_sum >>> (ZM_IG_LOG_N - 8);
  assign ln_dc_mean = ln_dc_mean_wide[DC_W-1:0];
  assign ln_dc_step = ($signed(
      {ln_dc_mean[DC_W-1], ln_dc_mean}
  ) - $signed(
      {ln_dc_next_q[DC_W-1], ln_dc_next_q}
  )) >>> ln_dc_shift;
  assign ln_dc_update = ln_dc_next_q + ln_dc_step[DC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_dc_next_q <= {DC_W{1'b0}};
    end else if (ln_dc_done) begin
      ln_dc_next_q <= ln_dc_en ? ln_dc_update : {DC_W{1'b0}};
    end
  end

  // round to four fraction bits, one copy per lane group
  assign ln_dcr_wide = (ln_dc_next_q + 17'sd8) >>> 4;
  assign ln_dcr_next = ln_dcr_wide[12:0];

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_dcr
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ln_dcr_q[group*13+:13] <= 13'd0;
        end else if (ln_valid_s1 && ln_first_s1) begin
          ln_dcr_q[group*13+:13] <= ln_dcr_next;
        end
      end
    end

    // subtract the estimate
    for (lane = 0; lane < ZM_NS; lane = lane + 1) begin : g_sub
      wire signed [12:0] ln_sample_scaled;
      wire signed [12:0] ln_sample_dcr;
      assign ln_sample_scaled = {
        ln_dsk_s2[lane*ZM_ADC_W+ZM_ADC_W-1], ln_dsk_s2[lane*ZM_ADC_W+:ZM_ADC_W], 4'b0000
      };
      assign ln_sample_dcr = ln_dcr_q[(lane/ZM_IG_GROUP)*13+:13];
      always @(posedge clk) begin
        ln_v_s3[lane*13+:13] <= ln_sample_scaled - ln_sample_dcr;
      end
    end
  endgenerate

endmodule

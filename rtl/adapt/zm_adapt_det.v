// Singularity detector

module zm_adapt_det #(
    parameter NTAPS = 15
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [4*NTAPS*16-1:0] dt_taps_re,
    input  wire [4*NTAPS*16-1:0] dt_taps_im,
    input  wire [     NTAPS-1:0] dt_mask,
    input  wire                  dt_enable,
    input  wire [           7:0] dt_threshold,
    output reg                   dt_singular,
    output reg                   dt_singular_rise,
    output reg  [          15:0] dt_mag,
    output wire [      4*16-1:0] dt_gain_re,
    output wire [      4*16-1:0] dt_gain_im
);

  localparam TAP_W = 16;
  localparam FAN = 4;
  localparam SLOTS = FAN * FAN * FAN;
  localparam GROUPS_1 = FAN * FAN;
  localparam GROUPS_2 = FAN;
  localparam S1_W = TAP_W + 2;
  localparam S2_W = TAP_W + 4;
  localparam S3_W = TAP_W + 6;
  localparam SUM_SHIFT = 2;
  localparam PROD_W = 2 * TAP_W;
  localparam DET_W = PROD_W + 2;
  localparam DET_SHIFT = 16;
  localparam MAG_W = TAP_W + 1;
  localparam PIPE = 9;
  // the mag stage first sees post-reset taps seven clocks after reset
  localparam MAG_LIVE = 6;
  localparam PARTS = 8;

  // parts of the responses
  localparam XX_RE = 0;
  localparam XX_IM = 1;
  localparam XY_RE = 2;
  localparam XY_IM = 3;
  localparam YX_RE = 4;
  localparam YX_IM = 5;
  localparam YY_RE = 6;
  localparam YY_IM = 7;

  // summed responses, one per filter and part (xx re, xx im, xy re, ...)
  wire [PARTS*GROUPS_1*S1_W-1:0] dt_sum_s1;
  wire [PARTS*GROUPS_2*S2_W-1:0] dt_sum_s2;
  wire [PARTS*TAP_W-1:0] dt_resp_s4;
  reg [8*PROD_W-1:0] dt_prod_s5;
  reg signed [DET_W-1:0] dt_det_re_s6;
  reg signed [DET_W-1:0] dt_det_im_s6;
  reg signed [TAP_W-1:0] dt_det_re_s7;
  reg signed [TAP_W-1:0] dt_det_im_s7;
  reg [PIPE-1:0] dt_live_q;

  wire signed [S1_W-1:0] dt_term[0:PARTS*SLOTS-1];
  wire [MAG_W-1:0] dt_abs_re_s7;
  wire dt_singular_next;
  wire [MAG_W-1:0] dt_abs_im_s7;

  // masked taps padded to the full tree
  genvar part;
  genvar slot;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        if (slot < NTAPS) begin : g_tap
          localparam BASE = ((part / 2) * NTAPS + slot) * TAP_W;
          wire [TAP_W-1:0] dt_tap;
          assign dt_tap = (part % 2 == 0) ? dt_taps_re[BASE+:TAP_W] : dt_taps_im[BASE+:TAP_W];
          assign dt_term[part*SLOTS+slot] = dt_mask[slot] ? {{2{dt_tap[TAP_W-1]}}, dt_tap} : {S1_W{1'b0}};
        end else begin : g_pad
          assign dt_term[part*SLOTS+slot] = {S1_W{1'b0}};
        end
      end
    end
  endgenerate

  // add the active taps of each filter
  genvar index;
  genvar group;
  generate
    for (index = 0; index < PARTS; index = index + 1) begin : g_sum
      reg signed [ S3_W-1:0] dt_part_sum_s3;
      reg signed [TAP_W-1:0] dt_part_resp_s4;

      for (group = 0; group < GROUPS_1; group = group + 1) begin : g_s1
        reg signed [S1_W-1:0] dt_group_sum_s1;
        always @(posedge clk) begin
          dt_group_sum_s1 <= (dt_term[index*SLOTS+FAN*group] + dt_term[index*SLOTS+FAN*group+1]) +
              (dt_term[index*SLOTS+FAN*group+2] + dt_term[index*SLOTS+FAN*group+3]);
        end
        assign dt_sum_s1[(index*GROUPS_1+group)*S1_W+:S1_W] = dt_group_sum_s1;
      end

      for (group = 0; group < GROUPS_2; group = group + 1) begin : g_s2
        localparam integer FIRST = index * GROUPS_1 + FAN * group;
        reg signed [S2_W-1:0] dt_group_sum_s2;
        always @(posedge clk) begin
          dt_group_sum_s2 <=
              (widen1(dt_sum_s1[FIRST*S1_W+:S1_W]) + widen1(dt_sum_s1[(FIRST+1)*S1_W+:S1_W])) +
              (widen1(dt_sum_s1[(FIRST+2)*S1_W+:S1_W]) + widen1(dt_sum_s1[(FIRST+3)*S1_W+:S1_W]));
        end
        assign dt_sum_s2[(index*GROUPS_2+group)*S2_W+:S2_W] = dt_group_sum_s2;
      end

      always @(posedge clk) begin
        dt_part_sum_s3 <= (widen2(
            dt_sum_s2[(index*GROUPS_2)*S2_W+:S2_W]
        ) + widen2(
            dt_sum_s2[(index*GROUPS_2+1)*S2_W+:S2_W]
        )) + (widen2(
            dt_sum_s2[(index*GROUPS_2+2)*S2_W+:S2_W]
        ) + widen2(
            dt_sum_s2[(index*GROUPS_2+3)*S2_W+:S2_W]
        ));
        dt_part_resp_s4 <= clip(dt_part_sum_s3 >>> SUM_SHIFT);
      end
      assign dt_resp_s4[index*TAP_W+:TAP_W] = dt_part_resp_s4;
    end
  endgenerate

  // responses as a 2x2 matrix for the rotation update
  genvar element;
  generate
    for (element = 0; element < 4; element = element + 1) begin : g_gain
      assign dt_gain_re[element*TAP_W+:TAP_W] = dt_resp_s4[(2*element)*TAP_W+:TAP_W];
      assign dt_gain_im[element*TAP_W+:TAP_W] = dt_resp_s4[(2*element+1)*TAP_W+:TAP_W];
    end
  endgenerate

  // determinant gxx gyy - gxy gyx
  wire signed [TAP_W-1:0] dt_xx_re_s4 = dt_resp_s4[XX_RE*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_xx_im_s4 = dt_resp_s4[XX_IM*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_xy_re_s4 = dt_resp_s4[XY_RE*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_xy_im_s4 = dt_resp_s4[XY_IM*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_yx_re_s4 = dt_resp_s4[YX_RE*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_yx_im_s4 = dt_resp_s4[YX_IM*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_yy_re_s4 = dt_resp_s4[YY_RE*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] dt_yy_im_s4 = dt_resp_s4[YY_IM*TAP_W+:TAP_W];

  always @(posedge clk) begin
    dt_prod_s5[0*PROD_W+:PROD_W] <= dt_xx_re_s4 * dt_yy_re_s4;
    dt_prod_s5[1*PROD_W+:PROD_W] <= dt_xx_im_s4 * dt_yy_im_s4;
    dt_prod_s5[2*PROD_W+:PROD_W] <= dt_xx_re_s4 * dt_yy_im_s4;
    dt_prod_s5[3*PROD_W+:PROD_W] <= dt_xx_im_s4 * dt_yy_re_s4;
    dt_prod_s5[4*PROD_W+:PROD_W] <= dt_xy_re_s4 * dt_yx_re_s4;
    dt_prod_s5[5*PROD_W+:PROD_W] <= dt_xy_im_s4 * dt_yx_im_s4;
    dt_prod_s5[6*PROD_W+:PROD_W] <= dt_xy_re_s4 * dt_yx_im_s4;
    dt_prod_s5[7*PROD_W+:PROD_W] <= dt_xy_im_s4 * dt_yx_re_s4;
  end

  always @(posedge clk) begin
    dt_det_re_s6 <= (widen_prod(
        dt_prod_s5[0*PROD_W+:PROD_W]
    ) - widen_prod(
        dt_prod_s5[1*PROD_W+:PROD_W]
    )) - (widen_prod(
        dt_prod_s5[4*PROD_W+:PROD_W]
    ) - widen_prod(
        dt_prod_s5[5*PROD_W+:PROD_W]
    ));
    dt_det_im_s6 <= (widen_prod(
        dt_prod_s5[2*PROD_W+:PROD_W]
    ) + widen_prod(
        dt_prod_s5[3*PROD_W+:PROD_W]
    )) - (widen_prod(
        dt_prod_s5[6*PROD_W+:PROD_W]
    ) + widen_prod(
        dt_prod_s5[7*PROD_W+:PROD_W]
    ));
    dt_det_re_s7 <= clip_det(dt_det_re_s6 >>> DET_SHIFT);
    dt_det_im_s7 <= clip_det(dt_det_im_s6 >>> DET_SHIFT);
  end

  // compare the larger part with the threshold
  assign dt_abs_re_s7 = dt_det_re_s7[TAP_W-1] ? -{1'b1, dt_det_re_s7} : {1'b0, dt_det_re_s7};
  assign dt_abs_im_s7 = dt_det_im_s7[TAP_W-1] ? -{1'b1, dt_det_im_s7} : {1'b0, dt_det_im_s7};

  assign dt_singular_next = dt_live_q[PIPE-1] && dt_enable && ({8'd0, dt_threshold} > dt_mag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_live_q <= {PIPE{1'b0}};
      dt_mag <= 16'd0;
      dt_singular <= 1'b0;
      dt_singular_rise <= 1'b0;
    end else begin
      dt_live_q <= {dt_live_q[PIPE-2:0], 1'b1};
      dt_mag <= !dt_live_q[MAG_LIVE] ? 16'd0 :
          (dt_abs_re_s7 > dt_abs_im_s7) ? dt_abs_re_s7[TAP_W-1:0] : dt_abs_im_s7[TAP_W-1:0];
      dt_singular <= dt_singular_next;
      dt_singular_rise <= dt_singular_next && !dt_singular;
    end
  end

  function signed [S2_W-1:0] widen1;
    input signed [S1_W-1:0] value;
    begin
      widen1 = {{(S2_W - S1_W) {value[S1_W-1]}}, value};
    end
  endfunction

  function signed [S3_W-1:0] widen2;
    input signed [S2_W-1:0] value;
    begin
      widen2 = {{(S3_W - S2_W) {value[S2_W-1]}}, value};
    end
  endfunction

  function signed [DET_W-1:0] widen_prod;
    input signed [PROD_W-1:0] value;
    begin
      widen_prod = {{(DET_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  function signed [TAP_W-1:0] clip;
    input signed [S3_W-1:0] value;
    begin
      if (value > $signed({{(S3_W - TAP_W + 1) {1'b0}}, {(TAP_W - 1) {1'b1}}})) begin
        clip = {1'b0, {(TAP_W - 1) {1'b1}}};
      end else if (value < $signed({{(S3_W - TAP_W + 1) {1'b1}}, {(TAP_W - 1) {1'b0}}})) begin
        clip = {1'b1, {(TAP_W - 1) {1'b0}}};
      end else begin
        clip = value[TAP_W-1:0];
      end
    end
  endfunction

  function signed [TAP_W-1:0] clip_det;
    input signed [DET_W-1:0] value;
    begin
      if (value > $signed({{(DET_W - TAP_W + 1) {1'b0}}, {(TAP_W - 1) {1'b1}}})) begin
        clip_det = {1'b0, {(TAP_W - 1) {1'b1}}};
      end else if (value < $signed({{(DET_W - TAP_W + 1) {1'b1}}, {(TAP_W - 1) {1'b0}}})) begin
        clip_det = {1'b1, {(TAP_W - 1) {1'b0}}};
      end else begin
        clip_det = value[TAP_W-1:0];
      end
    end
  endfunction

endmodule

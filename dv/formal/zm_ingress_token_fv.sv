// Ingress token proof

module zm_ingress_token_fv #(
    parameter P = 4
) (
    input wire clk,
    input wire rst_n,

    input wire             adc_valid,
    input wire [2*P*8-1:0] adc_xi,
    input wire [2*P*8-1:0] adc_xq,
    input wire [2*P*8-1:0] adc_yi,
    input wire [2*P*8-1:0] adc_yq,
    input wire             cm_tok,
    input wire [      5:0] cm_tok_lane,
    input wire [     31:0] cfg_ing_skew,
    input wire [     31:0] cfg_ing_dc,
    input wire [     31:0] cfg_ing_gsop,
    input wire [     31:0] cfg_ing_agc,
    input wire             seq_clear
);

  localparam LAT = 7;

  // The token and lane of a beat arrive one clock after the beat.
  reg adc_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_valid_q <= 1'b0;
    end else begin
      adc_valid_q <= adc_valid;
    end
  end

  wire              ig_valid;
  wire [2*P*12-1:0] ig_xi;
  wire [2*P*12-1:0] ig_xq;
  wire [2*P*12-1:0] ig_yi;
  wire [2*P*12-1:0] ig_yq;
  wire [       7:0] ig_sb;
  wire              ig_stat_valid;
  wire [      31:0] ig_power_x;
  wire [      31:0] ig_power_y;
  wire [      15:0] ig_clip_x;
  wire [      15:0] ig_clip_y;

  zm_ingress #(
      .P(P)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .cm_tok       (cm_tok),
      .cm_tok_lane  (cm_tok_lane),
      .cfg_ing_skew (cfg_ing_skew),
      .cfg_ing_dc   (cfg_ing_dc),
      .cfg_ing_gsop (cfg_ing_gsop),
      .cfg_ing_agc  (cfg_ing_agc),
      .seq_clear    (seq_clear),
      .ig_valid     (ig_valid),
      .ig_xi        (ig_xi),
      .ig_xq        (ig_xq),
      .ig_yi        (ig_yi),
      .ig_yq        (ig_yq),
      .ig_sb        (ig_sb),
      .ig_stat_valid(ig_stat_valid),
      .ig_power_x   (ig_power_x),
      .ig_power_y   (ig_power_y),
      .ig_clip_x    (ig_clip_x),
      .ig_clip_y    (ig_clip_y)
  );

`ifdef FORMAL
  reg        fv_init_q = 1'b1;
  wire       fv_valid;
  wire       fv_tok;
  wire [5:0] fv_lane;

  // start in reset
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  // expected output beat
  zm_token_ref #(
      .LAT   (LAT - 1),
      .HELD  (0),
      .LANE_W(6)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (adc_valid_q),
      .rf_in_tok   (cm_tok),
      .rf_in_lane  (cm_tok_lane),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_lane)
  );

  // same beat, same token, same lane
  always @(*) begin
    if (rst_n) begin
      assert (ig_valid == fv_valid);
      if (ig_valid) begin
        assert (ig_sb[0] == fv_tok);
      end
      if (ig_valid && ig_sb[0]) begin
        assert (ig_sb[7:2] == fv_lane);
      end
    end
  end
`endif

endmodule

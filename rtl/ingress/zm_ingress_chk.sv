// Ingress checker

module zm_ingress_chk #(
    parameter int P = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        adc_valid,
    input logic        cm_tok,
    input logic [ 5:0] cm_tok_lane,
    input logic        ig_valid,
    input logic [ 7:0] ig_sb,
    input logic        ig_stat_valid,
    input logic [15:0] ig_clip_x,
    input logic [15:0] ig_clip_y,
    input logic [ 8:0] ig_valid_st,
    input logic [ 8:0] ig_first_st,
    input logic        ig_gsop_busy_x,
    input logic        ig_gsop_busy_y,
    input logic        ig_agc_busy_x,
    input logic        ig_agc_busy_y
);

  localparam int LAT = 7;

  // count clocks since reset release
  logic [LAT:0] live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= {live_q[LAT-1:0], 1'b1};
  end

  // fixed latency of the beat stream
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[LAT-1] |-> ig_valid == $past(
      adc_valid, LAT
  ));

  // sideband formed after the input register and carried unchanged
  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[LAT-1] && ig_valid |-> ig_sb == $past(
      {cm_tok_lane, 1'b0, cm_tok}, LAT - 1
  ));

  a_sideband_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) !ig_valid |-> ig_sb == '0);

  // new coefficients are ready before the period that uses them
  a_gsop_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_valid_st[2] && ig_first_st[2] |-> !ig_gsop_busy_x && !ig_gsop_busy_y);

  a_agc_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_valid_st[4] && ig_first_st[4] |-> !ig_agc_busy_x && !ig_agc_busy_y);

  // statistics strobe is a single pulse per block
  a_stat_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ig_stat_valid |=> !ig_stat_valid);

  // statistics change only with the strobe
  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ig_stat_valid |-> ig_clip_x == $past(
      ig_clip_x
  ) && ig_clip_y == $past(
      ig_clip_y
  ));

endmodule

bind zm_ingress zm_ingress_chk #(
    .P(P)
) u_ingress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_valid     (adc_valid),
    .cm_tok        (cm_tok),
    .cm_tok_lane   (cm_tok_lane),
    .ig_valid      (ig_valid),
    .ig_sb         (ig_sb),
    .ig_stat_valid (ig_stat_valid),
    .ig_clip_x     (ig_clip_x),
    .ig_clip_y     (ig_clip_y),
    .ig_valid_st   (ig_valid_st),
    .ig_first_st   (ig_first_st),
    .ig_gsop_busy_x(ig_gsop_busy_x),
    .ig_gsop_busy_y(ig_gsop_busy_y),
    .ig_agc_busy_x (ig_agc_busy_x),
    .ig_agc_busy_y (ig_agc_busy_y)
);

// Training differentials of one lane

module zm_foe_trn_lane (
    clk,
    tl_qi_t1,
    tl_qq_t1,
    tl_near_qi,
    tl_near_qq,
    tl_far_qi,
    tl_far_qq,
    tl_d1_re_t3,
    tl_d1_im_t3,
    tl_dl_re_t3,
    tl_dl_im_t3,
    tl_mag_t4
);

  `include "zm_foe_defs.vh"

  localparam MAG_W = ZM_FOE_D_W - 1;

  input wire clk;
  input wire [ZM_FOE_Q_W-1:0] tl_qi_t1;
  input wire [ZM_FOE_Q_W-1:0] tl_qq_t1;
  input wire [ZM_FOE_Q_W-1:0] tl_near_qi;
  input wire [ZM_FOE_Q_W-1:0] tl_near_qq;
  input wire [ZM_FOE_Q_W-1:0] tl_far_qi;
  input wire [ZM_FOE_Q_W-1:0] tl_far_qq;
  output reg [ZM_FOE_D_W-1:0] tl_d1_re_t3;
  output reg [ZM_FOE_D_W-1:0] tl_d1_im_t3;
  output reg [ZM_FOE_D_W-1:0] tl_dl_re_t3;
  output reg [ZM_FOE_D_W-1:0] tl_dl_im_t3;
  output reg [ZM_FOE_D_W-1:0] tl_mag_t4;

  // products, lag 1 first
  reg [ZM_FOE_PROD_W-1:0] tl_prod_t2[0:1][0:3];
  wire [ZM_FOE_PROD_W:0] tl_sum_re_t2[0:1];
  wire [ZM_FOE_PROD_W:0] tl_sum_im_t2[0:1];
  wire [ZM_FOE_D_W-1:0] tl_d1_re_t2;
  wire [ZM_FOE_D_W-1:0] tl_d1_im_t2;
  reg [MAG_W-1:0] tl_abs_re_t3;
  reg [MAG_W-1:0] tl_abs_im_t3;

  // form the products at both lags
  always @(posedge clk) begin
    tl_prod_t2[0][0] <= $signed(tl_qi_t1) * $signed(tl_near_qi);
    tl_prod_t2[0][1] <= $signed(tl_qq_t1) * $signed(tl_near_qq);
    tl_prod_t2[0][2] <= $signed(tl_qq_t1) * $signed(tl_near_qi);
    tl_prod_t2[0][3] <= $signed(tl_qi_t1) * $signed(tl_near_qq);
    tl_prod_t2[1][0] <= $signed(tl_qi_t1) * $signed(tl_far_qi);
    tl_prod_t2[1][1] <= $signed(tl_qq_t1) * $signed(tl_far_qq);
    tl_prod_t2[1][2] <= $signed(tl_qq_t1) * $signed(tl_far_qi);
    tl_prod_t2[1][3] <= $signed(tl_qi_t1) * $signed(tl_far_qq);
  end

  // add and scale the differentials
  genvar lag;
  generate
    for (lag = 0; lag < 2; lag = lag + 1) begin : g_lag
      assign tl_sum_re_t2[lag] = $signed(tl_prod_t2[lag][0]) + $signed(tl_prod_t2[lag][1]);
      assign tl_sum_im_t2[lag] = $signed(tl_prod_t2[lag][2]) - $signed(tl_prod_t2[lag][3]);
    end
  endgenerate

  assign tl_d1_re_t2 = tl_sum_re_t2[0][ZM_FOE_PROD_W:ZM_FOE_D_SHIFT];
  assign tl_d1_im_t2 = tl_sum_im_t2[0][ZM_FOE_PROD_W:ZM_FOE_D_SHIFT];

  always @(posedge clk) begin
    tl_d1_re_t3 <= tl_d1_re_t2;
    tl_d1_im_t3 <= tl_d1_im_t2;
    tl_dl_re_t3 <= tl_sum_re_t2[1][ZM_FOE_PROD_W:ZM_FOE_D_SHIFT];
    tl_dl_im_t3 <= tl_sum_im_t2[1][ZM_FOE_PROD_W:ZM_FOE_D_SHIFT];
  end

  // take the size of the lag-1 differential
  always @(posedge clk) begin
    tl_abs_re_t3 <= magnitude(tl_d1_re_t2);
    tl_abs_im_t3 <= magnitude(tl_d1_im_t2);
  end

  // approximate its magnitude as the larger part plus half the smaller
  always @(posedge clk) begin
    tl_mag_t4 <= {1'b0, approx_mag(tl_abs_re_t3, tl_abs_im_t3)};
  end

  // size of a lag-1 differential, -508 to 512
  function [MAG_W-1:0] magnitude;
    input [ZM_FOE_D_W-1:0] value;
    begin
      magnitude = value[ZM_FOE_D_W-1] ? -value[MAG_W-1:0] : value[MAG_W-1:0];
    end
  endfunction

  function [MAG_W-1:0] approx_mag;
    input [MAG_W-1:0] part_a;
    input [MAG_W-1:0] part_b;
    begin
      approx_mag = (part_a >= part_b) ? part_a + (part_b >> 1) : part_b + (part_a >> 1);
    end
  endfunction

endmodule

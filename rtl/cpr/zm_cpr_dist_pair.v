// Rotation by a test phase and its mirror

module zm_cpr_dist_pair #(
    parameter TEST_PHASE = 8
) (
    input  wire               clk,
    input  wire signed [11:0] ds_i,
    input  wire signed [11:0] ds_q,
    output reg         [11:0] ds_rot_i,
    output reg         [11:0] ds_rot_q,
    output reg         [11:0] ds_mirror_i,
    output reg         [11:0] ds_mirror_q
);

  `include "zm_sincos_table.vh"

  localparam SW = 12;
  localparam SC_W = 12;
  localparam SHIFT = 11;
  localparam PROD_W = SW + SC_W;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (SHIFT - 1);
  localparam signed [SUM_W-1:0] OUT_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [SUM_W-1:0] OUT_MIN = -(1 <<< (SW - 1));

  // The table gives cos(t) = sin(256 - t) and sin(t) = cos(256 - t) exactly
  // for 0 < t < 256, so the mirror phase 256 - t uses the same products.
  localparam [8:0] MIRROR_PHASE = 9'd256 - TEST_PHASE[8:0];
  localparam signed [SC_W-1:0] COS = {1'b0, zm_sincos_quarter(MIRROR_PHASE)};
  localparam signed [SC_W-1:0] SIN = {1'b0, zm_sincos_quarter(TEST_PHASE[8:0])};

  reg signed [PROD_W-1:0] ds_i_cos_s1;
  reg signed [PROD_W-1:0] ds_q_sin_s1;
  reg signed [PROD_W-1:0] ds_i_sin_s1;
  reg signed [PROD_W-1:0] ds_q_cos_s1;
  reg signed [ SUM_W-1:0] ds_rot_i_s2;
  reg signed [ SUM_W-1:0] ds_rot_q_s2;
  reg signed [ SUM_W-1:0] ds_mirror_i_s2;
  reg signed [ SUM_W-1:0] ds_mirror_q_s2;

  // form the four shared products
  always @(posedge clk) begin
    ds_i_cos_s1 <= ds_i * COS;
    ds_q_sin_s1 <= ds_q * SIN;
    ds_i_sin_s1 <= ds_i * SIN;
    ds_q_cos_s1 <= ds_q * COS;
  end

  // add each rotation with the rounding constant
  always @(posedge clk) begin
    ds_rot_i_s2 <= ds_i_cos_s1 + ds_q_sin_s1 + ROUND;
    ds_rot_q_s2 <= ds_q_cos_s1 - ds_i_sin_s1 + ROUND;
    ds_mirror_i_s2 <= ds_i_sin_s1 + ds_q_cos_s1 + ROUND;
    ds_mirror_q_s2 <= ds_q_sin_s1 - ds_i_cos_s1 + ROUND;
  end

  // scale and saturate
  always @(posedge clk) begin
    ds_rot_i <= scale(ds_rot_i_s2);
    ds_rot_q <= scale(ds_rot_q_s2);
    ds_mirror_i <= scale(ds_mirror_i_s2);
    ds_mirror_q <= scale(ds_mirror_q_s2);
  end

  function automatic [SW-1:0] scale;
    input signed [SUM_W-1:0] sum;
    reg signed [SUM_W-1:0] shifted;
    begin
      shifted = sum >>> SHIFT;
      if (shifted > OUT_MAX) begin
        scale = OUT_MAX[SW-1:0];
      end else if (shifted < OUT_MIN) begin
        scale = OUT_MIN[SW-1:0];
      end else begin
        scale = shifted[SW-1:0];
      end
    end
  endfunction

endmodule

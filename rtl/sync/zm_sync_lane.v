// Correlator candidate lane

module zm_sync_lane (
    clk,
    ln_enable,
    ln_dx_re,
    ln_dx_im,
    ln_dy_re,
    ln_dy_im,
    ln_ax,
    ln_ay,
    ln_ux,
    ln_uy,
    ln_thresh,
    ln_pass,
    ln_mag,
    ln_c_re,
    ln_c_im
);

  `include "zm_regs.vh"
  `include "zm_sync_defs.vh"

  localparam LEAVES = 64;
  localparam D_BUS = ZM_SYNC_TERMS * ZM_SYNC_D_W;
  localparam A_W = ZM_SYNC_C_W - 1;
  localparam LIMIT_W = ZM_SYNC_TH_W + A_W;

  input wire clk;
  input wire ln_enable;
  input wire [D_BUS-1:0] ln_dx_re;
  input wire [D_BUS-1:0] ln_dx_im;
  input wire [D_BUS-1:0] ln_dy_re;
  input wire [D_BUS-1:0] ln_dy_im;
  input wire [A_W-1:0] ln_ax;
  input wire [A_W-1:0] ln_ay;
  input wire [ZM_SYNC_TERMS*2-1:0] ln_ux;
  input wire [ZM_SYNC_TERMS*2-1:0] ln_uy;
  input wire [ZM_SYNC_TH_W-1:0] ln_thresh;
  output reg [ZM_SYNC_PAIRS-1:0] ln_pass;
  output reg [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] ln_mag;
  output reg [ZM_SYNC_PAIRS*ZM_SYNC_C_W-1:0] ln_c_re;
  output reg [ZM_SYNC_PAIRS*ZM_SYNC_C_W-1:0] ln_c_im;

  reg [LEAVES*ZM_SYNC_D_W-1:0] ln_rot_re_s0[0:ZM_SYNC_PAIRS-1];
  reg [LEAVES*ZM_SYNC_D_W-1:0] ln_rot_im_s0[0:ZM_SYNC_PAIRS-1];
  reg [LEAVES*ZM_SYNC_D_W-1:0] ln_rot_re_s1[0:ZM_SYNC_PAIRS-1];
  reg [LEAVES*ZM_SYNC_D_W-1:0] ln_rot_im_s1[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_TH_W-1:0] ln_thresh_s1;
  reg [ZM_SYNC_TH_W-1:0] ln_thresh_s2;
  reg [ZM_SYNC_TH_W-1:0] ln_thresh_s3;
  reg [ZM_SYNC_TH_W-1:0] ln_thresh_s4;
  reg [ZM_SYNC_TH_W-1:0] ln_thresh_s5;

  wire [ZM_SYNC_C_W-1:0] ln_c_re_s4[0:ZM_SYNC_PAIRS-1];
  wire [ZM_SYNC_C_W-1:0] ln_c_im_s4[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] ln_abs_re_s4[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] ln_abs_im_s4[0:ZM_SYNC_PAIRS-1];

  reg [ZM_SYNC_MAG_W-1:0] ln_abs_re_s5[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_MAG_W-1:0] ln_abs_im_s5[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] ln_c_re_s5[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] ln_c_im_s5[0:ZM_SYNC_PAIRS-1];

  reg [ZM_SYNC_MAG_W-1:0] ln_mag_s6[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] ln_c_re_s6[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] ln_c_im_s6[0:ZM_SYNC_PAIRS-1];
  reg [LIMIT_W-1:0] ln_limit_x_s6;
  reg [LIMIT_W-1:0] ln_limit_y_s6;
  reg ln_loud_x_s6;
  reg ln_loud_y_s6;

  reg [ZM_SYNC_D_W-1:0] ln_term_re;
  reg [ZM_SYNC_D_W-1:0] ln_term_im;
  reg [1:0] ln_step;
  integer pair;
  integer term;

  // rotate each differential by its reference step
  always @(*) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      ln_rot_re_s0[pair] = {LEAVES * ZM_SYNC_D_W{1'b0}};
      ln_rot_im_s0[pair] = {LEAVES * ZM_SYNC_D_W{1'b0}};
      for (term = 0; term < ZM_SYNC_TERMS; term = term + 1) begin
        if (pair == ZM_SYNC_XX || pair == ZM_SYNC_XY) begin
          ln_term_re = ln_dx_re[term*ZM_SYNC_D_W+:ZM_SYNC_D_W];
          ln_term_im = ln_dx_im[term*ZM_SYNC_D_W+:ZM_SYNC_D_W];
        end else begin
          ln_term_re = ln_dy_re[term*ZM_SYNC_D_W+:ZM_SYNC_D_W];
          ln_term_im = ln_dy_im[term*ZM_SYNC_D_W+:ZM_SYNC_D_W];
        end
        if (pair == ZM_SYNC_XX || pair == ZM_SYNC_YX) begin
          ln_step = ln_ux[term*2+:2];
        end else begin
          ln_step = ln_uy[term*2+:2];
        end
        case (ln_step)
          2'd0: begin
            ln_rot_re_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ln_term_re;
            ln_rot_im_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ln_term_im;
          end
          2'd1: begin
            ln_rot_re_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ln_term_im;
            ln_rot_im_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ln_term_re;
          end
          2'd2: begin
            ln_rot_re_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ln_term_re;
            ln_rot_im_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ln_term_im;
          end
          default: begin
            ln_rot_re_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ln_term_im;
            ln_rot_im_s0[pair][term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ln_term_re;
          end
        endcase
      end
    end
  end

  // register the rotated terms
  always @(posedge clk) begin
    if (ln_enable) begin
      for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
        ln_rot_re_s1[pair] <= ln_rot_re_s0[pair];
        ln_rot_im_s1[pair] <= ln_rot_im_s0[pair];
      end
      ln_thresh_s1 <= ln_thresh;
      ln_thresh_s2 <= ln_thresh_s1;
      ln_thresh_s3 <= ln_thresh_s2;
      ln_thresh_s4 <= ln_thresh_s3;
      ln_thresh_s5 <= ln_thresh_s4;
    end
  end

  // sum the window of each pair
  genvar gp;
  generate
    for (gp = 0; gp < ZM_SYNC_PAIRS; gp = gp + 1) begin : g_pair
      zm_sync_sum #(
          .IN_W (ZM_SYNC_D_W),
          .OUT_W(ZM_SYNC_C_W)
      ) u_sum_re (
          .clk(clk),
          .sum_enable(ln_enable),
          .sum_in(ln_rot_re_s1[gp]),
          .sum_out(ln_c_re_s4[gp])
      );
      zm_sync_sum #(
          .IN_W (ZM_SYNC_D_W),
          .OUT_W(ZM_SYNC_C_W)
      ) u_sum_im (
          .clk(clk),
          .sum_enable(ln_enable),
          .sum_in(ln_rot_im_s1[gp]),
          .sum_out(ln_c_im_s4[gp])
      );
    end
  endgenerate

  // fold the sign of each part
  always @(*) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      ln_abs_re_s4[pair] = ln_c_re_s4[pair][ZM_SYNC_C_W-1] ? -ln_c_re_s4[pair] : ln_c_re_s4[pair];
      ln_abs_im_s4[pair] = ln_c_im_s4[pair][ZM_SYNC_C_W-1] ? -ln_c_im_s4[pair] : ln_c_im_s4[pair];
    end
  end

  // register the sums without their signs
  always @(posedge clk) begin
    if (ln_enable) begin
      for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
        ln_abs_re_s5[pair] <= ln_abs_re_s4[pair][ZM_SYNC_MAG_W-1:0];
        ln_abs_im_s5[pair] <= ln_abs_im_s4[pair][ZM_SYNC_MAG_W-1:0];
        ln_c_re_s5[pair]   <= ln_c_re_s4[pair];
        ln_c_im_s5[pair]   <= ln_c_im_s4[pair];
      end
    end
  end

  // approximate the magnitude of each sum and scale the energy by the
  // threshold, whose energy input arrives from the running sums one stage
  // after the correlation sums
  always @(posedge clk) begin
    if (ln_enable) begin
      for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
        if (ln_abs_re_s5[pair] >= ln_abs_im_s5[pair]) begin
          ln_mag_s6[pair] <= ln_abs_re_s5[pair] + (ln_abs_im_s5[pair] >> 1);
        end else begin
          ln_mag_s6[pair] <= ln_abs_im_s5[pair] + (ln_abs_re_s5[pair] >> 1);
        end
        ln_c_re_s6[pair] <= ln_c_re_s5[pair];
        ln_c_im_s6[pair] <= ln_c_im_s5[pair];
      end
      ln_limit_x_s6 <= ln_thresh_s5 * ln_ax;
      ln_limit_y_s6 <= ln_thresh_s5 * ln_ay;
      ln_loud_x_s6  <= ln_ax >= ZM_SYNC_A_MIN;
      ln_loud_y_s6  <= ln_ay >= ZM_SYNC_A_MIN;
    end
  end

  // compare against the scaled energy
  always @(posedge clk) begin
    if (ln_enable) begin
      for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
        if (pair == ZM_SYNC_XX || pair == ZM_SYNC_XY) begin
          ln_pass[pair] <= ln_loud_x_s6 && ({ln_mag_s6[pair], {ZM_SYNC_TH_W{1'b0}}} > ln_limit_x_s6);
        end else begin
          ln_pass[pair] <= ln_loud_y_s6 && ({ln_mag_s6[pair], {ZM_SYNC_TH_W{1'b0}}} > ln_limit_y_s6);
        end
        ln_mag[pair*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W] <= ln_mag_s6[pair];
        ln_c_re[pair*ZM_SYNC_C_W+:ZM_SYNC_C_W] <= ln_c_re_s6[pair];
        ln_c_im[pair*ZM_SYNC_C_W+:ZM_SYNC_C_W] <= ln_c_im_s6[pair];
      end
    end
  end

endmodule

// Coarse correlator lane

module zm_sync_lane (
    clk,
    ln_cx,
    ln_cy,
    ln_ax,
    ln_ay,
    ln_ux,
    ln_uy,
    ln_limit,
    ln_pass,
    ln_mag
);

  `include "zm_regs.vh"
  `include "zm_sync_defs.vh"

  localparam LEAVES = 64;
  localparam CODE_BUS = ZM_SYNC_TERMS * ZM_SYNC_CODE_W;
  localparam A_W = ZM_SYNC_C_W - 1;

  input wire clk;
  input wire [CODE_BUS-1:0] ln_cx;
  input wire [CODE_BUS-1:0] ln_cy;
  input wire [A_W-1:0] ln_ax;
  input wire [A_W-1:0] ln_ay;
  input wire [ZM_SYNC_TERMS*2-1:0] ln_ux;
  input wire [ZM_SYNC_TERMS*2-1:0] ln_uy;
  input wire [ZM_SYNC_LIMIT_W-1:0] ln_limit;
  output reg [ZM_SYNC_PAIRS-1:0] ln_pass;
  output reg [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] ln_mag;

  reg [LEAVES*ZM_SYNC_LEAF_W-1:0] ln_leaf_re_s0[0:ZM_SYNC_PAIRS-1];
  reg [LEAVES*ZM_SYNC_LEAF_W-1:0] ln_leaf_im_s0[0:ZM_SYNC_PAIRS-1];

  wire [ZM_SYNC_QSUM_W-1:0] ln_q_re_s3[0:ZM_SYNC_PAIRS-1];
  wire [ZM_SYNC_QSUM_W-1:0] ln_q_im_s3[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_QSUM_W-1:0] ln_abs_re_s3[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_QSUM_W-1:0] ln_abs_im_s3[0:ZM_SYNC_PAIRS-1];

  reg [ZM_SYNC_MAG_W-1:0] ln_abs_re_s4[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_MAG_W-1:0] ln_abs_im_s4[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_MAG_W-1:0] ln_mag_s5[0:ZM_SYNC_PAIRS-1];

  reg [ZM_SYNC_CODE_W-1:0] ln_code;
  reg [1:0] ln_step;
  reg ln_axis;
  reg ln_real;
  reg ln_sr;
  reg ln_si;
  reg ln_loud_x;
  reg ln_loud_y;
  integer pair;
  integer term;

  // give the value of one code part: 0, +-2 or +-3
  function [ZM_SYNC_LEAF_W-1:0] leaf;
    input axis;
    input major;
    input negative;
    begin
      if (axis && !major) begin
        leaf = 3'd0;
      end else if (axis) begin
        leaf = negative ? 3'b101 : 3'b011;
      end else begin
        leaf = negative ? 3'b110 : 3'b010;
      end
    end
  endfunction

  // Rotate each code by its reference step. An odd step swaps the parts,
  // so the axis code moves to the other part.
  always @(*) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      ln_leaf_re_s0[pair] = {LEAVES * ZM_SYNC_LEAF_W{1'b0}};
      ln_leaf_im_s0[pair] = {LEAVES * ZM_SYNC_LEAF_W{1'b0}};
      for (term = 0; term < ZM_SYNC_TERMS; term = term + 1) begin
        if (pair == ZM_SYNC_XX || pair == ZM_SYNC_XY) begin
          ln_code = ln_cx[term*ZM_SYNC_CODE_W+:ZM_SYNC_CODE_W];
        end else begin
          ln_code = ln_cy[term*ZM_SYNC_CODE_W+:ZM_SYNC_CODE_W];
        end
        if (pair == ZM_SYNC_XX || pair == ZM_SYNC_YX) begin
          ln_step = ln_ux[term*2+:2];
        end else begin
          ln_step = ln_uy[term*2+:2];
        end
        ln_axis = ln_code[ZM_SYNC_CODE_AXIS];
        case (ln_step)
          2'd0: begin
            ln_real = ln_code[ZM_SYNC_CODE_REAL];
            ln_sr   = ln_code[ZM_SYNC_CODE_SR];
            ln_si   = ln_code[ZM_SYNC_CODE_SI];
          end
          2'd1: begin
            ln_real = !ln_code[ZM_SYNC_CODE_REAL];
            ln_sr   = ln_code[ZM_SYNC_CODE_SI];
            ln_si   = !ln_code[ZM_SYNC_CODE_SR];
          end
          2'd2: begin
            ln_real = ln_code[ZM_SYNC_CODE_REAL];
            ln_sr   = !ln_code[ZM_SYNC_CODE_SR];
            ln_si   = !ln_code[ZM_SYNC_CODE_SI];
          end
          default: begin
            ln_real = !ln_code[ZM_SYNC_CODE_REAL];
            ln_sr   = !ln_code[ZM_SYNC_CODE_SI];
            ln_si   = ln_code[ZM_SYNC_CODE_SR];
          end
        endcase
        ln_leaf_re_s0[pair][term*ZM_SYNC_LEAF_W+:ZM_SYNC_LEAF_W] = leaf(ln_axis, ln_real, ln_sr);
        ln_leaf_im_s0[pair][term*ZM_SYNC_LEAF_W+:ZM_SYNC_LEAF_W] = leaf(ln_axis, !ln_real, ln_si);
      end
    end
  end

  // Sum the window of each pair. The lane runs in every clock, because its
  // inputs hold while the correlator is held and no valid beat is in flight.
  genvar gp;
  generate
    for (gp = 0; gp < ZM_SYNC_PAIRS; gp = gp + 1) begin : g_pair
      zm_sync_sum #(
          .IN_W (ZM_SYNC_LEAF_W),
          .OUT_W(ZM_SYNC_QSUM_W)
      ) u_sum_re (
          .clk(clk),
          .sum_enable(1'b1),
          .sum_in(ln_leaf_re_s0[gp]),
          .sum_out(ln_q_re_s3[gp])
      );
      zm_sync_sum #(
          .IN_W (ZM_SYNC_LEAF_W),
          .OUT_W(ZM_SYNC_QSUM_W)
      ) u_sum_im (
          .clk(clk),
          .sum_enable(1'b1),
          .sum_in(ln_leaf_im_s0[gp]),
          .sum_out(ln_q_im_s3[gp])
      );
    end
  endgenerate

  // fold the sign of each part
  always @(*) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      ln_abs_re_s3[pair] = ln_q_re_s3[pair][ZM_SYNC_QSUM_W-1] ? -ln_q_re_s3[pair] : ln_q_re_s3[pair];
      ln_abs_im_s3[pair] = ln_q_im_s3[pair][ZM_SYNC_QSUM_W-1] ? -ln_q_im_s3[pair] : ln_q_im_s3[pair];
    end
  end

  always @(posedge clk) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      ln_abs_re_s4[pair] <= ln_abs_re_s3[pair];
      ln_abs_im_s4[pair] <= ln_abs_im_s3[pair];
    end
  end

  // approximate the magnitude of each sum
  always @(posedge clk) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      if (ln_abs_re_s4[pair] >= ln_abs_im_s4[pair]) begin
        ln_mag_s5[pair] <= ln_abs_re_s4[pair] + (ln_abs_im_s4[pair] >> 1);
      end else begin
        ln_mag_s5[pair] <= ln_abs_im_s4[pair] + (ln_abs_re_s4[pair] >> 1);
      end
    end
  end

  // The window energies arrive from the running sums with the magnitudes,
  // so the energy floor is tested in the same stage as the limit.
  always @(*) begin
    ln_loud_x = ln_ax >= ZM_SYNC_A_MIN;
    ln_loud_y = ln_ay >= ZM_SYNC_A_MIN;
  end

  always @(posedge clk) begin
    for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
      if (pair == ZM_SYNC_XX || pair == ZM_SYNC_XY) begin
        ln_pass[pair] <= ln_loud_x && ({ln_mag_s5[pair], {ZM_SYNC_TH_W{1'b0}}} > ln_limit);
      end else begin
        ln_pass[pair] <= ln_loud_y && ({ln_mag_s5[pair], {ZM_SYNC_TH_W{1'b0}}} > ln_limit);
      end
      ln_mag[pair*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W] <= ln_mag_s5[pair];
    end
  end

endmodule

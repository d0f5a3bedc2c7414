// Full precision sum of one chosen candidate

module zm_sync_exact #(
    parameter P = 64
) (
    clk,
    ex_enable,
    ex_span_re,
    ex_span_im,
    ex_lane,
    ex_step,
    ex_c_re,
    ex_c_im
);

  `include "zm_sync_defs.vh"

  localparam LEAVES = 64;
  localparam LANE_IDX_W = 6;
  localparam SPAN = ZM_SYNC_TERMS - 1 + P;
  localparam TERM_BUS = ZM_SYNC_TERMS * ZM_SYNC_D_W;

  input wire clk;
  input wire ex_enable;
  input wire [SPAN*ZM_SYNC_D_W-1:0] ex_span_re;
  input wire [SPAN*ZM_SYNC_D_W-1:0] ex_span_im;
  input wire [LANE_IDX_W-1:0] ex_lane;
  input wire [ZM_SYNC_TERMS*2-1:0] ex_step;
  output wire [ZM_SYNC_C_W-1:0] ex_c_re;
  output wire [ZM_SYNC_C_W-1:0] ex_c_im;

  wire [TERM_BUS-1:0] ex_term_re;
  wire [TERM_BUS-1:0] ex_term_im;
  reg [LEAVES*ZM_SYNC_D_W-1:0] ex_rot_re_s0;
  reg [LEAVES*ZM_SYNC_D_W-1:0] ex_rot_im_s0;
  reg [LEAVES*ZM_SYNC_D_W-1:0] ex_rot_re_s1;
  reg [LEAVES*ZM_SYNC_D_W-1:0] ex_rot_im_s1;
  reg [ZM_SYNC_D_W-1:0] ex_re;
  reg [ZM_SYNC_D_W-1:0] ex_im;
  integer term;

  // take the 63 differentials of the chosen lane
  assign ex_term_re = ex_span_re[ex_lane*ZM_SYNC_D_W+:TERM_BUS];
  assign ex_term_im = ex_span_im[ex_lane*ZM_SYNC_D_W+:TERM_BUS];

  // rotate each differential by its reference step
  always @(*) begin
    ex_rot_re_s0 = {LEAVES * ZM_SYNC_D_W{1'b0}};
    ex_rot_im_s0 = {LEAVES * ZM_SYNC_D_W{1'b0}};
    for (term = 0; term < ZM_SYNC_TERMS; term = term + 1) begin
      ex_re = ex_term_re[term*ZM_SYNC_D_W+:ZM_SYNC_D_W];
      ex_im = ex_term_im[term*ZM_SYNC_D_W+:ZM_SYNC_D_W];
      case (ex_step[term*2+:2])
        2'd0: begin
          ex_rot_re_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ex_re;
          ex_rot_im_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ex_im;
        end
        2'd1: begin
          ex_rot_re_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ex_im;
          ex_rot_im_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ex_re;
        end
        2'd2: begin
          ex_rot_re_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ex_re;
          ex_rot_im_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ex_im;
        end
        default: begin
          ex_rot_re_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = -ex_im;
          ex_rot_im_s0[term*ZM_SYNC_D_W+:ZM_SYNC_D_W] = ex_re;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ex_enable) begin
      ex_rot_re_s1 <= ex_rot_re_s0;
      ex_rot_im_s1 <= ex_rot_im_s0;
    end
  end

  // sum the rotated window
  zm_sync_sum #(
      .IN_W (ZM_SYNC_D_W),
      .OUT_W(ZM_SYNC_C_W)
  ) u_sum_re (
      .clk(clk),
      .sum_enable(ex_enable),
      .sum_in(ex_rot_re_s1),
      .sum_out(ex_c_re)
  );

  zm_sync_sum #(
      .IN_W (ZM_SYNC_D_W),
      .OUT_W(ZM_SYNC_C_W)
  ) u_sum_im (
      .clk(clk),
      .sum_enable(ex_enable),
      .sum_in(ex_rot_im_s1),
      .sum_out(ex_c_im)
  );

endmodule

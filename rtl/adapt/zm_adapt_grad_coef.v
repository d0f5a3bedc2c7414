// Block sum of one FIR coefficient

module zm_adapt_grad_coef #(
    parameter NADAPT = 8
) (
    input wire clk,

    input wire                 gc_take,
    input wire                 gc_first,
    input wire [          4:0] gc_shift,
    input wire [NADAPT*12-1:0] gc_err_re,
    input wire [NADAPT*12-1:0] gc_err_im,
    input wire [NADAPT*12-1:0] gc_reg_re,
    input wire [NADAPT*12-1:0] gc_reg_im,

    output reg [(25+((NADAPT>1)?$clog2(NADAPT) : 0)+4)-1:0] gc_delta_re,
    output reg [(25+((NADAPT>1)?$clog2(NADAPT) : 0)+4)-1:0] gc_delta_im
);

  localparam SW = 12;
  localparam PROD_W = 2 * SW;
  localparam COMB_W = PROD_W + 1;
  localparam LANE_BITS = (NADAPT > 1) ? $clog2(NADAPT) : 0;
  localparam LANE_W = COMB_W + LANE_BITS;
  localparam BLK_W = LANE_W + 4;
  localparam TREE_LAT = (((NADAPT > 1) ? $clog2(NADAPT) : 1) + 1) / 2;
  localparam TREE_PAD = 2 - TREE_LAT;

  reg signed [BLK_W-1:0] gc_acc_re_q;
  reg signed [BLK_W-1:0] gc_acc_im_q;

  wire [NADAPT*LANE_W-1:0] gc_comb_re_s2;
  wire [NADAPT*LANE_W-1:0] gc_comb_im_s2;
  wire signed [LANE_W-1:0] gc_tree_re;
  wire signed [LANE_W-1:0] gc_tree_im;
  wire signed [LANE_W-1:0] gc_lane_re;
  wire signed [LANE_W-1:0] gc_lane_im;
  wire signed [BLK_W-1:0] gc_sum_re;
  wire signed [BLK_W-1:0] gc_sum_im;

  // e conj(r) per lane
  genvar lane;
  generate
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
      wire signed [SW-1:0] gc_e_re = gc_err_re[lane*SW+:SW];
      wire signed [SW-1:0] gc_e_im = gc_err_im[lane*SW+:SW];
      wire signed [SW-1:0] gc_r_re = gc_reg_re[lane*SW+:SW];
      wire signed [SW-1:0] gc_r_im = gc_reg_im[lane*SW+:SW];
      reg signed [PROD_W-1:0] gc_rr_s1;
      reg signed [PROD_W-1:0] gc_ii_s1;
      reg signed [PROD_W-1:0] gc_ir_s1;
      reg signed [PROD_W-1:0] gc_ri_s1;
      reg signed [COMB_W-1:0] gc_re_s2;
      reg signed [COMB_W-1:0] gc_im_s2;

      always @(posedge clk) begin
        gc_rr_s1 <= gc_e_re * gc_r_re;
        gc_ii_s1 <= gc_e_im * gc_r_im;
        gc_ir_s1 <= gc_e_im * gc_r_re;
        gc_ri_s1 <= gc_e_re * gc_r_im;
      end

      always @(posedge clk) begin
        gc_re_s2 <= {gc_rr_s1[PROD_W-1], gc_rr_s1} + {gc_ii_s1[PROD_W-1], gc_ii_s1};
        gc_im_s2 <= {gc_ir_s1[PROD_W-1], gc_ir_s1} - {gc_ri_s1[PROD_W-1], gc_ri_s1};
      end

      assign gc_comb_re_s2[lane*LANE_W+:LANE_W] = {{LANE_BITS{gc_re_s2[COMB_W-1]}}, gc_re_s2};
      assign gc_comb_im_s2[lane*LANE_W+:LANE_W] = {{LANE_BITS{gc_im_s2[COMB_W-1]}}, gc_im_s2};
    end
  endgenerate

  // sum over the lanes
  zm_sum_tree #(
      .N    (NADAPT),
      .IN_W (LANE_W),
      .OUT_W(LANE_W)
  ) u_tree_re (
      .clk     (clk),
      .tree_in (gc_comb_re_s2),
      .tree_sum(gc_tree_re)
  );
  zm_sum_tree #(
      .N    (NADAPT),
      .IN_W (LANE_W),
      .OUT_W(LANE_W)
  ) u_tree_im (
      .clk     (clk),
      .tree_in (gc_comb_im_s2),
      .tree_sum(gc_tree_im)
  );
  zm_delay #(
      .WIDTH(2 * LANE_W),
      .DEPTH(TREE_PAD)
  ) u_pad (
      .clk   (clk),
      .dl_in ({gc_tree_im, gc_tree_re}),
      .dl_out({gc_lane_im, gc_lane_re})
  );

  // add the beat and round the step on every taken beat
  assign gc_sum_re = (gc_first ? {BLK_W{1'b0}} : gc_acc_re_q) + widen(gc_lane_re);
  assign gc_sum_im = (gc_first ? {BLK_W{1'b0}} : gc_acc_im_q) + widen(gc_lane_im);

  always @(posedge clk) begin
    if (gc_take) begin
      gc_acc_re_q <= gc_sum_re;
      gc_acc_im_q <= gc_sum_im;
      gc_delta_re <= step(gc_sum_re, gc_shift);
      gc_delta_im <= step(gc_sum_im, gc_shift);
    end
  end

  function signed [BLK_W-1:0] widen;
    input signed [LANE_W-1:0] value;
    begin
      widen = {{(BLK_W - LANE_W) {value[LANE_W-1]}}, value};
    end
  endfunction

  function signed [BLK_W-1:0] step;
    input signed [BLK_W-1:0] value;
    input [4:0] shift;
    reg signed [BLK_W-1:0] half;
    begin
      half = (shift == 5'd0) ? {BLK_W{1'b0}} : ((value >>> (shift - 5'd1)) & {{(BLK_W - 1) {1'b0}}, 1'b1});
      step = (value >>> shift) + half;
    end
  endfunction

endmodule

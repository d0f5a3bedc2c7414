// Rotation stage gradient

module zm_adapt_rot #(
    parameter NADAPT = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                 rt_valid,
    input wire [NADAPT*12-1:0] rt_ex_re,
    input wire [NADAPT*12-1:0] rt_ex_im,
    input wire [NADAPT*12-1:0] rt_ey_re,
    input wire [NADAPT*12-1:0] rt_ey_im,
    input wire [NADAPT*12-1:0] rt_ux_re,
    input wire [NADAPT*12-1:0] rt_ux_im,
    input wire [NADAPT*12-1:0] rt_uy_re,
    input wire [NADAPT*12-1:0] rt_uy_im,

    input wire [4*16-1:0] rt_back_re,
    input wire [4*16-1:0] rt_back_im,
    input wire [4*16-1:0] rt_rot_re,
    input wire [4*16-1:0] rt_rot_im,

    output wire            rt_step_valid,
    output wire [4*34-1:0] rt_step_re,
    output wire [4*34-1:0] rt_step_im
);

  localparam SW = 12;
  localparam PROD_W = 2 * SW;
  localparam COMB_W = PROD_W + 1;
  localparam LANE_BITS = (NADAPT > 1) ? $clog2(NADAPT) : 0;
  localparam LANE_W = COMB_W + LANE_BITS;
  localparam TREE_LAT = (((NADAPT > 1) ? $clog2(NADAPT) : 1) + 1) / 2;
  localparam TREE_PAD = 2 - TREE_LAT;
  localparam LAT = 8;
  localparam MM_W = 34;

  reg [LAT-1:0] rt_valid_q;

  wire [4*16-1:0] rt_s_re;
  wire [4*16-1:0] rt_s_im;
  wire [4*MM_W-1:0] rt_qs_re;
  wire [4*MM_W-1:0] rt_qs_im;
  wire [4*16-1:0] rt_t_re;
  wire [4*16-1:0] rt_t_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_q <= {LAT{1'b0}};
    end else begin
      rt_valid_q <= {rt_valid_q[LAT-2:0], rt_valid};
    end
  end

  assign rt_step_valid = rt_valid_q[LAT-1];

  // S(i, j) = lane average of e_i conj(u_j)
  genvar entry;
  genvar lane;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      localparam integer ROW = entry / 2;
      localparam integer COL = entry % 2;
      wire [NADAPT*LANE_W-1:0] comb_re;
      wire [NADAPT*LANE_W-1:0] comb_im;
      wire signed [LANE_W-1:0] tree_re;
      wire signed [LANE_W-1:0] tree_im;
      wire signed [LANE_W-1:0] sum_re;
      wire signed [LANE_W-1:0] sum_im;

      for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
        wire signed [SW-1:0] er = (ROW == 0) ? rt_ex_re[lane*SW+:SW] : rt_ey_re[lane*SW+:SW];
        wire signed [SW-1:0] ei = (ROW == 0) ? rt_ex_im[lane*SW+:SW] : rt_ey_im[lane*SW+:SW];
        wire signed [SW-1:0] ur = (COL == 0) ? rt_ux_re[lane*SW+:SW] : rt_uy_re[lane*SW+:SW];
        wire signed [SW-1:0] ui = (COL == 0) ? rt_ux_im[lane*SW+:SW] : rt_uy_im[lane*SW+:SW];
        reg signed [PROD_W-1:0] rr_s1, ii_s1, ir_s1, ri_s1;
        reg signed [COMB_W-1:0] re_s2, im_s2;

        always @(posedge clk) begin
          rr_s1 <= er * ur;
          ii_s1 <= ei * ui;
          ir_s1 <= ei * ur;
          ri_s1 <= er * ui;
        end

        always @(posedge clk) begin
          re_s2 <= {rr_s1[PROD_W-1], rr_s1} + {ii_s1[PROD_W-1], ii_s1};
          im_s2 <= {ir_s1[PROD_W-1], ir_s1} - {ri_s1[PROD_W-1], ri_s1};
        end

        assign comb_re[lane*LANE_W+:LANE_W] = {{LANE_BITS{re_s2[COMB_W-1]}}, re_s2};
        assign comb_im[lane*LANE_W+:LANE_W] = {{LANE_BITS{im_s2[COMB_W-1]}}, im_s2};
      end

      zm_sum_tree #(
          .N    (NADAPT),
          .IN_W (LANE_W),
          .OUT_W(LANE_W)
      ) u_tree_re (
          .clk     (clk),
          .tree_in (comb_re),
          .tree_sum(tree_re)
      );
      zm_sum_tree #(
          .N    (NADAPT),
          .IN_W (LANE_W),
          .OUT_W(LANE_W)
      ) u_tree_im (
          .clk     (clk),
          .tree_in (comb_im),
          .tree_sum(tree_im)
      );
      zm_delay #(
          .WIDTH(2 * LANE_W),
          .DEPTH(TREE_PAD)
      ) u_pad (
          .clk   (clk),
          .dl_in ({tree_im, tree_re}),
          .dl_out({sum_im, sum_re})
      );

      assign rt_s_re[entry*16+:16] = sat16(
          $signed({{(MM_W - LANE_W) {sum_re[LANE_W-1]}}, sum_re}) >>> (6 + LANE_BITS)
      );
      assign rt_s_im[entry*16+:16] = sat16(
          $signed({{(MM_W - LANE_W) {sum_im[LANE_W-1]}}, sum_im}) >>> (6 + LANE_BITS)
      );
      assign rt_t_re[entry*16+:16] = sat16($signed(rt_qs_re[entry*MM_W+:MM_W]) >>> 14);
      assign rt_t_im[entry*16+:16] = sat16($signed(rt_qs_im[entry*MM_W+:MM_W]) >>> 14);
    end
  endgenerate

  // Q S, then T Rm
  zm_adapt_matmul u_qs (
      .clk    (clk),
      .mm_a_re(rt_back_re),
      .mm_a_im(rt_back_im),
      .mm_b_re(rt_s_re),
      .mm_b_im(rt_s_im),
      .mm_p_re(rt_qs_re),
      .mm_p_im(rt_qs_im)
  );

  zm_adapt_matmul u_tr (
      .clk    (clk),
      .mm_a_re(rt_t_re),
      .mm_a_im(rt_t_im),
      .mm_b_re(rt_rot_re),
      .mm_b_im(rt_rot_im),
      .mm_p_re(rt_step_re),
      .mm_p_im(rt_step_im)
  );

  function [15:0] sat16;
    input signed [MM_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16 = 16'h7FFF;
      end else if (value < -32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

endmodule

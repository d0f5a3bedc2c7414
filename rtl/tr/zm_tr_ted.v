// Band-edge timing detector

module zm_tr_ted #(
    parameter P = 64
) (
    input  wire                     clk,
    input  wire        [2*P*12-1:0] te_xi_s12,
    input  wire        [2*P*12-1:0] te_xq_s12,
    input  wire        [2*P*12-1:0] te_yi_s12,
    input  wire        [2*P*12-1:0] te_yq_s12,
    output wire signed [    40-1:0] te_err,
    output wire signed [    40-1:0] te_level
);

  `include "zm_params.vh"
  `include "zm_tr.vh"

  localparam TERMS = 2 * ZM_TR_NT;
  localparam TERM_W = 26;

  wire [TERMS*TERM_W-1:0] te_err_terms;
  wire [TERMS*TERM_W-1:0] te_level_terms;

  genvar lane;
  genvar pol;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [2*P*12-1:0] comp_i;
      wire [2*P*12-1:0] comp_q;
      assign comp_i = (pol == 0) ? te_xi_s12 : te_yi_s12;
      assign comp_q = (pol == 0) ? te_xq_s12 : te_yq_s12;

      for (lane = 0; lane < ZM_TR_NT; lane = lane + 1) begin : g_lane
        wire signed [11:0] y0_re;
        wire signed [11:0] y0_im;
        wire signed [11:0] y1_re;
        wire signed [11:0] y1_im;
        wire signed [11:0] y2_re;
        wire signed [11:0] y2_im;
        reg signed [12:0] diff_re_t1;
        reg signed [12:0] diff_im_t1;
        reg signed [11:0] y0_re_t1;
        reg signed [11:0] y0_im_t1;
        reg signed [11:0] y1_re_t1;
        reg signed [11:0] y1_im_t1;
        reg signed [24:0] err_re_t2;
        reg signed [24:0] err_im_t2;
        reg signed [23:0] pow0_re_t2;
        reg signed [23:0] pow0_im_t2;
        reg signed [23:0] pow1_re_t2;
        reg signed [23:0] pow1_im_t2;
        reg signed [TERM_W-1:0] err_t3;
        reg signed [TERM_W-1:0] level_t3;

        assign y0_re = comp_i[(2*lane)*12+:12];
        assign y0_im = comp_q[(2*lane)*12+:12];
        assign y1_re = comp_i[(2*lane+1)*12+:12];
        assign y1_im = comp_q[(2*lane+1)*12+:12];
        assign y2_re = comp_i[(2*lane+2)*12+:12];
        assign y2_im = comp_q[(2*lane+2)*12+:12];

        // difference of the outer samples
        always @(posedge clk) begin
          diff_re_t1 <= y0_re - y2_re;
          diff_im_t1 <= y0_im - y2_im;
          y0_re_t1   <= y0_re;
          y0_im_t1   <= y0_im;
          y1_re_t1   <= y1_re;
          y1_im_t1   <= y1_im;
        end

        // products
        always @(posedge clk) begin
          err_re_t2  <= y1_re_t1 * diff_re_t1;
          err_im_t2  <= y1_im_t1 * diff_im_t1;
          pow0_re_t2 <= y0_re_t1 * y0_re_t1;
          pow0_im_t2 <= y0_im_t1 * y0_im_t1;
          pow1_re_t2 <= y1_re_t1 * y1_re_t1;
          pow1_im_t2 <= y1_im_t1 * y1_im_t1;
        end

        // error and band-edge level of the lane
        always @(posedge clk) begin
          err_t3 <= {err_re_t2[24], err_re_t2} + {err_im_t2[24], err_im_t2};
          level_t3 <= ({{2{pow0_re_t2[23]}}, pow0_re_t2} + {{2{pow0_im_t2[23]}}, pow0_im_t2})
              - ({{2{pow1_re_t2[23]}}, pow1_re_t2} + {{2{pow1_im_t2[23]}}, pow1_im_t2});
        end

        assign te_err_terms[(pol*ZM_TR_NT+lane)*TERM_W+:TERM_W]   = err_t3;
        assign te_level_terms[(pol*ZM_TR_NT+lane)*TERM_W+:TERM_W] = level_t3;
      end
    end
  endgenerate

  // sum over lanes and polarizations
  zm_sum_tree #(
      .N    (TERMS),
      .IN_W (TERM_W),
      .OUT_W(ZM_TR_SUM_W)
  ) u_err_tree (
      .clk     (clk),
      .tree_in (te_err_terms),
      .tree_sum(te_err)
  );

  zm_sum_tree #(
      .N    (TERMS),
      .IN_W (TERM_W),
      .OUT_W(ZM_TR_SUM_W)
  ) u_level_tree (
      .clk     (clk),
      .tree_in (te_level_terms),
      .tree_sum(te_level)
  );

endmodule

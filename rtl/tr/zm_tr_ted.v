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
      wire [2*P*12-1:0] te_comp_i;
      wire [2*P*12-1:0] te_comp_q;
      assign te_comp_i = (pol == 0) ? te_xi_s12 : te_yi_s12;
      assign te_comp_q = (pol == 0) ? te_xq_s12 : te_yq_s12;

      for (lane = 0; lane < ZM_TR_NT; lane = lane + 1) begin : g_lane
        wire signed [11:0] te_y0_re;
        wire signed [11:0] te_y0_im;
        wire signed [11:0] te_y1_re;
        wire signed [11:0] te_y1_im;
        wire signed [11:0] te_y2_re;
        wire signed [11:0] te_y2_im;
        reg signed [12:0] te_diff_re_t1;
        reg signed [12:0] te_diff_im_t1;
        reg signed [11:0] te_y0_re_t1;
        reg signed [11:0] te_y0_im_t1;
        reg signed [11:0] te_y1_re_t1;
        reg signed [11:0] te_y1_im_t1;
        reg signed [24:0] te_err_re_t2;
        reg signed [24:0] te_err_im_t2;
        reg signed [23:0] te_pow0_re_t2;
        reg signed [23:0] te_pow0_im_t2;
        reg signed [23:0] te_pow1_re_t2;
        reg signed [23:0] te_pow1_im_t2;
        reg signed [TERM_W-1:0] te_err_t3;
        reg signed [TERM_W-1:0] te_level_t3;

        assign te_y0_re = te_comp_i[(2*lane)*12+:12];
        assign te_y0_im = te_comp_q[(2*lane)*12+:12];
        assign te_y1_re = te_comp_i[(2*lane+1)*12+:12];
        assign te_y1_im = te_comp_q[(2*lane+1)*12+:12];
        assign te_y2_re = te_comp_i[(2*lane+2)*12+:12];
        assign te_y2_im = te_comp_q[(2*lane+2)*12+:12];

        // difference of the outer samples
        always @(posedge clk) begin
          te_diff_re_t1 <= te_y0_re - te_y2_re;
          te_diff_im_t1 <= te_y0_im - te_y2_im;
          te_y0_re_t1   <= te_y0_re;
          te_y0_im_t1   <= te_y0_im;
          te_y1_re_t1   <= te_y1_re;
          te_y1_im_t1   <= te_y1_im;
        end

        // products
        always @(posedge clk) begin
          te_err_re_t2  <= te_y1_re_t1 * te_diff_re_t1;
          te_err_im_t2  <= te_y1_im_t1 * te_diff_im_t1;
          te_pow0_re_t2 <= te_y0_re_t1 * te_y0_re_t1;
          te_pow0_im_t2 <= te_y0_im_t1 * te_y0_im_t1;
          te_pow1_re_t2 <= te_y1_re_t1 * te_y1_re_t1;
          te_pow1_im_t2 <= te_y1_im_t1 * te_y1_im_t1;
        end

        // error and band-edge level of the lane
        always @(posedge clk) begin
          te_err_t3 <= {te_err_re_t2[24], te_err_re_t2} + {te_err_im_t2[24], te_err_im_t2};
          te_level_t3 <=
              ({{2{te_pow0_re_t2[23]}}, te_pow0_re_t2} + {{2{te_pow0_im_t2[23]}}, te_pow0_im_t2}) -
              ({{2{te_pow1_re_t2[23]}}, te_pow1_re_t2} + {{2{te_pow1_im_t2[23]}}, te_pow1_im_t2});
        end

        assign te_err_terms[(pol*ZM_TR_NT+lane)*TERM_W+:TERM_W]   = te_err_t3;
        assign te_level_terms[(pol*ZM_TR_NT+lane)*TERM_W+:TERM_W] = te_level_t3;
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

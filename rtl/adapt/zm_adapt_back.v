// Error through the inverse tracker

module zm_adapt_back #(
    parameter NADAPT = 8
) (
    input wire clk,

    input wire [     4*16-1:0] bk_trk_re,
    input wire [     4*16-1:0] bk_trk_im,
    input wire [NADAPT*12-1:0] bk_ex_re,
    input wire [NADAPT*12-1:0] bk_ex_im,
    input wire [NADAPT*12-1:0] bk_ey_re,
    input wire [NADAPT*12-1:0] bk_ey_im,

    output reg [NADAPT*12-1:0] bk_fx_re,
    output reg [NADAPT*12-1:0] bk_fx_im,
    output reg [NADAPT*12-1:0] bk_fy_re,
    output reg [NADAPT*12-1:0] bk_fy_im
);

  localparam SW = 12;
  localparam W = 16;
  localparam PROD_W = SW + W;
  localparam SUM_W = PROD_W + 2;

  // matrix elements
  wire signed [W-1:0] bk_matrix_re[0:3];
  wire signed [W-1:0] bk_matrix_im[0:3];

  genvar element;
  genvar lane;
  genvar pol;
  generate
    for (element = 0; element < 4; element = element + 1) begin : g_element
      assign bk_matrix_re[element] = bk_trk_re[element*W+:W];
      assign bk_matrix_im[element] = bk_trk_im[element*W+:W];
    end

    // output pol uses column pol of M: conj(m0p) ex + conj(m1p) ey
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
      wire signed [SW-1:0] bk_ex_re_s0 = bk_ex_re[lane*SW+:SW];
      wire signed [SW-1:0] bk_ex_im_s0 = bk_ex_im[lane*SW+:SW];
      wire signed [SW-1:0] bk_ey_re_s0 = bk_ey_re[lane*SW+:SW];
      wire signed [SW-1:0] bk_ey_im_s0 = bk_ey_im[lane*SW+:SW];
      for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
        reg signed [PROD_W-1:0] bk_x_rr_s1;
        reg signed [PROD_W-1:0] bk_x_ii_s1;
        reg signed [PROD_W-1:0] bk_y_rr_s1;
        reg signed [PROD_W-1:0] bk_y_ii_s1;
        reg signed [PROD_W-1:0] bk_x_ri_s1;
        reg signed [PROD_W-1:0] bk_x_ir_s1;
        reg signed [PROD_W-1:0] bk_y_ri_s1;
        reg signed [PROD_W-1:0] bk_y_ir_s1;
        reg signed [ SUM_W-1:0] bk_sum_re_s2;
        reg signed [ SUM_W-1:0] bk_sum_im_s2;

        // products
        always @(posedge clk) begin
          bk_x_rr_s1 <= bk_matrix_re[pol] * bk_ex_re_s0;
          bk_x_ii_s1 <= bk_matrix_im[pol] * bk_ex_im_s0;
          bk_y_rr_s1 <= bk_matrix_re[2+pol] * bk_ey_re_s0;
          bk_y_ii_s1 <= bk_matrix_im[2+pol] * bk_ey_im_s0;
          bk_x_ri_s1 <= bk_matrix_re[pol] * bk_ex_im_s0;
          bk_x_ir_s1 <= bk_matrix_im[pol] * bk_ex_re_s0;
          bk_y_ri_s1 <= bk_matrix_re[2+pol] * bk_ey_im_s0;
          bk_y_ir_s1 <= bk_matrix_im[2+pol] * bk_ey_re_s0;
        end

        // sums of four
        always @(posedge clk) begin
          bk_sum_re_s2 <= (widen(bk_x_rr_s1) + widen(bk_x_ii_s1)) +
              (widen(bk_y_rr_s1) + widen(bk_y_ii_s1));
        end

        always @(posedge clk) begin
          bk_sum_im_s2 <= (widen(bk_x_ri_s1) - widen(bk_x_ir_s1)) +
              (widen(bk_y_ri_s1) - widen(bk_y_ir_s1));
        end

        // round to the symbol scale
        if (pol == 0) begin : g_x
          always @(posedge clk) begin
            bk_fx_re[lane*SW+:SW] <= round14(bk_sum_re_s2);
            bk_fx_im[lane*SW+:SW] <= round14(bk_sum_im_s2);
          end
        end else begin : g_y
          always @(posedge clk) begin
            bk_fy_re[lane*SW+:SW] <= round14(bk_sum_re_s2);
            bk_fy_im[lane*SW+:SW] <= round14(bk_sum_im_s2);
          end
        end
      end
    end
  endgenerate

  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{2{value[PROD_W-1]}}, value};
    end
  endfunction

  function signed [SW-1:0] round14;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] shifted;
    begin
      shifted = (value >>> 14) + $signed({{(SUM_W - 1) {1'b0}}, value[13]});
      if (shifted > 2047) begin
        round14 = 12'sd2047;
      end else if (shifted < -2048) begin
        round14 = -12'sd2048;
      end else begin
        round14 = shifted[SW-1:0];
      end
    end
  endfunction

endmodule

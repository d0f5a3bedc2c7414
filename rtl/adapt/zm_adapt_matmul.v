// 2x2 complex matrix product

module zm_adapt_matmul (
    input wire clk,

    input  wire [4*16-1:0] mm_a_re,
    input  wire [4*16-1:0] mm_a_im,
    input  wire [4*16-1:0] mm_b_re,
    input  wire [4*16-1:0] mm_b_im,
    output wire [4*34-1:0] mm_p_re,
    output wire [4*34-1:0] mm_p_im
);

  localparam W = 16;
  localparam PROD_W = 2 * W;
  localparam SUM_W = PROD_W + 2;

  genvar row;
  genvar col;

  // element (row, col) = a(row, 0) b(0, col) + a(row, 1) b(1, col)
  generate
    for (row = 0; row < 2; row = row + 1) begin : g_row
      for (col = 0; col < 2; col = col + 1) begin : g_col
        wire signed [W-1:0] mm_a0_re = mm_a_re[(2*row)*W+:W];
        wire signed [W-1:0] mm_a0_im = mm_a_im[(2*row)*W+:W];
        wire signed [W-1:0] mm_a1_re = mm_a_re[(2*row+1)*W+:W];
        wire signed [W-1:0] mm_a1_im = mm_a_im[(2*row+1)*W+:W];
        wire signed [W-1:0] mm_b0_re = mm_b_re[col*W+:W];
        wire signed [W-1:0] mm_b0_im = mm_b_im[col*W+:W];
        wire signed [W-1:0] mm_b1_re = mm_b_re[(2+col)*W+:W];
        wire signed [W-1:0] mm_b1_im = mm_b_im[(2+col)*W+:W];

        reg signed [PROD_W-1:0] mm_rr0_s1;
        reg signed [PROD_W-1:0] mm_ii0_s1;
        reg signed [PROD_W-1:0] mm_ri0_s1;
        reg signed [PROD_W-1:0] mm_ir0_s1;
        reg signed [PROD_W-1:0] mm_rr1_s1;
        reg signed [PROD_W-1:0] mm_ii1_s1;
        reg signed [PROD_W-1:0] mm_ri1_s1;
        reg signed [PROD_W-1:0] mm_ir1_s1;
        reg signed [SUM_W-1:0] mm_re_s2;
        reg signed [SUM_W-1:0] mm_im_s2;

        // products
        always @(posedge clk) begin
          mm_rr0_s1 <= mm_a0_re * mm_b0_re;
          mm_ii0_s1 <= mm_a0_im * mm_b0_im;
          mm_ri0_s1 <= mm_a0_re * mm_b0_im;
          mm_ir0_s1 <= mm_a0_im * mm_b0_re;
          mm_rr1_s1 <= mm_a1_re * mm_b1_re;
          mm_ii1_s1 <= mm_a1_im * mm_b1_im;
          mm_ri1_s1 <= mm_a1_re * mm_b1_im;
          mm_ir1_s1 <= mm_a1_im * mm_b1_re;
        end

        // sums of four
        always @(posedge clk) begin
          mm_re_s2 <= (widen(mm_rr0_s1) - widen(mm_ii0_s1)) + (widen(mm_rr1_s1) - widen(mm_ii1_s1));
          mm_im_s2 <= (widen(mm_ri0_s1) + widen(mm_ir0_s1)) + (widen(mm_ri1_s1) + widen(mm_ir1_s1));
        end

        assign mm_p_re[(2*row+col)*SUM_W+:SUM_W] = mm_re_s2;
        assign mm_p_im[(2*row+col)*SUM_W+:SUM_W] = mm_im_s2;
      end
    end
  endgenerate

  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{2{value[PROD_W-1]}}, value};
    end
  endfunction

endmodule

// Matrix row norm error

module zm_adapt_norm (
    input wire clk,

    input  wire [4*16-1:0] nm_b_re,
    input  wire [4*16-1:0] nm_b_im,
    output wire [2*16-1:0] nm_e
);

  localparam W = 16;
  localparam SQ_W = 2 * W;
  localparam PAIR_W = SQ_W + 1;
  localparam N_W = PAIR_W + 2;
  localparam signed [N_W-1:0] ONE = 35'sd268435456;

  genvar row;

  // e = 1 - (|b_r0|^2 + |b_r1|^2), 1.0 = 2^14
  generate
    for (row = 0; row < 2; row = row + 1) begin : g_row
      wire signed [W-1:0] b0_re = nm_b_re[(2*row)*W+:W];
      wire signed [W-1:0] b0_im = nm_b_im[(2*row)*W+:W];
      wire signed [W-1:0] b1_re = nm_b_re[(2*row+1)*W+:W];
      wire signed [W-1:0] b1_im = nm_b_im[(2*row+1)*W+:W];

      reg signed [SQ_W-1:0] sq0_re_s1, sq0_im_s1, sq1_re_s1, sq1_im_s1;
      reg signed [PAIR_W-1:0] pair0_s2, pair1_s2;
      reg signed [W-1:0] e_s3;

      // squares
      always @(posedge clk) begin
        sq0_re_s1 <= b0_re * b0_re;
        sq0_im_s1 <= b0_im * b0_im;
        sq1_re_s1 <= b1_re * b1_re;
        sq1_im_s1 <= b1_im * b1_im;
      end

      // element powers
      always @(posedge clk) begin
        pair0_s2 <= {sq0_re_s1[SQ_W-1], sq0_re_s1} + {sq0_im_s1[SQ_W-1], sq0_im_s1};
        pair1_s2 <= {sq1_re_s1[SQ_W-1], sq1_re_s1} + {sq1_im_s1[SQ_W-1], sq1_im_s1};
      end

      // distance from a unit row
      always @(posedge clk) begin
        e_s3 <= sat16((ONE - widen(pair0_s2)) - widen(pair1_s2));
      end

      assign nm_e[row*W+:W] = e_s3;
    end
  endgenerate

  function signed [N_W-1:0] widen;
    input signed [PAIR_W-1:0] value;
    begin
      widen = {{2{value[PAIR_W-1]}}, value};
    end
  endfunction

  function signed [W-1:0] sat16;
    input signed [N_W-1:0] value;
    reg signed [N_W-1:0] shifted;
    begin
      shifted = value >>> 14;
      if (shifted > 32767) begin
        sat16 = 16'sd32767;
      end else if (shifted < -32768) begin
        sat16 = -16'sd32768;
      end else begin
        sat16 = shifted[W-1:0];
      end
    end
  endfunction

endmodule

// Forward FFT butterfly

module zm_cdeq_dif_bfly #(
    parameter            DW    = 16,
    parameter            TW_W  = 16,
    parameter [TW_W-1:0] TW_RE = 16384,
    parameter [TW_W-1:0] TW_IM = 0
) (
    input  wire          clk,
    input  wire [DW-1:0] cd_a_re,
    input  wire [DW-1:0] cd_a_im,
    input  wire [DW-1:0] cd_b_re,
    input  wire [DW-1:0] cd_b_im,
    output wire [DW-1:0] cd_top_re,
    output wire [DW-1:0] cd_top_im,
    output wire [DW-1:0] cd_bot_re,
    output wire [DW-1:0] cd_bot_im
);

  localparam TW_SHIFT = 14;
  localparam SUM_W = DW + 2;
  localparam signed [SUM_W-1:0] DATA_MAX = (1 <<< (DW - 1)) - 1;
  localparam signed [SUM_W-1:0] DATA_MIN = -(1 <<< (DW - 1));
  localparam signed [SUM_W-1:0] ROUND_HALF = 1;

  // halve with round half up, then clip to the data width
  function [DW-1:0] halve_sat;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] halved;
    begin
      halved = (value + ROUND_HALF) >>> 1;
      if (halved > DATA_MAX) begin
        halve_sat = DATA_MAX[DW-1:0];
      end else if (halved < DATA_MIN) begin
        halve_sat = DATA_MIN[DW-1:0];
      end else begin
        halve_sat = halved[DW-1:0];
      end
    end
  endfunction

  wire signed [SUM_W-1:0] cd_a_re_ext;
  wire signed [SUM_W-1:0] cd_a_im_ext;
  wire signed [SUM_W-1:0] cd_b_re_ext;
  wire signed [SUM_W-1:0] cd_b_im_ext;
  reg         [   DW-1:0] cd_sum_re_s1;
  reg         [   DW-1:0] cd_sum_im_s1;
  reg         [   DW-1:0] cd_diff_re_s1;
  reg         [   DW-1:0] cd_diff_im_s1;
  reg         [   DW-1:0] cd_sum_re_s2;
  reg         [   DW-1:0] cd_sum_im_s2;
  reg         [   DW-1:0] cd_sum_re_s3;
  reg         [   DW-1:0] cd_sum_im_s3;
  reg         [   DW-1:0] cd_sum_re_s4;
  reg         [   DW-1:0] cd_sum_im_s4;

  assign cd_a_re_ext = {{2{cd_a_re[DW-1]}}, cd_a_re};
  assign cd_a_im_ext = {{2{cd_a_im[DW-1]}}, cd_a_im};
  assign cd_b_re_ext = {{2{cd_b_re[DW-1]}}, cd_b_re};
  assign cd_b_im_ext = {{2{cd_b_im[DW-1]}}, cd_b_im};

  // sum and difference, both halved
  always @(posedge clk) begin
    cd_sum_re_s1  <= halve_sat(cd_a_re_ext + cd_b_re_ext);
    cd_sum_im_s1  <= halve_sat(cd_a_im_ext + cd_b_im_ext);
    cd_diff_re_s1 <= halve_sat(cd_a_re_ext - cd_b_re_ext);
    cd_diff_im_s1 <= halve_sat(cd_a_im_ext - cd_b_im_ext);
  end

  // delay the sum beside the twiddle multiply
  always @(posedge clk) begin
    cd_sum_re_s2 <= cd_sum_re_s1;
    cd_sum_im_s2 <= cd_sum_im_s1;
    cd_sum_re_s3 <= cd_sum_re_s2;
    cd_sum_im_s3 <= cd_sum_im_s2;
    cd_sum_re_s4 <= cd_sum_re_s3;
    cd_sum_im_s4 <= cd_sum_im_s3;
  end

  assign cd_top_re = cd_sum_re_s4;
  assign cd_top_im = cd_sum_im_s4;

  // rotate the difference
  zm_cmul #(
      .A_W  (DW),
      .B_W  (TW_W),
      .OUT_W(DW),
      .SHIFT(TW_SHIFT)
  ) u_twiddle (
      .clk (clk),
      .a_re(cd_diff_re_s1),
      .a_im(cd_diff_im_s1),
      .b_re(TW_RE),
      .b_im(TW_IM),
      .p_re(cd_bot_re),
      .p_im(cd_bot_im)
  );

endmodule

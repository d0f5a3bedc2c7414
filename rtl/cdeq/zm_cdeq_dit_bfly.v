// Inverse FFT butterfly

module zm_cdeq_dit_bfly #(
    parameter DW = 16,
    parameter TW_W = 16,
    parameter [TW_W-1:0] TW_RE = 16384,
    parameter [TW_W-1:0] TW_IM = 0,
    parameter HALVE = 0
) (
    input  wire          clk,
    input  wire [DW-1:0] cd_a_re,
    input  wire [DW-1:0] cd_a_im,
    input  wire [DW-1:0] cd_b_re,
    input  wire [DW-1:0] cd_b_im,
    output reg  [DW-1:0] cd_top_re,
    output reg  [DW-1:0] cd_top_im,
    output reg  [DW-1:0] cd_bot_re,
    output reg  [DW-1:0] cd_bot_im
);

  localparam TW_SHIFT = 14;
  localparam SUM_W = DW + 2;
  localparam signed [SUM_W-1:0] DATA_MAX = (1 <<< (DW - 1)) - 1;
  localparam signed [SUM_W-1:0] DATA_MIN = -(1 <<< (DW - 1));
  localparam signed [SUM_W-1:0] ROUND_HALF = 1;

  // halve on the halving stages, then clip to the data width
  function [DW-1:0] scale_sat;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] scaled;
    begin
      if (HALVE != 0) begin
        scaled = (value + ROUND_HALF) >>> 1;
      end else begin
        scaled = value;
      end
      if (scaled > DATA_MAX) begin
        scale_sat = DATA_MAX[DW-1:0];
      end else if (scaled < DATA_MIN) begin
        scale_sat = DATA_MIN[DW-1:0];
      end else begin
        scale_sat = scaled[DW-1:0];
      end
    end
  endfunction

  reg  [   DW-1:0] cd_a_re_s1;
  reg  [   DW-1:0] cd_a_im_s1;
  reg  [   DW-1:0] cd_a_re_s2;
  reg  [   DW-1:0] cd_a_im_s2;
  reg  [   DW-1:0] cd_a_re_s3;
  reg  [   DW-1:0] cd_a_im_s3;
  wire [   DW-1:0] cd_rot_re_s3;
  wire [   DW-1:0] cd_rot_im_s3;
  wire [SUM_W-1:0] cd_a_re_ext;
  wire [SUM_W-1:0] cd_a_im_ext;
  wire [SUM_W-1:0] cd_rot_re_ext;
  wire [SUM_W-1:0] cd_rot_im_ext;

  // rotate the lower input
  zm_cmul #(
      .A_W  (DW),
      .B_W  (TW_W),
      .OUT_W(DW),
      .SHIFT(TW_SHIFT)
  ) u_twiddle (
      .clk (clk),
      .a_re(cd_b_re),
      .a_im(cd_b_im),
      .b_re(TW_RE),
      .b_im(TW_IM),
      .p_re(cd_rot_re_s3),
      .p_im(cd_rot_im_s3)
  );

  // delay the upper input beside the multiply
  always @(posedge clk) begin
    cd_a_re_s1 <= cd_a_re;
    cd_a_im_s1 <= cd_a_im;
    cd_a_re_s2 <= cd_a_re_s1;
    cd_a_im_s2 <= cd_a_im_s1;
    cd_a_re_s3 <= cd_a_re_s2;
    cd_a_im_s3 <= cd_a_im_s2;
  end

  assign cd_a_re_ext   = {{2{cd_a_re_s3[DW-1]}}, cd_a_re_s3};
  assign cd_a_im_ext   = {{2{cd_a_im_s3[DW-1]}}, cd_a_im_s3};
  assign cd_rot_re_ext = {{2{cd_rot_re_s3[DW-1]}}, cd_rot_re_s3};
  assign cd_rot_im_ext = {{2{cd_rot_im_s3[DW-1]}}, cd_rot_im_s3};

  // sum and difference
  always @(posedge clk) begin
    cd_top_re <= scale_sat(cd_a_re_ext + cd_rot_re_ext);
    cd_top_im <= scale_sat(cd_a_im_ext + cd_rot_im_ext);
    cd_bot_re <= scale_sat(cd_a_re_ext - cd_rot_re_ext);
    cd_bot_im <= scale_sat(cd_a_im_ext - cd_rot_im_ext);
  end

endmodule

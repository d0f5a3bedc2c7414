// Inverse FFT, radix-2 decimation in time

module zm_cdeq_ifft #(
    parameter N  = 32,
    parameter L  = 5,
    parameter DW = 16
) (
    input  wire            clk,
    input  wire [N*DW-1:0] cd_in_re,
    input  wire [N*DW-1:0] cd_in_im,
    output wire [N*DW-1:0] cd_out_re,
    output wire [N*DW-1:0] cd_out_im
);

  localparam LEVEL_W = N * DW;

  wire [(L+1)*LEVEL_W-1:0] cd_level_re;
  wire [(L+1)*LEVEL_W-1:0] cd_level_im;

  assign cd_level_re[LEVEL_W-1:0] = cd_in_re;
  assign cd_level_im[LEVEL_W-1:0] = cd_in_im;

  genvar stage;
  generate
    for (stage = 0; stage < L; stage = stage + 1) begin : g_stage
      zm_cdeq_ifft_stage #(
          .N    (N),
          .DW   (DW),
          .STAGE(stage)
      ) u_stage (
          .clk      (clk),
          .cd_in_re (cd_level_re[stage*LEVEL_W+:LEVEL_W]),
          .cd_in_im (cd_level_im[stage*LEVEL_W+:LEVEL_W]),
          .cd_out_re(cd_level_re[(stage+1)*LEVEL_W+:LEVEL_W]),
          .cd_out_im(cd_level_im[(stage+1)*LEVEL_W+:LEVEL_W])
      );
    end
  endgenerate

  assign cd_out_re = cd_level_re[L*LEVEL_W+:LEVEL_W];
  assign cd_out_im = cd_level_im[L*LEVEL_W+:LEVEL_W];

endmodule

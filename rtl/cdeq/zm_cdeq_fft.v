// Forward FFT, radix-2 decimation in frequency

module zm_cdeq_fft #(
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

  `include "zm_cdeq_twiddle.vh"

  localparam LEVEL_W = N * DW;

  wire [(L+1)*LEVEL_W-1:0] cd_level_re;
  wire [(L+1)*LEVEL_W-1:0] cd_level_im;

  assign cd_level_re[LEVEL_W-1:0] = cd_in_re;
  assign cd_level_im[LEVEL_W-1:0] = cd_in_im;

  genvar stage;
  genvar fly;
  generate
    for (stage = 0; stage < L; stage = stage + 1) begin : g_stage
      localparam SPAN = N >> (stage + 1);
      for (fly = 0; fly < N / 2; fly = fly + 1) begin : g_fly
        localparam OFFSET = fly % SPAN;
        localparam TOP = (fly / SPAN) * 2 * SPAN + OFFSET;
        localparam BOT = TOP + SPAN;
        localparam TW_INDEX = OFFSET * (CD_TW_N / SPAN);
        localparam [CD_TW_W-1:0] TW_COS = CD_TW_COS[TW_INDEX*CD_TW_W+:CD_TW_W];
        localparam [CD_TW_W-1:0] TW_SIN = CD_TW_SIN[TW_INDEX*CD_TW_W+:CD_TW_W];
        localparam SRC = stage * LEVEL_W;
        localparam DST = (stage + 1) * LEVEL_W;

        // forward twiddle is cos - j sin
        zm_cdeq_dif_bfly #(
            .DW  (DW),
            .TW_W(CD_TW_W)
        ) u_bfly (
            .clk      (clk),
            .cd_tw_re (TW_COS),
            .cd_tw_im (-TW_SIN),
            .cd_a_re  (cd_level_re[SRC+TOP*DW+:DW]),
            .cd_a_im  (cd_level_im[SRC+TOP*DW+:DW]),
            .cd_b_re  (cd_level_re[SRC+BOT*DW+:DW]),
            .cd_b_im  (cd_level_im[SRC+BOT*DW+:DW]),
            .cd_top_re(cd_level_re[DST+TOP*DW+:DW]),
            .cd_top_im(cd_level_im[DST+TOP*DW+:DW]),
            .cd_bot_re(cd_level_re[DST+BOT*DW+:DW]),
            .cd_bot_im(cd_level_im[DST+BOT*DW+:DW])
        );
      end
    end
  endgenerate

  assign cd_out_re = cd_level_re[L*LEVEL_W+:LEVEL_W];
  assign cd_out_im = cd_level_im[L*LEVEL_W+:LEVEL_W];

endmodule

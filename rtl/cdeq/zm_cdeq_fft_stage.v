// Forward FFT stage

module zm_cdeq_fft_stage #(
    parameter N     = 32,
    parameter DW    = 16,
    parameter STAGE = 0
) (
    input  wire            clk,
    input  wire [N*DW-1:0] cd_in_re,
    input  wire [N*DW-1:0] cd_in_im,
    output wire [N*DW-1:0] cd_out_re,
    output wire [N*DW-1:0] cd_out_im
);

  `include "zm_cdeq_twiddle.vh"

  localparam SPAN = N >> (STAGE + 1);

  genvar fly;
  generate
    for (fly = 0; fly < N / 2; fly = fly + 1) begin : g_fly
      localparam OFFSET = fly % SPAN;
      localparam TOP = (fly / SPAN) * 2 * SPAN + OFFSET;
      localparam BOT = TOP + SPAN;
      localparam TW_INDEX = OFFSET * (CD_TW_N / SPAN);
      localparam [CD_TW_W-1:0] TW_COS = CD_TW_COS[TW_INDEX*CD_TW_W+:CD_TW_W];
      localparam [CD_TW_W-1:0] TW_SIN = CD_TW_SIN[TW_INDEX*CD_TW_W+:CD_TW_W];

      // forward twiddle is cos - j sin
      zm_cdeq_dif_bfly #(
          .DW   (DW),
          .TW_W (CD_TW_W),
          .TW_RE(TW_COS),
          .TW_IM(-TW_SIN)
      ) u_bfly (
          .clk      (clk),
          .cd_a_re  (cd_in_re[TOP*DW+:DW]),
          .cd_a_im  (cd_in_im[TOP*DW+:DW]),
          .cd_b_re  (cd_in_re[BOT*DW+:DW]),
          .cd_b_im  (cd_in_im[BOT*DW+:DW]),
          .cd_top_re(cd_out_re[TOP*DW+:DW]),
          .cd_top_im(cd_out_im[TOP*DW+:DW]),
          .cd_bot_re(cd_out_re[BOT*DW+:DW]),
          .cd_bot_im(cd_out_im[BOT*DW+:DW])
      );
    end
  endgenerate

endmodule

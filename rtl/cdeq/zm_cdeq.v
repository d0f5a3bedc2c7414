// Chromatic-dispersion equalizer

module zm_cdeq #(
    parameter P = 64
) (
    clk,
    rst_n,
    ig_valid,
    ig_xi,
    ig_xq,
    ig_yi,
    ig_yq,
    ig_sb,
    cm_pend_cd_bank,
    cm_bank_lock,
    cd_win_req,
    cd_win_we,
    cd_win_addr,
    cd_win_wdata,
    cd_win_ack,
    cd_win_rdata,
    cd_win_err,
    cd_valid,
    cd_xi,
    cd_xq,
    cd_yi,
    cd_yq,
    cd_sb
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire ig_valid;
  input wire [ZM_SAMP_BUS-1:0] ig_xi;
  input wire [ZM_SAMP_BUS-1:0] ig_xq;
  input wire [ZM_SAMP_BUS-1:0] ig_yi;
  input wire [ZM_SAMP_BUS-1:0] ig_yq;
  input wire [ZM_SB_W-1:0] ig_sb;
  input wire [ZM_BANK_W-1:0] cm_pend_cd_bank;
  input wire cm_bank_lock;
  input wire cd_win_req;
  input wire cd_win_we;
  input wire [ZM_WIN_AW-1:0] cd_win_addr;
  input wire [31:0] cd_win_wdata;
  output wire cd_win_ack;
  output wire [31:0] cd_win_rdata;
  output wire cd_win_err;
  output wire cd_valid;
  output reg [ZM_SAMP_BUS-1:0] cd_xi;
  output reg [ZM_SAMP_BUS-1:0] cd_xq;
  output reg [ZM_SAMP_BUS-1:0] cd_yi;
  output reg [ZM_SAMP_BUS-1:0] cd_yq;
  output wire [ZM_SB_W-1:0] cd_sb;

  // transform size and data width
  localparam N = 4 * P;
  localparam L = $clog2(N);
  localparam DW = 16;
  localparam FRAME_SHIFT = 3;
  localparam FRAME_W = N * ZM_SW;
  localparam BUS_W = N * DW;

  // pipeline depths: frame register, L forward stages of four clocks, the
  // coefficient multiply, L inverse stages and the output register
  localparam FFT_LAT = 4 * L;
  localparam LATENCY = 1 + FFT_LAT + ZM_CMUL_LAT + 4 * L + 1;
  localparam SEL_LAT = FFT_LAT - 1;

  // output scaling: the inverse result is 4 / 2^HALVINGS of the sample level
  localparam HALVINGS = (L - 1) / 2;
  localparam OUT_SHIFT = HALVINGS - 2;
  localparam signed [DW+1:0] OUT_MAX = (1 <<< (ZM_SW - 1)) - 1;
  localparam signed [DW+1:0] OUT_MIN = -(1 <<< (ZM_SW - 1));

  // committed bank select
  wire [ZM_BANK_W*(SEL_LAT+1)-1:0] cd_bank_sel;
  wire cd_in_sel;
  wire cd_mul_sel;

  // coefficient banks
  wire [N*ZM_CD_W-1:0] cd_bank0_re;
  wire [N*ZM_CD_W-1:0] cd_bank0_im;
  wire [N*ZM_CD_W-1:0] cd_bank1_re;
  wire [N*ZM_CD_W-1:0] cd_bank1_im;

  // overlap history and frame
  reg [ZM_SAMP_BUS-1:0] cd_hist_xi_q;
  reg [ZM_SAMP_BUS-1:0] cd_hist_xq_q;
  reg [ZM_SAMP_BUS-1:0] cd_hist_yi_q;
  reg [ZM_SAMP_BUS-1:0] cd_hist_yq_q;
  reg [FRAME_W-1:0] cd_frame_xi_s1;
  reg [FRAME_W-1:0] cd_frame_xq_s1;
  reg [FRAME_W-1:0] cd_frame_yi_s1;
  reg [FRAME_W-1:0] cd_frame_yq_s1;

  // transform buses
  wire [BUS_W-1:0] cd_x_time_re;
  wire [BUS_W-1:0] cd_x_time_im;
  wire [BUS_W-1:0] cd_y_time_re;
  wire [BUS_W-1:0] cd_y_time_im;
  wire [BUS_W-1:0] cd_x_freq_re;
  wire [BUS_W-1:0] cd_x_freq_im;
  wire [BUS_W-1:0] cd_y_freq_re;
  wire [BUS_W-1:0] cd_y_freq_im;
  wire [BUS_W-1:0] cd_x_prod_re;
  wire [BUS_W-1:0] cd_x_prod_im;
  wire [BUS_W-1:0] cd_y_prod_re;
  wire [BUS_W-1:0] cd_y_prod_im;
  wire [BUS_W-1:0] cd_x_out_re;
  wire [BUS_W-1:0] cd_x_out_im;
  wire [BUS_W-1:0] cd_y_out_re;
  wire [BUS_W-1:0] cd_y_out_im;

  // valid and sideband pipeline
  reg [LATENCY-1:0] cd_valid_pipe_q;
  reg [LATENCY*ZM_SB_W-1:0] cd_sb_pipe_q;

  // scale one inverse result back to the sample level
  function [ZM_SW-1:0] out_scale;
    input [DW-1:0] value;
    reg signed [DW+1:0] scaled;
    begin
      scaled = {{2{value[DW-1]}}, value};
      if (OUT_SHIFT < 0) begin
        scaled = (scaled + 1) >>> 1;
      end else begin
        scaled = scaled <<< OUT_SHIFT;
      end
      if (scaled > OUT_MAX) begin
        out_scale = OUT_MAX[ZM_SW-1:0];
      end else if (scaled < OUT_MIN) begin
        out_scale = OUT_MIN[ZM_SW-1:0];
      end else begin
        out_scale = scaled[ZM_SW-1:0];
      end
    end
  endfunction

  // follow the bank select down the pipeline
  zm_commit_stage #(
      .WIDTH      (ZM_BANK_W),
      .LAT        (SEL_LAT),
      .RESET_VALUE(ZM_RST_CD_BANK)
  ) u_bank_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(ig_valid),
      .cs_tok  (ig_sb[ZM_SB_TOK]),
      .cs_pend (cm_pend_cd_bank),
      .cs_value(cd_bank_sel)
  );

  assign cd_in_sel = cd_bank_sel[ZM_BANK_W];

  zm_cdeq_bank #(
      .N  (N),
      .CW (ZM_CD_W),
      .AW (ZM_WIN_AW),
      .ONE(ZM_CD_ONE)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .cm_bank_lock(cm_bank_lock),
      .cd_in_sel   (cd_in_sel),
      .cd_mul_sel  (cd_mul_sel),
      .cd_win_req  (cd_win_req),
      .cd_win_we   (cd_win_we),
      .cd_win_addr (cd_win_addr),
      .cd_win_wdata(cd_win_wdata),
      .cd_win_ack  (cd_win_ack),
      .cd_win_rdata(cd_win_rdata),
      .cd_win_err  (cd_win_err),
      .cd_bank0_re (cd_bank0_re),
      .cd_bank0_im (cd_bank0_im),
      .cd_bank1_re (cd_bank1_re),
      .cd_bank1_im (cd_bank1_im)
  );

  // keep the last valid beat for the overlap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_hist_xi_q <= {ZM_SAMP_BUS{1'b0}};
      cd_hist_xq_q <= {ZM_SAMP_BUS{1'b0}};
      cd_hist_yi_q <= {ZM_SAMP_BUS{1'b0}};
      cd_hist_yq_q <= {ZM_SAMP_BUS{1'b0}};
    end else if (ig_valid) begin
      cd_hist_xi_q <= ig_xi;
      cd_hist_xq_q <= ig_xq;
      cd_hist_yi_q <= ig_yi;
      cd_hist_yq_q <= ig_yq;
    end
  end

  // form the frame, history first
  always @(posedge clk) begin
    cd_frame_xi_s1 <= {ig_xi, cd_hist_xi_q};
    cd_frame_xq_s1 <= {ig_xq, cd_hist_xq_q};
    cd_frame_yi_s1 <= {ig_yi, cd_hist_yi_q};
    cd_frame_yq_s1 <= {ig_yq, cd_hist_yq_q};
  end

  // widen the frame to the transform width
  genvar point;
  generate
    for (point = 0; point < N; point = point + 1) begin : g_frame
      assign cd_x_time_re[point*DW+:DW] = {
        {(DW - ZM_SW - FRAME_SHIFT) {cd_frame_xi_s1[point*ZM_SW+ZM_SW-1]}},
        cd_frame_xi_s1[point*ZM_SW+:ZM_SW],
        {FRAME_SHIFT{1'b0}}
      };
      assign cd_x_time_im[point*DW+:DW] = {
        {(DW - ZM_SW - FRAME_SHIFT) {cd_frame_xq_s1[point*ZM_SW+ZM_SW-1]}},
        cd_frame_xq_s1[point*ZM_SW+:ZM_SW],
        {FRAME_SHIFT{1'b0}}
      };
      assign cd_y_time_re[point*DW+:DW] = {
        {(DW - ZM_SW - FRAME_SHIFT) {cd_frame_yi_s1[point*ZM_SW+ZM_SW-1]}},
        cd_frame_yi_s1[point*ZM_SW+:ZM_SW],
        {FRAME_SHIFT{1'b0}}
      };
      assign cd_y_time_im[point*DW+:DW] = {
        {(DW - ZM_SW - FRAME_SHIFT) {cd_frame_yq_s1[point*ZM_SW+ZM_SW-1]}},
        cd_frame_yq_s1[point*ZM_SW+:ZM_SW],
        {FRAME_SHIFT{1'b0}}
      };
    end
  endgenerate

  // forward transforms
  zm_cdeq_fft #(
      .N (N),
      .L (L),
      .DW(DW)
  ) u_x_fft (
      .clk      (clk),
      .cd_in_re (cd_x_time_re),
      .cd_in_im (cd_x_time_im),
      .cd_out_re(cd_x_freq_re),
      .cd_out_im(cd_x_freq_im)
  );

  zm_cdeq_fft #(
      .N (N),
      .L (L),
      .DW(DW)
  ) u_y_fft (
      .clk      (clk),
      .cd_in_re (cd_y_time_re),
      .cd_in_im (cd_y_time_im),
      .cd_out_re(cd_y_freq_re),
      .cd_out_im(cd_y_freq_im)
  );

  // coefficient multiply
  zm_cdeq_coef #(
      .N (N),
      .L (L),
      .DW(DW),
      .CW(ZM_CD_W)
  ) u_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .cd_bank_sel (cd_bank_sel[SEL_LAT*ZM_BANK_W]),
      .cd_bank0_re (cd_bank0_re),
      .cd_bank0_im (cd_bank0_im),
      .cd_bank1_re (cd_bank1_re),
      .cd_bank1_im (cd_bank1_im),
      .cd_x_re     (cd_x_freq_re),
      .cd_x_im     (cd_x_freq_im),
      .cd_y_re     (cd_y_freq_re),
      .cd_y_im     (cd_y_freq_im),
      .cd_mul_sel  (cd_mul_sel),
      .cd_x_prod_re(cd_x_prod_re),
      .cd_x_prod_im(cd_x_prod_im),
      .cd_y_prod_re(cd_y_prod_re),
      .cd_y_prod_im(cd_y_prod_im)
  );

  // inverse transforms
  zm_cdeq_ifft #(
      .N (N),
      .L (L),
      .DW(DW)
  ) u_x_ifft (
      .clk      (clk),
      .cd_in_re (cd_x_prod_re),
      .cd_in_im (cd_x_prod_im),
      .cd_out_re(cd_x_out_re),
      .cd_out_im(cd_x_out_im)
  );

  zm_cdeq_ifft #(
      .N (N),
      .L (L),
      .DW(DW)
  ) u_y_ifft (
      .clk      (clk),
      .cd_in_re (cd_y_prod_re),
      .cd_in_im (cd_y_prod_im),
      .cd_out_re(cd_y_out_re),
      .cd_out_im(cd_y_out_im)
  );

  // keep the second half of the inverse result
  genvar lane;
  generate
    for (lane = 0; lane < ZM_NS; lane = lane + 1) begin : g_out
      localparam SRC = (ZM_NS + lane) * DW;
      always @(posedge clk) begin
        cd_xi[lane*ZM_SW+:ZM_SW] <= out_scale(cd_x_out_re[SRC+:DW]);
        cd_xq[lane*ZM_SW+:ZM_SW] <= out_scale(cd_x_out_im[SRC+:DW]);
        cd_yi[lane*ZM_SW+:ZM_SW] <= out_scale(cd_y_out_re[SRC+:DW]);
        cd_yq[lane*ZM_SW+:ZM_SW] <= out_scale(cd_y_out_im[SRC+:DW]);
      end
    end
  endgenerate

  // delay valid and sideband by the datapath latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_valid_pipe_q <= {LATENCY{1'b0}};
      cd_sb_pipe_q <= {(LATENCY * ZM_SB_W) {1'b0}};
    end else begin
      cd_valid_pipe_q <= {cd_valid_pipe_q[LATENCY-2:0], ig_valid};
      cd_sb_pipe_q <= {cd_sb_pipe_q[(LATENCY-1)*ZM_SB_W-1:0], ig_sb};
    end
  end

  assign cd_valid = cd_valid_pipe_q[LATENCY-1];
  assign cd_sb = cd_sb_pipe_q[(LATENCY-1)*ZM_SB_W+:ZM_SB_W];

endmodule

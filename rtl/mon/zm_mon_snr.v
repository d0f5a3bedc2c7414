// Pilot SNR and EVM

module zm_mon_snr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sn_valid,
    input  wire        sn_sof,
    input  wire        sn_plt,
    input  wire [11:0] sn_xi,
    input  wire [11:0] sn_xq,
    input  wire [11:0] sn_yi,
    input  wire [11:0] sn_yq,
    input  wire [ 1:0] sn_ref_x,
    input  wire [ 1:0] sn_ref_y,
    input  wire        sn_format,
    input  wire        seq_clear,
    input  wire [ 3:0] cfg_shift,
    output reg  [23:0] sn_snr_x,
    output reg  [23:0] sn_snr_y,
    output reg  [15:0] sn_evm_x,
    output reg  [15:0] sn_evm_y,
    output reg  [24:0] sn_mse_x,
    output reg  [24:0] sn_mse_y,
    output reg  [ 7:0] sn_blocks,
    output reg  [ 7:0] sn_drops
);

  `include "zm_regs.vh"

  localparam SHIFT_W = ZM_MON_MEAS_SHIFT_W;
  localparam ERR_W = 13;
  localparam SQ_W = 24;
  localparam POW_W = 25;
  localparam SUM_W = 48;
  localparam COUNT_W = 24;
  localparam SCALED_W = 56;
  localparam MSE_W = ZM_MON_MSE_W;
  localparam RAD_W = 38;
  localparam PILOTS = 255;
  localparam DIV_SHIFT = 16;
  localparam EVM_SCALE = 12;
  localparam SNR_FRAC = 28;
  localparam FLAG_LAT = 4;
  localparam signed [ERR_W-1:0] QAM_CORNER = 972;
  localparam signed [ERR_W-1:0] QPSK_CORNER = 724;

  // window control
  wire sn_start;
  wire sn_close;
  wire sn_add;
  wire [SHIFT_W-1:0] sn_close_shift;

  // flags carried beside the pilot pipeline
  reg [FLAG_LAT-1:0] sn_pilot_q;
  reg [FLAG_LAT-1:0] sn_start_q;
  reg [FLAG_LAT-1:0] sn_close_q;
  reg [SHIFT_W-1:0] sn_shift_q[0:FLAG_LAT-1];

  // pilot pipeline
  reg [11:0] sn_xi_s1;
  reg [11:0] sn_xq_s1;
  reg [11:0] sn_yi_s1;
  reg [11:0] sn_yq_s1;
  reg [1:0] sn_ref_x_s1;
  reg [1:0] sn_ref_y_s1;
  reg sn_format_s1;
  reg signed [ERR_W-1:0] sn_err_xi_s2;
  reg signed [ERR_W-1:0] sn_err_xq_s2;
  reg signed [ERR_W-1:0] sn_err_yi_s2;
  reg signed [ERR_W-1:0] sn_err_yq_s2;
  reg [SQ_W-1:0] sn_sq_xi_s3;
  reg [SQ_W-1:0] sn_sq_xq_s3;
  reg [SQ_W-1:0] sn_sq_yi_s3;
  reg [SQ_W-1:0] sn_sq_yq_s3;
  reg [POW_W-1:0] sn_pow_x_s4;
  reg [POW_W-1:0] sn_pow_y_s4;
  wire signed [2*ERR_W-1:0] sn_prod_xi;
  wire signed [2*ERR_W-1:0] sn_prod_xq;
  wire signed [2*ERR_W-1:0] sn_prod_yi;
  wire signed [2*ERR_W-1:0] sn_prod_yq;

  // window sums
  reg [SUM_W-1:0] sn_sum_x_q;
  reg [SUM_W-1:0] sn_sum_y_q;
  reg [COUNT_W-1:0] sn_count_q;
  wire [POW_W-1:0] sn_term_x;
  wire [POW_W-1:0] sn_term_y;

  // result computation
  reg sn_result_q;
  reg [SUM_W-1:0] sn_res_x_q;
  reg [SUM_W-1:0] sn_res_y_q;
  reg [COUNT_W-1:0] sn_res_count_q;
  reg [SHIFT_W-1:0] sn_res_shift_q;
  reg sn_scaled_valid_q;
  reg [SCALED_W-1:0] sn_scaled_x_q;
  reg [SCALED_W-1:0] sn_scaled_y_q;
  reg [SHIFT_W-1:0] sn_scaled_shift_q;
  reg sn_mean_valid_q;
  reg [MSE_W-1:0] sn_mean_x_q;
  reg [MSE_W-1:0] sn_mean_y_q;
  wire [SCALED_W-1:0] sn_mean_x_full;
  wire [SCALED_W-1:0] sn_mean_y_full;
  wire [COUNT_W-1:0] sn_expected;
  wire sn_rc_busy_x;
  wire sn_rc_busy_y;
  wire sn_rc_done_x;
  wire sn_rc_done_y;
  wire [ZM_MON_SNR_W-1:0] sn_rc_snr_x;
  wire [ZM_MON_SNR_W-1:0] sn_rc_snr_y;
  wire sn_sq_busy_x;
  wire sn_sq_busy_y;
  wire sn_sq_done_x;
  wire sn_sq_done_y;
  wire [ZM_MON_EVM_W-1:0] sn_sq_evm_x;
  wire [ZM_MON_EVM_W-1:0] sn_sq_evm_y;
  integer stage;

  zm_mon_span #(
      .SHIFT_W(SHIFT_W)
  ) u_span (
      .clk(clk),
      .rst_n(rst_n),
      .sp_valid(sn_valid),
      .sp_sof(sn_sof),
      .sp_clear(seq_clear),
      .sp_shift(cfg_shift),
      .sp_start(sn_start),
      .sp_close(sn_close),
      .sp_add(sn_add),
      .sp_close_shift(sn_close_shift)
  );

  // carry the window flags to the accumulator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_pilot_q <= {FLAG_LAT{1'b0}};
      sn_start_q <= {FLAG_LAT{1'b0}};
      sn_close_q <= {FLAG_LAT{1'b0}};
      for (stage = 0; stage < FLAG_LAT; stage = stage + 1) begin
        sn_shift_q[stage] <= {SHIFT_W{1'b0}};
      end
    end else begin
      sn_pilot_q <= {sn_pilot_q[FLAG_LAT-2:0], sn_add && sn_plt};
      sn_start_q <= {sn_start_q[FLAG_LAT-2:0], sn_start};
      sn_close_q <= {sn_close_q[FLAG_LAT-2:0], sn_close};
      sn_shift_q[0] <= sn_close_shift;
      for (stage = 1; stage < FLAG_LAT; stage = stage + 1) begin
        sn_shift_q[stage] <= sn_shift_q[stage-1];
      end
    end
  end

  // register the pilot lane
  always @(posedge clk) begin
    sn_xi_s1 <= sn_xi;
    sn_xq_s1 <= sn_xq;
    sn_yi_s1 <= sn_yi;
    sn_yq_s1 <= sn_yq;
    sn_ref_x_s1 <= sn_ref_x;
    sn_ref_y_s1 <= sn_ref_y;
    sn_format_s1 <= sn_format;
  end

  // subtract the corner reference
  always @(posedge clk) begin
    sn_err_xi_s2 <= corner_error(sn_xi_s1, sn_ref_x_s1[0], sn_format_s1);
    sn_err_xq_s2 <= corner_error(sn_xq_s1, sn_ref_x_s1[1], sn_format_s1);
    sn_err_yi_s2 <= corner_error(sn_yi_s1, sn_ref_y_s1[0], sn_format_s1);
    sn_err_yq_s2 <= corner_error(sn_yq_s1, sn_ref_y_s1[1], sn_format_s1);
  end

  // square each dimension
  assign sn_prod_xi = sn_err_xi_s2 * sn_err_xi_s2;
  assign sn_prod_xq = sn_err_xq_s2 * sn_err_xq_s2;
  assign sn_prod_yi = sn_err_yi_s2 * sn_err_yi_s2;
  assign sn_prod_yq = sn_err_yq_s2 * sn_err_yq_s2;

  // An error of at most 3,020 squares to less than 2^24.
  wire sn_square_unused = ^{
    sn_prod_xi[2*ERR_W-1:SQ_W],
    sn_prod_xq[2*ERR_W-1:SQ_W],
    sn_prod_yi[2*ERR_W-1:SQ_W],
    sn_prod_yq[2*ERR_W-1:SQ_W]
  };

  always @(posedge clk) begin
    sn_sq_xi_s3 <= sn_prod_xi[SQ_W-1:0];
    sn_sq_xq_s3 <= sn_prod_xq[SQ_W-1:0];
    sn_sq_yi_s3 <= sn_prod_yi[SQ_W-1:0];
    sn_sq_yq_s3 <= sn_prod_yq[SQ_W-1:0];
  end

  // error power of the pilot
  always @(posedge clk) begin
    sn_pow_x_s4 <= {1'b0, sn_sq_xi_s3} + {1'b0, sn_sq_xq_s3};
    sn_pow_y_s4 <= {1'b0, sn_sq_yi_s3} + {1'b0, sn_sq_yq_s3};
  end

  assign sn_term_x = sn_pilot_q[FLAG_LAT-1] ? sn_pow_x_s4 : {POW_W{1'b0}};
  assign sn_term_y = sn_pilot_q[FLAG_LAT-1] ? sn_pow_y_s4 : {POW_W{1'b0}};

  // accumulate the window and hand over a closed one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_sum_x_q <= {SUM_W{1'b0}};
      sn_sum_y_q <= {SUM_W{1'b0}};
      sn_count_q <= {COUNT_W{1'b0}};
      sn_result_q <= 1'b0;
      sn_res_x_q <= {SUM_W{1'b0}};
      sn_res_y_q <= {SUM_W{1'b0}};
      sn_res_count_q <= {COUNT_W{1'b0}};
      sn_res_shift_q <= {SHIFT_W{1'b0}};
    end else begin
      sn_result_q <= sn_close_q[FLAG_LAT-1];
      if (sn_close_q[FLAG_LAT-1]) begin
        sn_res_x_q <= sn_sum_x_q;
        sn_res_y_q <= sn_sum_y_q;
        sn_res_count_q <= sn_count_q;
        sn_res_shift_q <= sn_shift_q[FLAG_LAT-1];
      end
      if (sn_start_q[FLAG_LAT-1]) begin
        sn_sum_x_q <= {{(SUM_W - POW_W) {1'b0}}, sn_term_x};
        sn_sum_y_q <= {{(SUM_W - POW_W) {1'b0}}, sn_term_y};
        sn_count_q <= {{(COUNT_W - 1) {1'b0}}, sn_pilot_q[FLAG_LAT-1]};
      end else if (sn_pilot_q[FLAG_LAT-1]) begin
        sn_sum_x_q <= sn_sum_x_q + {{(SUM_W - POW_W) {1'b0}}, sn_term_x};
        sn_sum_y_q <= sn_sum_y_q + {{(SUM_W - POW_W) {1'b0}}, sn_term_y};
        sn_count_q <= sn_count_q + 1'b1;
      end
    end
  end

  // check the pilot count and multiply by 257
  assign sn_expected = PILOTS[COUNT_W-1:0] << sn_res_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_scaled_valid_q <= 1'b0;
      sn_scaled_x_q <= {SCALED_W{1'b0}};
      sn_scaled_y_q <= {SCALED_W{1'b0}};
      sn_scaled_shift_q <= {SHIFT_W{1'b0}};
      sn_drops <= 8'd0;
    end else begin
      sn_scaled_valid_q <= sn_result_q && (sn_res_count_q == sn_expected);
      if (sn_result_q && (sn_res_count_q != sn_expected)) begin
        sn_drops <= sn_drops + 8'd1;
      end
      if (sn_result_q) begin
        sn_scaled_x_q <= {sn_res_x_q, 8'd0} + {8'd0, sn_res_x_q};
        sn_scaled_y_q <= {sn_res_y_q, 8'd0} + {8'd0, sn_res_y_q};
        sn_scaled_shift_q <= sn_res_shift_q;
      end
    end
  end

  // divide by 2^(16 + s) and limit to the register width
  assign sn_mean_x_full = sn_scaled_x_q >> (DIV_SHIFT + sn_scaled_shift_q);
  assign sn_mean_y_full = sn_scaled_y_q >> (DIV_SHIFT + sn_scaled_shift_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_mean_valid_q <= 1'b0;
      sn_mean_x_q <= {MSE_W{1'b0}};
      sn_mean_y_q <= {MSE_W{1'b0}};
    end else begin
      sn_mean_valid_q <= sn_scaled_valid_q;
      if (sn_scaled_valid_q) begin
        sn_mean_x_q <= (|(sn_mean_x_full >> MSE_W)) ? {MSE_W{1'b1}} : sn_mean_x_full[MSE_W-1:0];
        sn_mean_y_q <= (|(sn_mean_y_full >> MSE_W)) ? {MSE_W{1'b1}} : sn_mean_y_full[MSE_W-1:0];
      end
    end
  end

  // SNR as 2^28 / M
  zm_recip #(
      .IN_W (MSE_W),
      .OUT_W(ZM_MON_SNR_W),
      .FRAC (SNR_FRAC)
  ) u_recip_x (
      .clk(clk),
      .rst_n(rst_n),
      .rc_start(sn_mean_valid_q),
      .rc_din(sn_mean_x_q),
      .rc_busy(sn_rc_busy_x),
      .rc_done(sn_rc_done_x),
      .rc_dout(sn_rc_snr_x)
  );

  zm_recip #(
      .IN_W (MSE_W),
      .OUT_W(ZM_MON_SNR_W),
      .FRAC (SNR_FRAC)
  ) u_recip_y (
      .clk(clk),
      .rst_n(rst_n),
      .rc_start(sn_mean_valid_q),
      .rc_din(sn_mean_y_q),
      .rc_busy(sn_rc_busy_y),
      .rc_done(sn_rc_done_y),
      .rc_dout(sn_rc_snr_y)
  );

  // EVM as sqrt(M * 2^12)
  zm_mon_sqrt #(
      .RAD_W(RAD_W),
      .OUT_W(ZM_MON_EVM_W)
  ) u_sqrt_x (
      .clk(clk),
      .rst_n(rst_n),
      .sq_start(sn_mean_valid_q),
      .sq_din({{(RAD_W - MSE_W - EVM_SCALE) {1'b0}}, sn_mean_x_q, {EVM_SCALE{1'b0}}}),
      .sq_busy(sn_sq_busy_x),
      .sq_done(sn_sq_done_x),
      .sq_dout(sn_sq_evm_x)
  );

  zm_mon_sqrt #(
      .RAD_W(RAD_W),
      .OUT_W(ZM_MON_EVM_W)
  ) u_sqrt_y (
      .clk(clk),
      .rst_n(rst_n),
      .sq_start(sn_mean_valid_q),
      .sq_din({{(RAD_W - MSE_W - EVM_SCALE) {1'b0}}, sn_mean_y_q, {EVM_SCALE{1'b0}}}),
      .sq_busy(sn_sq_busy_y),
      .sq_done(sn_sq_done_y),
      .sq_dout(sn_sq_evm_y)
  );

  // Both reciprocals and both roots take the same number of clocks, so the
  // X reciprocal finishing marks the whole window as done.
  wire sn_status_unused = sn_rc_busy_x | sn_rc_busy_y | sn_rc_done_y | sn_sq_busy_x |
      sn_sq_busy_y | sn_sq_done_x | sn_sq_done_y;

  // publish every result of the window in one clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_snr_x  <= {ZM_MON_SNR_W{1'b0}};
      sn_snr_y  <= {ZM_MON_SNR_W{1'b0}};
      sn_evm_x  <= {ZM_MON_EVM_W{1'b0}};
      sn_evm_y  <= {ZM_MON_EVM_W{1'b0}};
      sn_mse_x  <= {MSE_W{1'b0}};
      sn_mse_y  <= {MSE_W{1'b0}};
      sn_blocks <= 8'd0;
    end else if (sn_rc_done_x) begin
      sn_snr_x  <= sn_rc_snr_x;
      sn_snr_y  <= sn_rc_snr_y;
      sn_evm_x  <= sn_sq_evm_x;
      sn_evm_y  <= sn_sq_evm_y;
      sn_mse_x  <= sn_mean_x_q;
      sn_mse_y  <= sn_mean_y_q;
      sn_blocks <= sn_blocks + 8'd1;
    end
  end

  function automatic signed [ERR_W-1:0] corner_error;
    input [11:0] value;
    input negative;
    input format;
    reg signed [ERR_W-1:0] corner;
    begin
      corner = (format == ZM_FMT_16QAM) ? QAM_CORNER : QPSK_CORNER;
      corner_error = {value[11], value} - (negative ? -corner : corner);
    end
  endfunction

endmodule

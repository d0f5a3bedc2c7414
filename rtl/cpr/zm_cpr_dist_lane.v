// Distance of one rotated symbol

module zm_cpr_dist_lane (
    input  wire        clk,
    input  wire [11:0] ds_rot_i,
    input  wire [11:0] ds_rot_q,
    input  wire        ds_format,
    output reg  [14:0] ds_dist
);

  `include "zm_regs.vh"

  localparam SW = 12;
  localparam ERR_W = SW + 1;
  localparam Q_W = 7;
  localparam Q_SHIFT = 3;
  localparam signed [ERR_W-1:0] QAM_INNER = 324;
  localparam signed [ERR_W-1:0] QAM_OUTER = 972;
  localparam signed [ERR_W-1:0] QAM_SPLIT = 648;
  localparam signed [ERR_W-1:0] QPSK_LEVEL = 724;
  localparam [ERR_W-1:0] ERR_CLAMP = 1023;

  reg signed [ERR_W-1:0] ds_err_i;
  reg signed [ERR_W-1:0] ds_err_q;
  reg [ERR_W-1:0] ds_abs_i;
  reg [ERR_W-1:0] ds_abs_q;
  reg [Q_W-1:0] ds_mag_i_s4;
  reg [Q_W-1:0] ds_mag_q_s4;
  reg [2*Q_W-1:0] ds_sq_i_s5;
  reg [2*Q_W-1:0] ds_sq_q_s5;

  // slice to the nearest level
  always @(*) begin
    ds_err_i = slice_error(ds_rot_i, ds_format);
    ds_err_q = slice_error(ds_rot_q, ds_format);
    ds_abs_i = ds_err_i[ERR_W-1] ? -ds_err_i : ds_err_i;
    ds_abs_q = ds_err_q[ERR_W-1] ? -ds_err_q : ds_err_q;
  end

  // clamp and quantize the error
  always @(posedge clk) begin
    ds_mag_i_s4 <= (ds_abs_i > ERR_CLAMP) ? {Q_W{1'b1}} : ds_abs_i[Q_SHIFT+:Q_W];
    ds_mag_q_s4 <= (ds_abs_q > ERR_CLAMP) ? {Q_W{1'b1}} : ds_abs_q[Q_SHIFT+:Q_W];
  end

  // square each dimension
  always @(posedge clk) begin
    ds_sq_i_s5 <= ds_mag_i_s4 * ds_mag_i_s4;
    ds_sq_q_s5 <= ds_mag_q_s4 * ds_mag_q_s4;
  end

  // add the dimensions
  always @(posedge clk) begin
    ds_dist <= {1'b0, ds_sq_i_s5} + {1'b0, ds_sq_q_s5};
  end

  function automatic signed [ERR_W-1:0] slice_error;
    input signed [SW-1:0] value;
    input format;
    reg signed [ERR_W-1:0] wide;
    reg signed [ERR_W-1:0] level;
    begin
      wide = {value[SW-1], value};
      if (format == ZM_FMT_16QAM) begin
        if (wide >= QAM_SPLIT) begin
          level = QAM_OUTER;
        end else if (wide >= 0) begin
          level = QAM_INNER;
        end else if (wide > -QAM_SPLIT) begin
          level = -QAM_INNER;
        end else begin
          level = -QAM_OUTER;
        end
      end else begin
        level = (wide >= 0) ? QPSK_LEVEL : -QPSK_LEVEL;
      end
      slice_error = wide - level;
    end
  endfunction

endmodule

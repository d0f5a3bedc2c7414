// Test-phase distances

module zm_cpr_dist #(
    parameter P = 8,
    parameter NPHASES = 32
) (
    input  wire                    clk,
    input  wire [        P*12-1:0] ds_i,
    input  wire [        P*12-1:0] ds_q,
    input  wire                    ds_format,
    output wire [P*NPHASES*15-1:0] ds_dist
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam DIST_W = 15;
  localparam ERR_W = ZM_SW + 1;
  localparam Q_W = 7;
  localparam Q_SHIFT = 3;
  localparam PHASE_STEP = 256 / NPHASES;
  localparam signed [ERR_W-1:0] QAM_INNER = 324;
  localparam signed [ERR_W-1:0] QAM_OUTER = 972;
  localparam signed [ERR_W-1:0] QAM_SPLIT = 648;
  localparam signed [ERR_W-1:0] QPSK_LEVEL = 724;
  localparam [ERR_W-1:0] ERR_CLAMP = 1023;

  reg [ZM_CMUL_LAT-1:0] ds_format_q;

  // follow the format through the multiplier
  always @(posedge clk) begin
    ds_format_q <= {ds_format_q[ZM_CMUL_LAT-2:0], ds_format};
  end

  genvar phase;
  genvar lane;
  generate
    for (phase = 0; phase < NPHASES; phase = phase + 1) begin : g_phase
      localparam integer TEST_PHASE = phase * PHASE_STEP;
      wire [ZM_SC_W-1:0] ds_cos;
      wire [ZM_SC_W-1:0] ds_sin;
      wire [ZM_SC_W-1:0] ds_minus_sin;

      // constant table entry of this test phase
      zm_sincos u_sincos (
          .clk(clk),
          .sc_phase(TEST_PHASE[ZM_PHASE_W-1:0]),
          .sc_cos(ds_cos),
          .sc_sin(ds_sin)
      );

      assign ds_minus_sin = ~ds_sin + 1'b1;

      for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
        wire signed [ZM_SW-1:0] ds_rot_i;
        wire signed [ZM_SW-1:0] ds_rot_q;
        reg [Q_W-1:0] ds_mag_i_s4;
        reg [Q_W-1:0] ds_mag_q_s4;
        reg [2*Q_W-1:0] ds_sq_i_s5;
        reg [2*Q_W-1:0] ds_sq_q_s5;
        reg [DIST_W-1:0] ds_dist_s6;
        reg signed [ERR_W-1:0] ds_err_i;
        reg signed [ERR_W-1:0] ds_err_q;
        reg [ERR_W-1:0] ds_abs_i;
        reg [ERR_W-1:0] ds_abs_q;

        // remove the test phase
        zm_cmul #(
            .A_W  (ZM_SW),
            .B_W  (ZM_SC_W),
            .OUT_W(ZM_SW),
            .SHIFT(11)
        ) u_rot (
            .clk (clk),
            .a_re(ds_i[lane*ZM_SW+:ZM_SW]),
            .a_im(ds_q[lane*ZM_SW+:ZM_SW]),
            .b_re(ds_cos),
            .b_im(ds_minus_sin),
            .p_re(ds_rot_i),
            .p_im(ds_rot_q)
        );

        // slice to the nearest level
        always @(*) begin
          ds_err_i = slice_error(ds_rot_i, ds_format_q[ZM_CMUL_LAT-1]);
          ds_err_q = slice_error(ds_rot_q, ds_format_q[ZM_CMUL_LAT-1]);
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
          ds_dist_s6 <= {1'b0, ds_sq_i_s5} + {1'b0, ds_sq_q_s5};
        end

        assign ds_dist[(lane*NPHASES+phase)*DIST_W+:DIST_W] = ds_dist_s6;
      end
    end
  endgenerate

  function automatic signed [ERR_W-1:0] slice_error;
    input signed [ZM_SW-1:0] value;
    input format;
    reg signed [ERR_W-1:0] wide;
    reg signed [ERR_W-1:0] level;
    begin
      wide = {value[ZM_SW-1], value};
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

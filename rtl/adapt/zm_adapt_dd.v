// Decision-directed error

module zm_adapt_dd #(
    parameter NADAPT = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                 dd_fo_valid,
    input wire [NADAPT*10-1:0] dd_fo_phase,

    input wire                 dd_valid,
    input wire                 dd_qam,
    input wire                 dd_plt,
    input wire                 dd_ref_en,
    input wire [          1:0] dd_ref_x,
    input wire [          1:0] dd_ref_y,
    input wire [NADAPT*12-1:0] dd_xi,
    input wire [NADAPT*12-1:0] dd_xq,
    input wire [NADAPT*12-1:0] dd_yi,
    input wire [NADAPT*12-1:0] dd_yq,
    input wire [NADAPT*10-1:0] dd_phase_x,
    input wire [NADAPT*10-1:0] dd_phase_y,

    output wire                 dd_err_valid,
    output wire [NADAPT*12-1:0] dd_ex_re,
    output wire [NADAPT*12-1:0] dd_ex_im,
    output wire [NADAPT*12-1:0] dd_ey_re,
    output wire [NADAPT*12-1:0] dd_ey_im
);

  localparam SW = 12;
  localparam PH_W = 10;
  localparam DEPTH = 32;
  localparam PTR_W = 5;
  localparam LAT = 1 + 2 + 3;

  // decision levels
  localparam signed [SW-1:0] QPSK_LEVEL = 724;
  localparam signed [SW-1:0] QAM_OUTER = 972;
  localparam signed [SW-1:0] QAM_INNER = 324;
  localparam signed [SW-1:0] QAM_SPLIT = 648;

  reg [PTR_W-1:0] dd_wr_ptr_q;
  reg [PTR_W-1:0] dd_rd_ptr_q;
  reg [LAT-1:0] dd_valid_q;

  wire [NADAPT*PH_W-1:0] dd_nco_d1;

  // NCO phases of the foe beats still inside cpr
  // Each lane has its own array, so that none passes the 4,096 bits that
  // synthesis keeps in flops (5,120 for one array at P=64).
  genvar fifo_lane;
  generate
    for (fifo_lane = 0; fifo_lane < NADAPT; fifo_lane = fifo_lane + 1) begin : g_fifo
      reg [PH_W-1:0] dd_fifo_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (dd_fo_valid) begin
          dd_fifo_q[dd_wr_ptr_q] <= dd_fo_phase[fifo_lane*PH_W+:PH_W];
        end
      end

      assign dd_nco_d1[fifo_lane*PH_W+:PH_W] = dd_fifo_q[dd_rd_ptr_q];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_wr_ptr_q <= {PTR_W{1'b0}};
      dd_rd_ptr_q <= {PTR_W{1'b0}};
      dd_valid_q  <= {LAT{1'b0}};
    end else begin
      if (dd_fo_valid) begin
        dd_wr_ptr_q <= dd_wr_ptr_q + 1'b1;
      end
      if (dd_valid) begin
        dd_rd_ptr_q <= dd_rd_ptr_q + 1'b1;
      end
      dd_valid_q <= {dd_valid_q[LAT-2:0], dd_valid};
    end
  end

  assign dd_err_valid = dd_valid_q[LAT-1];

  genvar lane;
  genvar pol;
  generate
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
      wire dd_pilot = dd_plt && dd_ref_en && lane == 0;
      for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
        wire signed [SW-1:0] dd_zi = (pol == 0) ? dd_xi[lane*SW+:SW] : dd_yi[lane*SW+:SW];
        wire signed [SW-1:0] dd_zq = (pol == 0) ? dd_xq[lane*SW+:SW] : dd_yq[lane*SW+:SW];
        wire [1:0] dd_signs = (pol == 0) ? dd_ref_x : dd_ref_y;
        wire [PH_W-1:0] dd_cpr_phase;
        wire signed [SW-1:0] dd_target_i;
        wire signed [SW-1:0] dd_target_q;

        assign dd_cpr_phase = (pol == 0) ? dd_phase_x[lane*PH_W+:PH_W] : dd_phase_y[lane*PH_W+:PH_W];

        // Take the pilot reference or the nearest decision. Training lanes
        // are decided like data, because the training check judges them
        // only after they have left this stage.
        assign dd_target_i = dd_pilot ? reference(dd_signs[0], dd_qam) : decide(dd_zi, dd_qam);
        assign dd_target_q = dd_pilot ? reference(dd_signs[1], dd_qam) : decide(dd_zq, dd_qam);

        reg signed [SW-1:0] dd_err_i_d1;
        reg signed [SW-1:0] dd_err_q_d1;
        reg [PH_W-1:0] dd_theta_d1;
        wire signed [SW-1:0] dd_err_i_d3;
        wire signed [SW-1:0] dd_err_q_d3;
        wire [11:0] dd_cos_d3;
        wire [11:0] dd_sin_d3;

        // error against the target and the total phase
        always @(posedge clk) begin
          dd_err_i_d1 <= sat12({dd_target_i[SW-1], dd_target_i} - {dd_zi[SW-1], dd_zi});
          dd_err_q_d1 <= sat12({dd_target_q[SW-1], dd_target_q} - {dd_zq[SW-1], dd_zq});
          dd_theta_d1 <= dd_nco_d1[lane*PH_W+:PH_W] + dd_cpr_phase;
        end

        zm_sincos u_sincos (
            .clk     (clk),
            .sc_phase(dd_theta_d1),
            .sc_cos  (dd_cos_d3),
            .sc_sin  (dd_sin_d3)
        );

        zm_delay #(
            .WIDTH(2 * SW),
            .DEPTH(2)
        ) u_err_delay (
            .clk   (clk),
            .dl_in ({dd_err_q_d1, dd_err_i_d1}),
            .dl_out({dd_err_q_d3, dd_err_i_d3})
        );

        // rotate back into the mimo output domain
        wire [SW-1:0] dd_back_re_d6;
        wire [SW-1:0] dd_back_im_d6;
        zm_cmul #(
            .A_W  (SW),
            .B_W  (12),
            .OUT_W(SW),
            .SHIFT(11)
        ) u_back (
            .clk (clk),
            .a_re(dd_err_i_d3),
            .a_im(dd_err_q_d3),
            .b_re(dd_cos_d3),
            .b_im(dd_sin_d3),
            .p_re(dd_back_re_d6),
            .p_im(dd_back_im_d6)
        );

        if (pol == 0) begin : g_x
          assign dd_ex_re[lane*SW+:SW] = dd_back_re_d6;
          assign dd_ex_im[lane*SW+:SW] = dd_back_im_d6;
        end else begin : g_y
          assign dd_ey_re[lane*SW+:SW] = dd_back_re_d6;
          assign dd_ey_im[lane*SW+:SW] = dd_back_im_d6;
        end
      end
    end
  endgenerate

  function signed [SW-1:0] reference;
    input negative;
    input qam;
    reg signed [SW-1:0] level;
    begin
      level = qam ? QAM_OUTER : QPSK_LEVEL;
      reference = negative ? -level : level;
    end
  endfunction

  function signed [SW-1:0] decide;
    input signed [SW-1:0] value;
    input qam;
    begin
      if (!qam) begin
        decide = value[SW-1] ? -QPSK_LEVEL : QPSK_LEVEL;
      end else if (value >= QAM_SPLIT) begin
        decide = QAM_OUTER;
      end else if (!value[SW-1]) begin
        decide = QAM_INNER;
      end else if (value >= -QAM_SPLIT) begin
        decide = -QAM_INNER;
      end else begin
        decide = -QAM_OUTER;
      end
    end
  endfunction

  function signed [SW-1:0] sat12;
    input signed [SW:0] value;
    begin
      if (value > 2047) begin
        sat12 = 12'sd2047;
      end else if (value < -2048) begin
        sat12 = -12'sd2048;
      end else begin
        sat12 = value[SW-1:0];
      end
    end
  endfunction

endmodule

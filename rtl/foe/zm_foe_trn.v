// Training residual estimator

module zm_foe_trn #(
    parameter P = 64
) (
    clk,
    rst_n,
    tn_clear,
    tn_valid,
    tn_xi,
    tn_xq,
    tn_yi,
    tn_yq,
    tn_tag,
    tn_seq,
    tn_enable,
    tn_done,
    tn_step,
    tn_slot
);

  `include "zm_params.vh"
  `include "zm_foe_defs.vh"

  localparam BEAT_W = $clog2(ZM_BEATS_SF);
  localparam TRN_BEATS = ZM_TRN_LEN / P;
  localparam TRN_LAST = TRN_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_TRN_BEAT = TRN_LAST[BEAT_W-1:0];
  localparam SUM_LAT = 3;
  localparam FLAG_LAT = SUM_LAT + 4;
  localparam LANE_BITS = $clog2(P);
  localparam TRN_IDX_W = 7;
  localparam [TRN_IDX_W-1:0] LANES = P[TRN_IDX_W-1:0];
  localparam LAG_W = $clog2(ZM_FOE_LAG);
  localparam COMBINE_W = ZM_FOE_ANG_W + LAG_W + 2;
  localparam FINE_SHIFT = ZM_FOE_ANG_TO_PH - LAG_W;
  localparam [COMBINE_W-1:0] HALF_ANGLE = 1 << (ZM_FOE_ANG_W - 1);
  localparam SUM_MAG_W = ZM_FOE_SUM_W + 1;
  localparam GATE_W = SUM_MAG_W + ZM_FOE_THRESH_W;

  input wire clk;
  input wire rst_n;
  input wire tn_clear;
  input wire tn_valid;
  input wire [ZM_SYM_BUS-1:0] tn_xi;
  input wire [ZM_SYM_BUS-1:0] tn_xq;
  input wire [ZM_SYM_BUS-1:0] tn_yi;
  input wire [ZM_SYM_BUS-1:0] tn_yq;
  input wire [ZM_TAG_W-1:0] tn_tag;
  input wire [ZM_FOE_SLOT_W-1:0] tn_seq;
  input wire tn_enable;
  output reg tn_done;
  output reg [ZM_FOE_PH_W-1:0] tn_step;
  output reg [ZM_FOE_SLOT_W-1:0] tn_slot;

  wire tn_trn;
  wire tn_sof;
  wire [BEAT_W-1:0] tn_beat;
  wire tn_take;
  reg tn_open;
  reg [BEAT_W-1:0] tn_expect;

  // derotated training symbols
  wire [ZM_SW-1:0] tn_rot_i[0:1][0:P-1];
  wire [ZM_SW-1:0] tn_rot_q[0:1][0:P-1];
  reg [ZM_FOE_Q_W-1:0] tn_qi_t1[0:1][0:P-1];
  reg [ZM_FOE_Q_W-1:0] tn_qq_t1[0:1][0:P-1];
  reg [TRN_IDX_W-1:0] tn_base_t1;
  reg tn_first_t1;
  reg tn_take_t1;

  // partners at lag 1 and at the long lag
  reg [ZM_FOE_Q_W-1:0] tn_last_qi[0:1];
  reg [ZM_FOE_Q_W-1:0] tn_last_qq[0:1];
  reg [ZM_FOE_Q_W-1:0] tn_near_qi[0:1][0:P-1];
  reg [ZM_FOE_Q_W-1:0] tn_near_qq[0:1][0:P-1];
  reg [ZM_FOE_Q_W-1:0] tn_early_qi[0:1][0:ZM_FOE_LAG-1];
  reg [ZM_FOE_Q_W-1:0] tn_early_qq[0:1][0:ZM_FOE_LAG-1];
  reg [ZM_FOE_Q_W-1:0] tn_far_qi[0:1][0:P-1];
  reg [ZM_FOE_Q_W-1:0] tn_far_qq[0:1][0:P-1];
  reg [TRN_IDX_W-1:0] tn_index;
  reg [TRN_IDX_W-1:0] tn_store_lane[0:ZM_FOE_LAG-1];

  // differentials and beat sums, lag 1 first
  wire [64*ZM_FOE_D_W-1:0] tn_d_re_t3[0:1][0:1];
  wire [64*ZM_FOE_D_W-1:0] tn_d_im_t3[0:1][0:1];
  wire [ZM_FOE_SUM_W-1:0] tn_beat_re[0:1][0:1];
  wire [ZM_FOE_SUM_W-1:0] tn_beat_im[0:1][0:1];

  // lag-1 magnitudes and their beat sums
  wire [64*ZM_FOE_D_W-1:0] tn_mag_t4[0:1];
  wire [ZM_FOE_SUM_W-1:0] tn_beat_mag[0:1];

  reg [FLAG_LAT-1:0] tn_take_pipe;
  reg [FLAG_LAT-1:0] tn_first_pipe;
  reg [FLAG_LAT-1:0] tn_close_pipe;
  reg [ZM_FOE_SLOT_W-1:0] tn_seq_pipe[0:FLAG_LAT-1];
  reg [FLAG_LAT-1:0] tn_enable_pipe;

  reg [ZM_FOE_SUM_W-1:0] tn_acc_re[0:1];
  reg [ZM_FOE_SUM_W-1:0] tn_acc_im[0:1];
  reg [ZM_FOE_SUM_W-1:0] tn_energy;

  // coherence of the closed lag-1 sum
  reg [ZM_FOE_SUM_W-1:0] tn_abs_re_g1;
  reg [ZM_FOE_SUM_W-1:0] tn_abs_im_g1;
  wire [ZM_FOE_SUM_W-1:0] tn_larger_g1;
  wire [ZM_FOE_SUM_W-2:0] tn_half_g1;
  reg [SUM_MAG_W-1:0] tn_mag_g2;
  reg [ZM_FOE_SUM_W-1:0] tn_energy_g2;
  wire [GATE_W-1:0] tn_coherent;
  wire [GATE_W-1:0] tn_spread_limit;
  wire tn_pass;
  wire [ZM_FOE_ANG_W-1:0] tn_ang[0:1];
  reg [ZM_FOE_AT_LAT-1:0] tn_eval_pipe;
  reg [ZM_FOE_SLOT_W-1:0] tn_slot_pipe[0:ZM_FOE_AT_LAT-1];

  // lag-1 angle picks the turn count of the long-lag angle
  wire [COMBINE_W-1:0] tn_spread;
  wire [ZM_FOE_ANG_TO_PH-1:0] tn_turns;
  wire [ZM_FOE_PH_W-1:0] tn_fine;

  integer pol;
  integer lag;
  integer lane;
  integer stage;
  integer index;

  // quadrant of a reference symbol from its sign bits
  function [1:0] quadrant;
    input [1:0] signs;
    begin
      quadrant = {signs[1], signs[1] ^ signs[0]};
    end
  endfunction

  assign tn_trn = tn_tag[ZM_TAG_TRN];
  assign tn_sof = tn_tag[ZM_TAG_SOF];
  assign tn_beat = tn_tag[ZM_TAG_BEAT+:BEAT_W];
  assign tn_take = tn_valid && tn_trn && ((tn_sof && tn_beat == {BEAT_W{1'b0}}) ||
                                           (tn_open && tn_beat == tn_expect));

  // follow the training beats of one superframe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_open   <= 1'b0;
      tn_expect <= {BEAT_W{1'b0}};
    end else if (tn_clear) begin
      tn_open   <= 1'b0;
      tn_expect <= {BEAT_W{1'b0}};
    end else if (tn_valid) begin
      tn_open   <= tn_take && tn_beat != LAST_TRN_BEAT;
      tn_expect <= tn_beat + 1'b1;
    end
  end

  // remove the reference of every training symbol
  genvar gl;
  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_lane
      zm_foe_quarter u_rot_x (
          .qt_in_i (tn_xi[gl*ZM_SW+:ZM_SW]),
          .qt_in_q (tn_xq[gl*ZM_SW+:ZM_SW]),
          .qt_turns(quadrant(tn_tag[ZM_TAG_REFX+2*gl+:2])),
          .qt_out_i(tn_rot_i[0][gl]),
          .qt_out_q(tn_rot_q[0][gl])
      );
      zm_foe_quarter u_rot_y (
          .qt_in_i (tn_yi[gl*ZM_SW+:ZM_SW]),
          .qt_in_q (tn_yq[gl*ZM_SW+:ZM_SW]),
          .qt_turns(quadrant(tn_tag[ZM_TAG_REFY+2*gl+:2])),
          .qt_out_i(tn_rot_i[1][gl]),
          .qt_out_q(tn_rot_q[1][gl])
      );
    end
  endgenerate

  // cut to eight bits
  always @(posedge clk) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        tn_qi_t1[pol][lane] <= tn_rot_i[pol][lane][ZM_SW-1-:ZM_FOE_Q_W];
        tn_qq_t1[pol][lane] <= tn_rot_q[pol][lane][ZM_SW-1-:ZM_FOE_Q_W];
      end
    end
    tn_base_t1 <= first_symbol(tn_beat[TRN_IDX_W-1:0]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_take_t1  <= 1'b0;
      tn_first_t1 <= 1'b0;
    end else begin
      tn_take_t1  <= tn_take && !tn_clear;
      tn_first_t1 <= tn_take && tn_sof;
    end
  end

  // pair each symbol with the one before it
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        if (lane == 0) begin
          tn_near_qi[pol][lane] = tn_first_t1 ? {ZM_FOE_Q_W{1'b0}} : tn_last_qi[pol];
          tn_near_qq[pol][lane] = tn_first_t1 ? {ZM_FOE_Q_W{1'b0}} : tn_last_qq[pol];
        end else begin
          tn_near_qi[pol][lane] = tn_qi_t1[pol][lane-1];
          tn_near_qq[pol][lane] = tn_qq_t1[pol][lane-1];
        end
      end
    end
  end

  // pair each symbol with the one a long lag before it
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        tn_index = tn_base_t1 + lane[TRN_IDX_W-1:0];
        tn_far_qi[pol][lane] = {ZM_FOE_Q_W{1'b0}};
        tn_far_qq[pol][lane] = {ZM_FOE_Q_W{1'b0}};
        if (lane >= ZM_FOE_LAG) begin
          tn_far_qi[pol][lane] = tn_qi_t1[pol][lane-ZM_FOE_LAG];
          tn_far_qq[pol][lane] = tn_qq_t1[pol][lane-ZM_FOE_LAG];
        end else if (tn_index >= ZM_FOE_LAG) begin
          tn_far_qi[pol][lane] = tn_early_qi[pol][tn_index[LAG_W-1:0]];
          tn_far_qq[pol][lane] = tn_early_qq[pol][tn_index[LAG_W-1:0]];
        end
      end
    end
  end

  // find the lane that carries each stored position
  always @(*) begin
    for (index = 0; index < ZM_FOE_LAG; index = index + 1) begin
      tn_store_lane[index] = index[TRN_IDX_W-1:0] - tn_base_t1;
    end
  end

  // keep the first symbols of the training
  // Each position selects its lane, so that it has one write and not one
  // compare and write per lane (4,096 at P = 64, too many for synthesis).
  always @(posedge clk) begin
    if (tn_take_t1) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (index = 0; index < ZM_FOE_LAG; index = index + 1) begin
          if (tn_store_lane[index] < LANES) begin
            tn_early_qi[pol][index] <= tn_qi_t1[pol][tn_store_lane[index][LANE_BITS-1:0]];
            tn_early_qq[pol][index] <= tn_qq_t1[pol][tn_store_lane[index][LANE_BITS-1:0]];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        tn_last_qi[pol] <= {ZM_FOE_Q_W{1'b0}};
        tn_last_qq[pol] <= {ZM_FOE_Q_W{1'b0}};
      end
    end else if (tn_take_t1) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        tn_last_qi[pol] <= tn_qi_t1[pol][P-1];
        tn_last_qq[pol] <= tn_qq_t1[pol][P-1];
      end
    end
  end

  // form the differentials of every lane
  genvar gp;
  genvar gn;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_diff_pol
      for (gn = 0; gn < P; gn = gn + 1) begin : g_diff
        zm_foe_trn_lane u_lane (
            .clk        (clk),
            .tl_qi_t1   (tn_qi_t1[gp][gn]),
            .tl_qq_t1   (tn_qq_t1[gp][gn]),
            .tl_near_qi (tn_near_qi[gp][gn]),
            .tl_near_qq (tn_near_qq[gp][gn]),
            .tl_far_qi  (tn_far_qi[gp][gn]),
            .tl_far_qq  (tn_far_qq[gp][gn]),
            .tl_d1_re_t3(tn_d_re_t3[0][gp][gn*ZM_FOE_D_W+:ZM_FOE_D_W]),
            .tl_d1_im_t3(tn_d_im_t3[0][gp][gn*ZM_FOE_D_W+:ZM_FOE_D_W]),
            .tl_dl_re_t3(tn_d_re_t3[1][gp][gn*ZM_FOE_D_W+:ZM_FOE_D_W]),
            .tl_dl_im_t3(tn_d_im_t3[1][gp][gn*ZM_FOE_D_W+:ZM_FOE_D_W]),
            .tl_mag_t4  (tn_mag_t4[gp][gn*ZM_FOE_D_W+:ZM_FOE_D_W])
        );
      end

      // Lanes above P add zero in the 64-input sums.
      if (P < 64) begin : g_pad
        assign tn_d_re_t3[0][gp][64*ZM_FOE_D_W-1:P*ZM_FOE_D_W] = {(64 - P) * ZM_FOE_D_W{1'b0}};
        assign tn_d_im_t3[0][gp][64*ZM_FOE_D_W-1:P*ZM_FOE_D_W] = {(64 - P) * ZM_FOE_D_W{1'b0}};
        assign tn_d_re_t3[1][gp][64*ZM_FOE_D_W-1:P*ZM_FOE_D_W] = {(64 - P) * ZM_FOE_D_W{1'b0}};
        assign tn_d_im_t3[1][gp][64*ZM_FOE_D_W-1:P*ZM_FOE_D_W] = {(64 - P) * ZM_FOE_D_W{1'b0}};
        assign tn_mag_t4[gp][64*ZM_FOE_D_W-1:P*ZM_FOE_D_W] = {(64 - P) * ZM_FOE_D_W{1'b0}};
      end
    end
  endgenerate

  // sum each beat per lag and polarization
  genvar gg;
  generate
    for (gg = 0; gg < 2; gg = gg + 1) begin : g_lag
      for (gp = 0; gp < 2; gp = gp + 1) begin : g_pol
        zm_foe_sum #(
            .IN_W (ZM_FOE_D_W),
            .OUT_W(ZM_FOE_SUM_W)
        ) u_sum_re (
            .clk(clk),
            .sum_in(tn_d_re_t3[gg][gp]),
            .sum_out(tn_beat_re[gg][gp])
        );
        zm_foe_sum #(
            .IN_W (ZM_FOE_D_W),
            .OUT_W(ZM_FOE_SUM_W)
        ) u_sum_im (
            .clk(clk),
            .sum_in(tn_d_im_t3[gg][gp]),
            .sum_out(tn_beat_im[gg][gp])
        );
      end
    end

    for (gp = 0; gp < 2; gp = gp + 1) begin : g_mag
      zm_foe_sum #(
          .IN_W (ZM_FOE_D_W),
          .OUT_W(ZM_FOE_SUM_W)
      ) u_sum_mag (
          .clk(clk),
          .sum_in(tn_mag_t4[gp]),
          .sum_out(tn_beat_mag[gp])
      );
    end
  endgenerate

  // carry the beat flags beside the sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_take_pipe   <= {FLAG_LAT{1'b0}};
      tn_first_pipe  <= {FLAG_LAT{1'b0}};
      tn_close_pipe  <= {FLAG_LAT{1'b0}};
      tn_enable_pipe <= {FLAG_LAT{1'b0}};
    end else if (tn_clear) begin
      tn_take_pipe   <= {FLAG_LAT{1'b0}};
      tn_first_pipe  <= {FLAG_LAT{1'b0}};
      tn_close_pipe  <= {FLAG_LAT{1'b0}};
      tn_enable_pipe <= {FLAG_LAT{1'b0}};
    end else begin
      tn_take_pipe   <= {tn_take_pipe[FLAG_LAT-2:0], tn_take};
      tn_first_pipe  <= {tn_first_pipe[FLAG_LAT-2:0], tn_take && tn_sof};
      tn_close_pipe  <= {tn_close_pipe[FLAG_LAT-2:0], tn_take && tn_beat == LAST_TRN_BEAT};
      tn_enable_pipe <= {tn_enable_pipe[FLAG_LAT-2:0], tn_enable};
    end
  end

  always @(posedge clk) begin
    tn_seq_pipe[0] <= tn_seq;
    for (stage = 1; stage < FLAG_LAT; stage = stage + 1) begin
      tn_seq_pipe[stage] <= tn_seq_pipe[stage-1];
    end
  end

  // accumulate over the training beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lag = 0; lag < 2; lag = lag + 1) begin
        tn_acc_re[lag] <= {ZM_FOE_SUM_W{1'b0}};
        tn_acc_im[lag] <= {ZM_FOE_SUM_W{1'b0}};
      end
    end else if (tn_take_pipe[FLAG_LAT-2]) begin
      for (lag = 0; lag < 2; lag = lag + 1) begin
        tn_acc_re[lag] <= (tn_first_pipe[FLAG_LAT-2] ? {ZM_FOE_SUM_W{1'b0}} : tn_acc_re[lag]) +
            tn_beat_re[lag][0] + tn_beat_re[lag][1];
        tn_acc_im[lag] <= (tn_first_pipe[FLAG_LAT-2] ? {ZM_FOE_SUM_W{1'b0}} : tn_acc_im[lag]) +
            tn_beat_im[lag][0] + tn_beat_im[lag][1];
      end
    end
  end

  // The magnitudes come out of their tree one clock after the sums.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_energy <= {ZM_FOE_SUM_W{1'b0}};
    end else if (tn_take_pipe[FLAG_LAT-1]) begin
      tn_energy <= (tn_first_pipe[FLAG_LAT-1] ? {ZM_FOE_SUM_W{1'b0}} : tn_energy) +
          tn_beat_mag[0] + tn_beat_mag[1];
    end
  end

  // compare the lag-1 sum with the sum of its magnitudes
  assign tn_larger_g1 = (tn_abs_re_g1 >= tn_abs_im_g1) ? tn_abs_re_g1 : tn_abs_im_g1;
  assign tn_half_g1 = (tn_abs_re_g1 >= tn_abs_im_g1) ? tn_abs_im_g1[ZM_FOE_SUM_W-1:1] :
      tn_abs_re_g1[ZM_FOE_SUM_W-1:1];

  always @(posedge clk) begin
    tn_abs_re_g1 <= magnitude_sum(tn_acc_re[0]);
    tn_abs_im_g1 <= magnitude_sum(tn_acc_im[0]);
    tn_mag_g2 <= {1'b0, tn_larger_g1} + {2'b00, tn_half_g1};
    tn_energy_g2 <= tn_energy;
  end

  assign tn_coherent = {tn_mag_g2, {ZM_FOE_THRESH_W{1'b0}}};
  assign tn_spread_limit = {{(GATE_W - ZM_FOE_SUM_W) {1'b0}}, tn_energy_g2} *
      {{(GATE_W - ZM_FOE_THRESH_W) {1'b0}}, ZM_FOE_TRN_THRESH};
  assign tn_pass = tn_coherent > tn_spread_limit;

  // take the angles of both closed sums
  genvar ga;
  generate
    for (ga = 0; ga < 2; ga = ga + 1) begin : g_atan
      zm_foe_atan u_atan (
          .clk(clk),
          .at_x(tn_acc_re[ga]),
          .at_y(tn_acc_im[ga]),
          .at_angle(tn_ang[ga])
      );
    end
  endgenerate

  // drop an incoherent training two clocks into the angle pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_eval_pipe <= {ZM_FOE_AT_LAT{1'b0}};
    end else if (tn_clear) begin
      tn_eval_pipe <= {ZM_FOE_AT_LAT{1'b0}};
    end else begin
      tn_eval_pipe <= {
        tn_eval_pipe[ZM_FOE_AT_LAT-2:2],
        tn_eval_pipe[1] && tn_pass,
        tn_eval_pipe[0],
        tn_close_pipe[FLAG_LAT-1] && tn_enable_pipe[FLAG_LAT-1]
      };
    end
  end

  always @(posedge clk) begin
    tn_slot_pipe[0] <= tn_seq_pipe[FLAG_LAT-1];
    for (stage = 1; stage < ZM_FOE_AT_LAT; stage = stage + 1) begin
      tn_slot_pipe[stage] <= tn_slot_pipe[stage-1];
    end
  end

  // unwrap the long-lag angle with the lag-1 angle
  assign tn_spread = {{(COMBINE_W - ZM_FOE_ANG_W - LAG_W) {tn_ang[0][ZM_FOE_ANG_W-1]}}, tn_ang[0], {LAG_W{1'b0}}} -
      {{(COMBINE_W - ZM_FOE_ANG_W) {tn_ang[1][ZM_FOE_ANG_W-1]}}, tn_ang[1]} + HALF_ANGLE;
  assign tn_turns = {
    {(ZM_FOE_ANG_TO_PH - COMBINE_W + ZM_FOE_ANG_W) {tn_spread[COMBINE_W-1]}},
    tn_spread[COMBINE_W-1:ZM_FOE_ANG_W]
  };
  assign tn_fine = ({{(ZM_FOE_PH_W - ZM_FOE_ANG_W) {tn_ang[1][ZM_FOE_ANG_W-1]}}, tn_ang[1]} +
                    {tn_turns, {ZM_FOE_ANG_W{1'b0}}}) << FINE_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_done <= 1'b0;
      tn_step <= {ZM_FOE_PH_W{1'b0}};
      tn_slot <= {ZM_FOE_SLOT_W{1'b0}};
    end else begin
      tn_done <= tn_eval_pipe[ZM_FOE_AT_LAT-1] && !tn_clear;
      tn_step <= tn_fine;
      tn_slot <= tn_slot_pipe[ZM_FOE_AT_LAT-1];
    end
  end

  // size of a closed sum, up to 2^17
  function [ZM_FOE_SUM_W-1:0] magnitude_sum;
    input [ZM_FOE_SUM_W-1:0] value;
    begin
      magnitude_sum = value[ZM_FOE_SUM_W-1] ? -value : value;
    end
  endfunction

  // index of the first training symbol of a beat
  function [TRN_IDX_W-1:0] first_symbol;
    input [TRN_IDX_W-1:0] beat;
    begin
      first_symbol = beat << LANE_BITS;
    end
  endfunction

endmodule

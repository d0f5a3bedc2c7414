// Training correlator

module zm_sync_corr #(
    parameter P = 64
) (
    clk,
    rst_n,
    cr_clear,
    cr_enable,
    cr_valid,
    cr_xi,
    cr_xq,
    cr_yi,
    cr_yq,
    cr_beat,
    cr_ref_x,
    cr_ref_y,
    cr_thresh,
    cr_out_valid,
    cr_out_beat,
    cr_found,
    cr_mag,
    cr_lane,
    cr_sum_pair,
    cr_c_re,
    cr_c_im
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_sync_defs.vh"

  localparam BEAT_W = $clog2(ZM_BEATS_SF);
  localparam HIST_BEATS = (ZM_SYNC_TERMS - 1 + P - 1) / P;
  localparam WIN = (HIST_BEATS + 1) * P;
  localparam LANE_IDX_W = 6;
  localparam FRONT_LAT = 4;
  localparam LANE_LAT = 6;
  localparam PEAK_LAT = 3;
  localparam EXACT_LAT = 5;
  localparam PICK_LAT = FRONT_LAT + LANE_LAT + PEAK_LAT;
  localparam OUT_LAT = PICK_LAT + EXACT_LAT;
  localparam SPAN = ZM_SYNC_TERMS - 1 + P;
  localparam SPAN_FIRST = HIST_BEATS * P - (ZM_SYNC_TERMS - 1);
  localparam SPAN_DELAY = PICK_LAT - FRONT_LAT;
  localparam LIMIT_DELAY = LANE_LAT - 1;
  localparam WARM_W = 5;
  localparam [WARM_W-1:0] WARM_BEATS = HIST_BEATS[WARM_W-1:0];
  localparam A_W = ZM_SYNC_C_W - 1;
  localparam LEVELS = $clog2(P);
  localparam PREFIX_STAGES = 3;
  localparam RUN_STAGES = PREFIX_STAGES + 1;
  localparam OLDEST = HIST_BEATS * P - ZM_SYNC_TERMS;

  input wire clk;
  input wire rst_n;
  input wire cr_clear;
  input wire cr_enable;
  input wire cr_valid;
  input wire [ZM_SYM_BUS-1:0] cr_xi;
  input wire [ZM_SYM_BUS-1:0] cr_xq;
  input wire [ZM_SYM_BUS-1:0] cr_yi;
  input wire [ZM_SYM_BUS-1:0] cr_yq;
  input wire [BEAT_W-1:0] cr_beat;
  input wire [ZM_SYNC_TRN_BITS-1:0] cr_ref_x;
  input wire [ZM_SYNC_TRN_BITS-1:0] cr_ref_y;
  input wire [ZM_SYNC_TH_W-1:0] cr_thresh;
  output wire cr_out_valid;
  output wire [BEAT_W-1:0] cr_out_beat;
  output wire [ZM_SYNC_PAIRS-1:0] cr_found;
  output wire [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] cr_mag;
  output wire [ZM_SYNC_PAIRS*LANE_IDX_W-1:0] cr_lane;
  output wire [1:0] cr_sum_pair;
  output wire [ZM_SYNC_C_W-1:0] cr_c_re;
  output wire [ZM_SYNC_C_W-1:0] cr_c_im;

  wire cr_flush;

  // side copy of the stream
  reg cr_valid_c1;
  reg [ZM_SYM_BUS-1:0] cr_sym_c1[0:3];
  reg [BEAT_W-1:0] cr_beat_c1;

  // quantized symbols and products
  reg [ZM_SYNC_Q_W-1:0] cr_q_c1[0:3][0:P-1];
  reg [ZM_SYNC_Q_W-1:0] cr_last_q[0:3];
  reg [ZM_SYNC_Q_W-1:0] cr_prev_q_c1[0:3][0:P-1];
  reg cr_valid_c2;
  reg [ZM_SYNC_PROD_W-1:0] cr_prod_c2[0:1][0:3][0:P-1];

  // differentials
  reg cr_valid_c3;
  reg [ZM_SYNC_D_W-1:0] cr_d_re_c3[0:1][0:P-1];
  reg [ZM_SYNC_D_W-1:0] cr_d_im_c3[0:1][0:P-1];
  reg [ZM_SYNC_D_W-1:0] cr_abs_re_c3[0:1][0:P-1];
  reg [ZM_SYNC_D_W-1:0] cr_abs_im_c3[0:1][0:P-1];
  reg [ZM_SYNC_D_W-1:0] cr_mag_c3[0:1][0:P-1];
  reg [ZM_SYNC_PROD_W:0] cr_sum_re_c2[0:1][0:P-1];
  reg [ZM_SYNC_PROD_W:0] cr_sum_im_c2[0:1][0:P-1];
  reg cr_valid_c4;
  reg [P*ZM_SYNC_D_W-1:0] cr_d_re_c4[0:1];
  reg [P*ZM_SYNC_D_W-1:0] cr_d_im_c4[0:1];
  reg [P*ZM_SYNC_DMAG_W-1:0] cr_dmag_c4[0:1];
  reg [ZM_SYNC_D_W-1:0] cr_hi_c3[0:1][0:P-1];
  reg [ZM_SYNC_D_W-1:0] cr_lo_c3[0:1][0:P-1];
  reg [P*ZM_SYNC_CODE_W-1:0] cr_code_c4[0:1];

  // history of earlier beats, oldest first
  reg [HIST_BEATS*P*ZM_SYNC_D_W-1:0] cr_hist_re[0:1];
  reg [HIST_BEATS*P*ZM_SYNC_D_W-1:0] cr_hist_im[0:1];
  wire [WIN*ZM_SYNC_D_W-1:0] cr_win_re[0:1];
  wire [WIN*ZM_SYNC_D_W-1:0] cr_win_im[0:1];
  reg [HIST_BEATS*P*ZM_SYNC_CODE_W-1:0] cr_hist_code[0:1];
  wire [WIN*ZM_SYNC_CODE_W-1:0] cr_win_code[0:1];
  reg [WARM_W-1:0] cr_warm;

  // running sums of the magnitudes, modulo 2^A_W
  wire [P*A_W-1:0] cr_pre[0:1][0:PREFIX_STAGES];
  reg [A_W-1:0] cr_base[0:1];
  reg [P*A_W-1:0] cr_run_c8[0:1];
  reg [HIST_BEATS*P*A_W-1:0] cr_hist_run[0:1];
  wire [WIN*A_W-1:0] cr_win_run[0:1];
  reg [RUN_STAGES-1:0] cr_run_valid;
  reg [P*A_W-1:0] cr_a_c9[0:1];

  // reference steps
  wire [ZM_SYNC_TRN_BITS-1:0] cr_ref[0:1];
  reg [ZM_SYNC_TERMS*2-1:0] cr_step[0:1];

  // threshold scaled by the coarse norm
  reg [ZM_SYNC_LIMIT_W-1:0] cr_limit_pipe[0:LIMIT_DELAY-1];

  // valid and beat beside the lanes
  reg [OUT_LAT-FRONT_LAT-1:0] cr_valid_pipe;
  reg [BEAT_W-1:0] cr_beat_pipe[0:OUT_LAT-1];

  // lane outputs
  wire [ZM_SYNC_PAIRS-1:0] cr_lane_pass[0:P-1];
  wire [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] cr_lane_mag[0:P-1];

  // per-beat peaks and the differentials of their windows
  wire [ZM_SYNC_PAIRS-1:0] cr_pick_found;
  wire [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] cr_pick_mag;
  wire [ZM_SYNC_PAIRS*LANE_IDX_W-1:0] cr_pick_lane;
  reg [SPAN*ZM_SYNC_D_W-1:0] cr_span_re[0:1][0:SPAN_DELAY-1];
  reg [SPAN*ZM_SYNC_D_W-1:0] cr_span_im[0:1][0:SPAN_DELAY-1];
  reg [ZM_SYNC_PAIRS-1:0] cr_found_pipe[0:EXACT_LAT-1];
  reg [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] cr_mag_pipe[0:EXACT_LAT-1];
  reg [ZM_SYNC_PAIRS*LANE_IDX_W-1:0] cr_lane_pipe[0:EXACT_LAT-1];

  // best pair of the beat and its window
  wire [1:0] cr_best_low;
  wire [1:0] cr_best_high;
  wire [1:0] cr_best;
  wire cr_best_out_y;
  wire cr_best_ref_y;
  reg [1:0] cr_best_pair_pipe[0:EXACT_LAT-1];
  reg [LANE_IDX_W-1:0] cr_ex_lane;
  reg [SPAN*ZM_SYNC_D_W-1:0] cr_ex_span_re;
  reg [SPAN*ZM_SYNC_D_W-1:0] cr_ex_span_im;
  reg [ZM_SYNC_TERMS*2-1:0] cr_ex_step;

  integer pol;
  integer lane;
  integer part;
  integer step;

  // quadrant of a reference symbol from its sign bits
  function [1:0] quadrant;
    input [1:0] signs;
    begin
      quadrant = {signs[1], signs[1] ^ signs[0]};
    end
  endfunction

  // hold the correlator while no search runs
  assign cr_flush = cr_clear || !cr_enable;

  // register the side copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid_c1 <= 1'b0;
    end else begin
      cr_valid_c1 <= cr_valid && !cr_flush;
    end
  end

  always @(posedge clk) begin
    if (cr_enable) begin
      cr_sym_c1[0] <= cr_xi;
      cr_sym_c1[1] <= cr_xq;
      cr_sym_c1[2] <= cr_yi;
      cr_sym_c1[3] <= cr_yq;
      cr_beat_c1   <= cr_beat;
    end
  end

  // cut to eight bits and pair with the previous symbol
  always @(*) begin
    for (part = 0; part < 4; part = part + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        cr_q_c1[part][lane] = cr_sym_c1[part][lane*ZM_SW+ZM_SYNC_Q_SHIFT+:ZM_SYNC_Q_W];
        if (lane == 0) begin
          cr_prev_q_c1[part][lane] = cr_last_q[part];
        end else begin
          cr_prev_q_c1[part][lane] = cr_sym_c1[part][(lane-1)*ZM_SW+ZM_SYNC_Q_SHIFT+:ZM_SYNC_Q_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (part = 0; part < 4; part = part + 1) begin
        cr_last_q[part] <= {ZM_SYNC_Q_W{1'b0}};
      end
    end else if (cr_flush) begin
      for (part = 0; part < 4; part = part + 1) begin
        cr_last_q[part] <= {ZM_SYNC_Q_W{1'b0}};
      end
    end else if (cr_valid_c1) begin
      for (part = 0; part < 4; part = part + 1) begin
        cr_last_q[part] <= cr_q_c1[part][P-1];
      end
    end
  end

  // form the four products per symbol
  always @(posedge clk) begin
    if (cr_enable) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          cr_prod_c2[pol][0][lane] <= $signed(
              cr_q_c1[2*pol][lane]
          ) * $signed(
              cr_prev_q_c1[2*pol][lane]
          );
          cr_prod_c2[pol][1][lane] <= $signed(
              cr_q_c1[2*pol+1][lane]
          ) * $signed(
              cr_prev_q_c1[2*pol+1][lane]
          );
          cr_prod_c2[pol][2][lane] <= $signed(
              cr_q_c1[2*pol+1][lane]
          ) * $signed(
              cr_prev_q_c1[2*pol][lane]
          );
          cr_prod_c2[pol][3][lane] <= $signed(
              cr_q_c1[2*pol][lane]
          ) * $signed(
              cr_prev_q_c1[2*pol+1][lane]
          );
        end
      end
    end
  end

  // add and scale the differentials
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        cr_sum_re_c2[pol][lane] = $signed(cr_prod_c2[pol][0][lane]) +
            $signed(cr_prod_c2[pol][1][lane]);
        cr_sum_im_c2[pol][lane] = $signed(cr_prod_c2[pol][2][lane]) -
            $signed(cr_prod_c2[pol][3][lane]);
      end
    end
  end

  always @(posedge clk) begin
    if (cr_enable) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          cr_d_re_c3[pol][lane] <= cr_sum_re_c2[pol][lane][ZM_SYNC_PROD_W:ZM_SYNC_D_SHIFT];
          cr_d_im_c3[pol][lane] <= cr_sum_im_c2[pol][lane][ZM_SYNC_PROD_W:ZM_SYNC_D_SHIFT];
        end
      end
    end
  end

  // approximate the differential magnitudes
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        cr_abs_re_c3[pol][lane] = cr_d_re_c3[pol][lane][ZM_SYNC_D_W-1] ?
            -cr_d_re_c3[pol][lane] : cr_d_re_c3[pol][lane];
        cr_abs_im_c3[pol][lane] = cr_d_im_c3[pol][lane][ZM_SYNC_D_W-1] ?
            -cr_d_im_c3[pol][lane] : cr_d_im_c3[pol][lane];
        if (cr_abs_re_c3[pol][lane] >= cr_abs_im_c3[pol][lane]) begin
          cr_hi_c3[pol][lane] = cr_abs_re_c3[pol][lane];
          cr_lo_c3[pol][lane] = cr_abs_im_c3[pol][lane];
        end else begin
          cr_hi_c3[pol][lane] = cr_abs_im_c3[pol][lane];
          cr_lo_c3[pol][lane] = cr_abs_re_c3[pol][lane];
        end
        cr_mag_c3[pol][lane] = cr_hi_c3[pol][lane] + (cr_lo_c3[pol][lane] >> 1);
      end
    end
  end

  always @(posedge clk) begin
    if (cr_enable) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          cr_d_re_c4[pol][lane*ZM_SYNC_D_W+:ZM_SYNC_D_W] <= cr_d_re_c3[pol][lane];
          cr_d_im_c4[pol][lane*ZM_SYNC_D_W+:ZM_SYNC_D_W] <= cr_d_im_c3[pol][lane];
          cr_dmag_c4[pol][lane*ZM_SYNC_DMAG_W+:ZM_SYNC_DMAG_W] <=
              cr_mag_c3[pol][lane][ZM_SYNC_DMAG_W-1:0];
          cr_code_c4[pol][lane*ZM_SYNC_CODE_W+ZM_SYNC_CODE_AXIS] <=
              {cr_lo_c3[pol][lane], 1'b0} < {1'b0, cr_hi_c3[pol][lane]};
          cr_code_c4[pol][lane*ZM_SYNC_CODE_W+ZM_SYNC_CODE_REAL] <=
              cr_abs_re_c3[pol][lane] > cr_abs_im_c3[pol][lane];
          cr_code_c4[pol][lane*ZM_SYNC_CODE_W+ZM_SYNC_CODE_SR] <= cr_d_re_c3[pol][lane][ZM_SYNC_D_W-1];
          cr_code_c4[pol][lane*ZM_SYNC_CODE_W+ZM_SYNC_CODE_SI] <= cr_d_im_c3[pol][lane][ZM_SYNC_D_W-1];
        end
      end
    end
  end

  // pipeline the valid bits of the front end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid_c2 <= 1'b0;
      cr_valid_c3 <= 1'b0;
      cr_valid_c4 <= 1'b0;
    end else begin
      cr_valid_c2 <= cr_valid_c1 && !cr_flush;
      cr_valid_c3 <= cr_valid_c2 && !cr_flush;
      cr_valid_c4 <= cr_valid_c3 && !cr_flush;
    end
  end

  // shift the history on every valid beat
  genvar gh;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_hist
      if (HIST_BEATS > 1) begin : g_long
        always @(posedge clk) begin
          if (cr_enable) begin
            if (cr_valid_c4) begin
              cr_hist_re[gh] <= {
                cr_d_re_c4[gh], cr_hist_re[gh][HIST_BEATS*P*ZM_SYNC_D_W-1:P*ZM_SYNC_D_W]
              };
              cr_hist_im[gh] <= {
                cr_d_im_c4[gh], cr_hist_im[gh][HIST_BEATS*P*ZM_SYNC_D_W-1:P*ZM_SYNC_D_W]
              };
              cr_hist_code[gh] <= {
                cr_code_c4[gh], cr_hist_code[gh][HIST_BEATS*P*ZM_SYNC_CODE_W-1:P*ZM_SYNC_CODE_W]
              };
            end
          end
        end
      end else begin : g_short
        always @(posedge clk) begin
          if (cr_enable) begin
            if (cr_valid_c4) begin
              cr_hist_re[gh]   <= cr_d_re_c4[gh];
              cr_hist_im[gh]   <= cr_d_im_c4[gh];
              cr_hist_code[gh] <= cr_code_c4[gh];
            end
          end
        end
      end
    end
  endgenerate

  // count beats until the history holds real differentials
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_warm <= {WARM_W{1'b0}};
    end else if (cr_flush) begin
      cr_warm <= {WARM_W{1'b0}};
    end else if (cr_valid_c4 && cr_warm <= WARM_BEATS) begin
      cr_warm <= cr_warm + 1'b1;
    end
  end

  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_win
      assign cr_win_re[gp]   = {cr_d_re_c4[gp], cr_hist_re[gp]};
      assign cr_win_im[gp]   = {cr_d_im_c4[gp], cr_hist_im[gp]};
      assign cr_win_code[gp] = {cr_code_c4[gp], cr_hist_code[gp]};
    end
  endgenerate

  // Form the window energies from running sums of the magnitudes. A
  // candidate's energy is the difference of two running sums 63 symbols
  // apart, and the sums wrap modulo 2^A_W, which holds any energy exactly.
  genvar gs;
  genvar gv;
  genvar gl;
  generate
    for (gv = 0; gv < 2; gv = gv + 1) begin : g_prefix_pol
      for (gl = 0; gl < P; gl = gl + 1) begin : g_prefix_in
        assign cr_pre[gv][0][gl*A_W+:A_W] = {
          {(A_W - ZM_SYNC_DMAG_W) {1'b0}}, cr_dmag_c4[gv][gl*ZM_SYNC_DMAG_W+:ZM_SYNC_DMAG_W]
        };
      end

      // add two prefix levels per stage
      for (gs = 1; gs <= PREFIX_STAGES; gs = gs + 1) begin : g_prefix_stage
        localparam LOW = 2 * (gs - 1);
        localparam LOW_SPAN = (LOW < LEVELS) ? (1 << LOW) : P;
        localparam HIGH_SPAN = (LOW + 1 < LEVELS) ? (1 << (LOW + 1)) : P;
        wire [P*A_W-1:0] pr_in;
        reg [A_W-1:0] pr_mid[0:P-1];
        reg [P*A_W-1:0] pr_q;
        integer pr_lane;
        assign pr_in = cr_pre[gv][gs-1];
        always @(*) begin
          for (pr_lane = 0; pr_lane < P; pr_lane = pr_lane + 1) begin
            if (pr_lane >= LOW_SPAN) begin
              pr_mid[pr_lane] = pr_in[pr_lane*A_W+:A_W] + pr_in[(pr_lane-LOW_SPAN)*A_W+:A_W];
            end else begin
              pr_mid[pr_lane] = pr_in[pr_lane*A_W+:A_W];
            end
          end
        end
        always @(posedge clk) begin
          if (cr_enable) begin
            for (pr_lane = 0; pr_lane < P; pr_lane = pr_lane + 1) begin
              if (pr_lane >= HIGH_SPAN) begin
                pr_q[pr_lane*A_W+:A_W] <= pr_mid[pr_lane] + pr_mid[pr_lane-HIGH_SPAN];
              end else begin
                pr_q[pr_lane*A_W+:A_W] <= pr_mid[pr_lane];
              end
            end
          end
        end
        assign cr_pre[gv][gs] = pr_q;
      end
    end
  endgenerate

  // carry the valid beats beside the prefix
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_run_valid <= {RUN_STAGES{1'b0}};
    end else if (cr_flush) begin
      cr_run_valid <= {RUN_STAGES{1'b0}};
    end else begin
      cr_run_valid <= {cr_run_valid[RUN_STAGES-2:0], cr_valid_c4};
    end
  end

  // add the running sum of the earlier beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_base[0] <= {A_W{1'b0}};
      cr_base[1] <= {A_W{1'b0}};
    end else if (cr_flush) begin
      cr_base[0] <= {A_W{1'b0}};
      cr_base[1] <= {A_W{1'b0}};
    end else if (cr_run_valid[PREFIX_STAGES-1]) begin
      cr_base[0] <= cr_base[0] + cr_pre[0][PREFIX_STAGES][(P-1)*A_W+:A_W];
      cr_base[1] <= cr_base[1] + cr_pre[1][PREFIX_STAGES][(P-1)*A_W+:A_W];
    end
  end

  always @(posedge clk) begin
    if (cr_enable) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          cr_run_c8[pol][lane*A_W+:A_W] <= cr_base[pol] + cr_pre[pol][PREFIX_STAGES][lane*A_W+:A_W];
        end
      end
    end
  end

  // keep the running sums of the earlier beats
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_run_hist
      if (HIST_BEATS > 1) begin : g_long
        always @(posedge clk) begin
          if (cr_enable && cr_run_valid[RUN_STAGES-1]) begin
            cr_hist_run[gh] <= {cr_run_c8[gh], cr_hist_run[gh][HIST_BEATS*P*A_W-1:P*A_W]};
          end
        end
      end else begin : g_short
        always @(posedge clk) begin
          if (cr_enable && cr_run_valid[RUN_STAGES-1]) begin
            cr_hist_run[gh] <= cr_run_c8[gh];
          end
        end
      end
      assign cr_win_run[gh] = {cr_run_c8[gh], cr_hist_run[gh]};
    end
  endgenerate

  // subtract the running sum before each window
  always @(posedge clk) begin
    if (cr_enable) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          cr_a_c9[pol][lane*A_W+:A_W] <= cr_win_run[pol][(HIST_BEATS*P+lane)*A_W+:A_W] -
              cr_win_run[pol][(OLDEST+lane)*A_W+:A_W];
        end
      end
    end
  end

  // derive the reference steps from the training bits
  assign cr_ref[0] = cr_ref_x;
  assign cr_ref[1] = cr_ref_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_step[0] <= {ZM_SYNC_TERMS * 2{1'b0}};
      cr_step[1] <= {ZM_SYNC_TERMS * 2{1'b0}};
    end else begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (step = 1; step <= ZM_SYNC_TERMS; step = step + 1) begin
          cr_step[pol][(step-1)*2+:2] <= quadrant(cr_ref[pol][2*step+:2]) -
              quadrant(cr_ref[pol][2*(step-1)+:2]);
        end
      end
    end
  end

  // carry valid and beat beside the lanes and the peak
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid_pipe <= {(OUT_LAT - FRONT_LAT) {1'b0}};
    end else if (cr_flush) begin
      cr_valid_pipe <= {(OUT_LAT - FRONT_LAT) {1'b0}};
    end else begin
      cr_valid_pipe <= {cr_valid_pipe[OUT_LAT-FRONT_LAT-2:0], cr_valid_c4 && cr_warm > WARM_BEATS};
    end
  end

  always @(posedge clk) begin
    if (cr_enable) begin
      cr_beat_pipe[0] <= cr_beat_c1;
      for (step = 1; step < OUT_LAT; step = step + 1) begin
        cr_beat_pipe[step] <= cr_beat_pipe[step-1];
      end
    end
  end

  assign cr_out_valid = cr_valid_pipe[OUT_LAT-FRONT_LAT-1];
  assign cr_out_beat  = cr_beat_pipe[OUT_LAT-2];

  // scale the threshold by the norm of 63 agreeing codes
  always @(posedge clk) begin
    if (cr_enable) begin
      cr_limit_pipe[0] <= cr_thresh * ZM_SYNC_QNORM[7:0];
      for (step = 1; step < LIMIT_DELAY; step = step + 1) begin
        cr_limit_pipe[step] <= cr_limit_pipe[step-1];
      end
    end
  end

  // evaluate every candidate lane
  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_lane
      localparam FIRST = HIST_BEATS * P + gl - (ZM_SYNC_TERMS - 1);
      zm_sync_lane u_lane (
          .clk(clk),
          .ln_cx(cr_win_code[0][FIRST*ZM_SYNC_CODE_W+:ZM_SYNC_TERMS*ZM_SYNC_CODE_W]),
          .ln_cy(cr_win_code[1][FIRST*ZM_SYNC_CODE_W+:ZM_SYNC_TERMS*ZM_SYNC_CODE_W]),
          .ln_ax(cr_a_c9[0][gl*A_W+:A_W]),
          .ln_ay(cr_a_c9[1][gl*A_W+:A_W]),
          .ln_ux(cr_step[0]),
          .ln_uy(cr_step[1]),
          .ln_limit(cr_limit_pipe[LIMIT_DELAY-1]),
          .ln_pass(cr_lane_pass[gl]),
          .ln_mag(cr_lane_mag[gl])
      );
    end
  endgenerate

  // find the best lane of each pair
  generate
    for (gp = 0; gp < ZM_SYNC_PAIRS; gp = gp + 1) begin : g_peak
      reg [63:0] cr_pk_pass;
      reg [64*ZM_SYNC_MAG_W-1:0] cr_pk_mag;
      integer pk_lane;
      always @(*) begin
        cr_pk_pass = 64'd0;
        cr_pk_mag  = {64 * ZM_SYNC_MAG_W{1'b0}};
        for (pk_lane = 0; pk_lane < P; pk_lane = pk_lane + 1) begin
          cr_pk_pass[pk_lane] = cr_lane_pass[pk_lane][gp];
          cr_pk_mag[pk_lane*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W] =
              cr_lane_mag[pk_lane][gp*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W];
        end
      end
      zm_sync_peak u_peak (
          .clk(clk),
          .pk_enable(cr_enable),
          .pk_pass(cr_pk_pass),
          .pk_mag(cr_pk_mag),
          .pk_found(cr_pick_found[gp]),
          .pk_best_mag(cr_pick_mag[gp*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W]),
          .pk_best_lane(cr_pick_lane[gp*LANE_IDX_W+:LANE_IDX_W])
      );
    end
  endgenerate

  // Delay the differentials that the lanes of a beat read until the peaks
  // of that beat are known. The line runs in every clock, because its input
  // holds while the correlator is held and no valid beat is in flight then.
  always @(posedge clk) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      cr_span_re[pol][0] <= cr_win_re[pol][SPAN_FIRST*ZM_SYNC_D_W+:SPAN*ZM_SYNC_D_W];
      cr_span_im[pol][0] <= cr_win_im[pol][SPAN_FIRST*ZM_SYNC_D_W+:SPAN*ZM_SYNC_D_W];
      for (step = 1; step < SPAN_DELAY; step = step + 1) begin
        cr_span_re[pol][step] <= cr_span_re[pol][step-1];
        cr_span_im[pol][step] <= cr_span_im[pol][step-1];
      end
    end
  end

  // Pick the pair with the largest peak, the earlier pair on a tie. Only
  // this pair gets its full precision sum, because a pair that scores
  // lower in the beat of its kept peak can never win the hold window.
  function [1:0] pick_pair;
    input [1:0] early;
    input [1:0] late;
    input [ZM_SYNC_PAIRS-1:0] found;
    input [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] mag;
    begin
      if (found[late] && (!found[early] ||
          mag[late*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W] > mag[early*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W])) begin
        pick_pair = late;
      end else begin
        pick_pair = early;
      end
    end
  endfunction

  assign cr_best_low = pick_pair(ZM_SYNC_XX[1:0], ZM_SYNC_YY[1:0], cr_pick_found, cr_pick_mag);
  assign cr_best_high = pick_pair(ZM_SYNC_XY[1:0], ZM_SYNC_YX[1:0], cr_pick_found, cr_pick_mag);
  assign cr_best = pick_pair(cr_best_low, cr_best_high, cr_pick_found, cr_pick_mag);
  assign cr_best_out_y = (cr_best == ZM_SYNC_YY[1:0]) || (cr_best == ZM_SYNC_YX[1:0]);
  assign cr_best_ref_y = (cr_best == ZM_SYNC_YY[1:0]) || (cr_best == ZM_SYNC_XY[1:0]);

  // take the window, lane and reference of the best pair
  always @(posedge clk) begin
    if (cr_enable) begin
      cr_ex_span_re <= cr_span_re[cr_best_out_y][SPAN_DELAY-1];
      cr_ex_span_im <= cr_span_im[cr_best_out_y][SPAN_DELAY-1];
      cr_ex_lane <= cr_pick_lane[cr_best*LANE_IDX_W+:LANE_IDX_W];
      cr_ex_step <= cr_step[cr_best_ref_y];
    end
  end

  // form the full precision sum of the best peak
  zm_sync_exact #(
      .P(P)
  ) u_exact (
      .clk(clk),
      .ex_enable(cr_enable),
      .ex_span_re(cr_ex_span_re),
      .ex_span_im(cr_ex_span_im),
      .ex_lane(cr_ex_lane),
      .ex_step(cr_ex_step),
      .ex_c_re(cr_c_re),
      .ex_c_im(cr_c_im)
  );

  // carry the peaks beside their sum
  always @(posedge clk) begin
    if (cr_enable) begin
      cr_found_pipe[0] <= cr_pick_found;
      cr_mag_pipe[0] <= cr_pick_mag;
      cr_lane_pipe[0] <= cr_pick_lane;
      cr_best_pair_pipe[0] <= cr_best;
      for (step = 1; step < EXACT_LAT; step = step + 1) begin
        cr_found_pipe[step] <= cr_found_pipe[step-1];
        cr_mag_pipe[step] <= cr_mag_pipe[step-1];
        cr_lane_pipe[step] <= cr_lane_pipe[step-1];
        cr_best_pair_pipe[step] <= cr_best_pair_pipe[step-1];
      end
    end
  end

  assign cr_found = cr_found_pipe[EXACT_LAT-1];
  assign cr_mag = cr_mag_pipe[EXACT_LAT-1];
  assign cr_lane = cr_lane_pipe[EXACT_LAT-1];
  assign cr_sum_pair = cr_best_pair_pipe[EXACT_LAT-1];

endmodule

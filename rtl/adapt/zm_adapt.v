// Tap owner and adaptation

module zm_adapt #(
    parameter P = 64,
    parameter NTAPS = 15
) (
    input wire clk,
    input wire rst_n,

    input wire                                mi_valid,
    input wire [                    P*12-1:0] mi_xi,
    input wire [                    P*12-1:0] mi_xq,
    input wire [                    P*12-1:0] mi_yi,
    input wire [                    P*12-1:0] mi_yq,
    input wire [                  36+4*P-1:0] mi_tag,
    input wire                                mi_reg_valid,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xi,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xq,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yi,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yq,

    input wire                          fo_valid,
    input wire [((P<16)?P : 16)*10-1:0] fo_phase,

    input wire              cp_pre_valid,
    input wire [  P*12-1:0] cp_pre_xi,
    input wire [  P*12-1:0] cp_pre_xq,
    input wire [  P*12-1:0] cp_pre_yi,
    input wire [  P*12-1:0] cp_pre_yq,
    input wire [  P*10-1:0] cp_pre_phase_x,
    input wire [  P*10-1:0] cp_pre_phase_y,
    input wire [36+4*P-1:0] cp_pre_tag,

    input wire [ 4:0] cm_pend_taps,
    input wire [15:0] cm_pend_mu,
    input wire        cm_pend_format,
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_adapt_ctrl,
    input wire [31:0] cfg_adapt_thr,
    input wire [ 3:0] seq_state,
    input wire        seq_clear,
    input wire        seq_reseed,
    input wire        sy_swap_req,
    input wire        sy_yshift_req,
    input wire [ 2:0] sy_yshift,

    input  wire        ad_win_req,
    input  wire        ad_win_we,
    input  wire [11:0] ad_win_addr,
    input  wire [31:0] ad_win_wdata,
    output wire        ad_win_ack,
    output wire [31:0] ad_win_rdata,
    output wire        ad_win_err,

    output wire [4*NTAPS*16-1:0] ad_taps_re,
    output wire [4*NTAPS*16-1:0] ad_taps_im,
    output wire                  ad_taps_load,
    output wire                  ad_taps_mark,
    output wire [      4*16-1:0] ad_rot_re,
    output wire [      4*16-1:0] ad_rot_im,
    output wire                  ad_rot_load,
    output wire [      4*16-1:0] ad_trk_re,
    output wire [      4*16-1:0] ad_trk_im,
    output wire                  ad_trk_load,
    output reg                   ad_converged,
    output wire                  ad_singular,
    output wire                  ad_reseed_done,
    output wire [          31:0] ad_status,
    output wire [          31:0] ad_err,
    output wire [          31:0] ad_centroid
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam NADAPT = ZM_NADAPT;
  localparam LANE_BITS = $clog2(NADAPT);
  localparam SW = ZM_SW;
  localparam TAP_W = ZM_TAP_W;
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam BLK_W = 2 * SW + 1 + LANE_BITS + 4;
  localparam MM_W = 34;
  localparam LANES_W = NADAPT * SW;
  localparam PTR_W = 6;

  // loop pipeline offsets from the beat on the inputs
  localparam BLIND_ERR_LAT = 5;
  localparam DD_ERR_LAT = 6;
  localparam BACK_LAT = 3;
  localparam TRK_PAIR_LAT = 2;
  localparam CENTRE_REG_LAT = 12 + BLIND_ERR_LAT;

  localparam YSHIFT_W = ZM_AD_STATUS_YSHIFT_W;

  // FIR error kinds
  localparam [1:0] MODE_NONE = 2'd0;
  localparam [1:0] MODE_CMA = 2'd1;
  localparam [1:0] MODE_RDE = 2'd2;
  localparam [1:0] MODE_DD = 2'd3;
  localparam [7:0] DD_SETTLE_BEATS = 8'd128;

  // committed fields carried with each beat: mu, format
  localparam FIELDS_W = ZM_MU_W + 1;

  reg [3:0] ad_state_q;

  wire ad_center_late_q;
  wire [2:0] ad_yshift_step_q;
  wire [YSHIFT_W-1:0] ad_yshift_count_q;
  wire [YSHIFT_W-1:0] ad_center_count_q;

  reg ad_owner_q;
  reg [PTR_W-1:0] ad_mi_count_q;
  reg [PTR_W-1:0] ad_cp_count_q;

  wire ad_adapt_en;
  wire ad_in_flight;
  wire ad_any_pend;
  wire ad_busy;
  wire ad_suspended;
  wire ad_fir_we;
  wire ad_trk_we;
  wire ad_rot_we;
  wire ad_exec_clear;
  wire ad_exec_reseed;
  wire ad_exec_swap;
  wire ad_exec_yshift;
  wire ad_exec_center;

  wire ad_win_is_tap;
  wire ad_win_is_trk;
  wire ad_win_is_rot;
  wire ad_win_write;
  wire [1:0] ad_win_filter;
  wire [4:0] ad_win_tap;
  wire [1:0] ad_win_element;

  wire [NTAPS-1:0] ad_pend_mask;
  wire [NTAPS-1:0] ad_active_mask;
  wire ad_det_singular;
  wire [15:0] ad_det_mag;
  wire [4*16-1:0] ad_gain_re;
  wire [4*16-1:0] ad_gain_im;

  // configuration fields
  wire [2:0] ad_block = cfg_adapt_ctrl[ZM_ADAPT_BLOCK+:ZM_ADAPT_BLOCK_W];
  wire [3:0] ad_leak = cfg_adapt_ctrl[ZM_ADAPT_LEAK+:ZM_ADAPT_LEAK_W];
  wire ad_fir_en = cfg_adapt_ctrl[ZM_ADAPT_FIR_EN];
  wire ad_trk_en = cfg_adapt_ctrl[ZM_ADAPT_TRK_EN];
  wire ad_rot_en = cfg_adapt_ctrl[ZM_ADAPT_ROT_EN];
  wire ad_center_en = cfg_adapt_ctrl[ZM_ADAPT_CENTER_EN];
  wire [7:0] ad_conv_blocks = cfg_adapt_ctrl[ZM_ADAPT_CONV_BLOCKS+:ZM_ADAPT_CONV_BLOCKS_W];

  assign ad_adapt_en = cfg_ctrl[ZM_CTRL_ADAPT_EN];

  // sequencer state seen by the loops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_state_q <= ZM_SEQ_IDLE;
    end else begin
      ad_state_q <= seq_state;
    end
  end

  wire ad_state_blind = (ad_state_q >= ZM_SEQ_CMA) && (ad_state_q <= ZM_SEQ_LOCKED);
  wire ad_state_rde = (ad_state_q >= ZM_SEQ_FOE) && (ad_state_q <= ZM_SEQ_LOCKED);
  wire ad_state_locking = (ad_state_q == ZM_SEQ_DD) || (ad_state_q == ZM_SEQ_LOCKED);

  // Above P = 8 the FIR takes decisions from CPR on, because its
  // decision-directed settling of about 128 beats would otherwise overlap
  // the first EVM block of LOCKED. A decision follows any quarter turn of
  // the unlocked phase search, and the pilot references wait for DD.
  wire ad_state_fir_dd = ad_state_locking ||
      ((P > 8) && ((ad_state_q == ZM_SEQ_CPR) || (ad_state_q == ZM_SEQ_RDE)));
  wire ad_state_ref = (P <= 8) || ad_state_locking;
  wire ad_state_fir_blind = ad_state_blind && !ad_state_fir_dd;

  // tap centroid
  wire signed [27:0] ad_moment;
  wire [27:0] ad_energy;
  wire ad_cent_late;
  wire ad_cent_early;

  // row operations, window and pushes
  wire ad_center_allowed = (ad_state_q == ZM_SEQ_CMA) && ad_center_en && ad_adapt_en;

  zm_adapt_ops #(
      .P    (P),
      .NTAPS(NTAPS)
  ) u_ops (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_adapt_en      (ad_adapt_en),
      .op_seq_clear     (seq_clear),
      .op_seq_reseed    (seq_reseed),
      .op_swap_req      (sy_swap_req),
      .op_yshift_req    (sy_yshift_req),
      .op_yshift        (sy_yshift),
      .op_center_allowed(ad_center_allowed),
      .op_cent_late     (ad_cent_late),
      .op_cent_early    (ad_cent_early),
      .op_fir_we        (ad_fir_we),
      .op_trk_we        (ad_trk_we),
      .op_rot_we        (ad_rot_we),
      .ad_win_req       (ad_win_req),
      .ad_win_we        (ad_win_we),
      .ad_win_addr      (ad_win_addr),
      .ad_win_wdata     (ad_win_wdata),
      .ad_win_ack       (ad_win_ack),
      .ad_win_rdata     (ad_win_rdata),
      .ad_win_err       (ad_win_err),
      .ad_taps_re       (ad_taps_re),
      .ad_taps_im       (ad_taps_im),
      .ad_trk_re        (ad_trk_re),
      .ad_trk_im        (ad_trk_im),
      .ad_rot_re        (ad_rot_re),
      .ad_rot_im        (ad_rot_im),
      .ad_in_flight     (ad_in_flight),
      .ad_any_pend      (ad_any_pend),
      .ad_busy          (ad_busy),
      .ad_exec_clear    (ad_exec_clear),
      .ad_exec_reseed   (ad_exec_reseed),
      .ad_exec_swap     (ad_exec_swap),
      .ad_exec_yshift   (ad_exec_yshift),
      .ad_exec_center   (ad_exec_center),
      .ad_yshift_step_q (ad_yshift_step_q),
      .ad_center_late_q (ad_center_late_q),
      .ad_win_write     (ad_win_write),
      .ad_win_is_tap    (ad_win_is_tap),
      .ad_win_is_trk    (ad_win_is_trk),
      .ad_win_is_rot    (ad_win_is_rot),
      .ad_win_filter    (ad_win_filter),
      .ad_win_tap       (ad_win_tap),
      .ad_win_element   (ad_win_element),
      .ad_taps_load     (ad_taps_load),
      .ad_taps_mark     (ad_taps_mark),
      .ad_rot_load      (ad_rot_load),
      .ad_trk_load      (ad_trk_load),
      .ad_reseed_done   (ad_reseed_done),
      .ad_yshift_count_q(ad_yshift_count_q),
      .ad_center_count_q(ad_center_count_q)
  );

  assign ad_suspended = ad_in_flight || ad_any_pend;

  // committed fields for the mimo side and the cpr side
  wire [FIELDS_W-1:0] ad_mi_fields;
  wire [FIELDS_W-1:0] ad_cp_fields;

  zm_commit_stage #(
      .WIDTH      (FIELDS_W),
      .LAT        (0),
      .RESET_VALUE({ZM_RST_FORMAT, ZM_RST_MU})
  ) u_mi_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(mi_valid),
      .cs_tok  (mi_tag[ZM_TAG_TOK]),
      .cs_pend ({cm_pend_format, cm_pend_mu}),
      .cs_value(ad_mi_fields)
  );

  zm_commit_stage #(
      .WIDTH      (FIELDS_W),
      .LAT        (0),
      .RESET_VALUE({ZM_RST_FORMAT, ZM_RST_MU})
  ) u_cp_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(cp_pre_valid),
      .cs_tok  (cp_pre_tag[ZM_TAG_TOK]),
      .cs_pend ({cm_pend_format, cm_pend_mu}),
      .cs_value(ad_cp_fields)
  );

  // beat numbers index the regressor history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_mi_count_q <= {PTR_W{1'b0}};
      ad_cp_count_q <= {PTR_W{1'b0}};
    end else begin
      if (mi_valid) begin
        ad_mi_count_q <= ad_mi_count_q + 1'b1;
      end
      if (cp_pre_valid) begin
        ad_cp_count_q <= ad_cp_count_q + 1'b1;
      end
    end
  end

  // blind error and tracker gradient
  wire ad_bl_rde = ad_state_rde && ad_mi_fields[ZM_MU_W];
  wire ad_bl_err_valid;
  wire [LANES_W-1:0] ad_bl_ex_re;
  wire [LANES_W-1:0] ad_bl_ex_im;
  wire [LANES_W-1:0] ad_bl_ey_re;
  wire [LANES_W-1:0] ad_bl_ey_im;
  wire [LANES_W-1:0] ad_bl_cx_re;
  wire [LANES_W-1:0] ad_bl_cx_im;
  wire [LANES_W-1:0] ad_bl_cy_re;
  wire [LANES_W-1:0] ad_bl_cy_im;
  wire ad_bl_pair_valid;
  wire [NADAPT*16-1:0] ad_bl_dp;
  wire [NADAPT*16-1:0] ad_bl_w_re;
  wire [NADAPT*16-1:0] ad_bl_w_im;

  zm_adapt_blind #(
      .NADAPT(NADAPT)
  ) u_blind (
      .clk          (clk),
      .rst_n        (rst_n),
      .bl_valid     (mi_valid),
      .bl_rde       (ad_bl_rde),
      .bl_qam       (ad_mi_fields[ZM_MU_W]),
      .bl_xi        (mi_xi[LANES_W-1:0]),
      .bl_xq        (mi_xq[LANES_W-1:0]),
      .bl_yi        (mi_yi[LANES_W-1:0]),
      .bl_yq        (mi_yq[LANES_W-1:0]),
      .bl_err_valid (ad_bl_err_valid),
      .bl_ex_re     (ad_bl_ex_re),
      .bl_ex_im     (ad_bl_ex_im),
      .bl_ey_re     (ad_bl_ey_re),
      .bl_ey_im     (ad_bl_ey_im),
      .bl_cx_re     (ad_bl_cx_re),
      .bl_cx_im     (ad_bl_cx_im),
      .bl_cy_re     (ad_bl_cy_re),
      .bl_cy_im     (ad_bl_cy_im),
      .bl_pair_valid(ad_bl_pair_valid),
      .bl_dp        (ad_bl_dp),
      .bl_w_re      (ad_bl_w_re),
      .bl_w_im      (ad_bl_w_im)
  );

  // sideband of a blind beat: format, pointer, TRK, RDE and CMA shifts, RDE, tracker mode
  localparam BL_SIDE_W = 1 + PTR_W + 3 * ZM_MU_SHIFT_W + 2;
  localparam SIDE_CMA = 2;
  localparam SIDE_RDE = SIDE_CMA + ZM_MU_SHIFT_W;
  localparam SIDE_TRK = SIDE_RDE + ZM_MU_SHIFT_W;
  localparam SIDE_PTR = SIDE_TRK + ZM_MU_SHIFT_W;
  localparam SIDE_QAM = SIDE_PTR + PTR_W;
  wire [BL_SIDE_W-1:0] ad_bl_side_t0 = {
    ad_mi_fields[ZM_MU_W],
    ad_mi_count_q,
    ad_mi_fields[ZM_MU_TRK+:ZM_MU_SHIFT_W],
    ad_mi_fields[ZM_MU_RDE+:ZM_MU_SHIFT_W],
    ad_mi_fields[ZM_MU_CMA+:ZM_MU_SHIFT_W],
    ad_bl_rde,
    ad_state_blind
  };
  wire [BL_SIDE_W-1:0] ad_bl_side_err;
  wire [ZM_MU_SHIFT_W:0] ad_bl_side_pair;

  zm_delay #(
      .WIDTH(BL_SIDE_W),
      .DEPTH(BLIND_ERR_LAT)
  ) u_bl_side_err (
      .clk   (clk),
      .dl_in (ad_bl_side_t0),
      .dl_out(ad_bl_side_err)
  );

  zm_delay #(
      .WIDTH(ZM_MU_SHIFT_W + 1),
      .DEPTH(TRK_PAIR_LAT)
  ) u_bl_side_pair (
      .clk   (clk),
      .dl_in ({ad_bl_side_t0[SIDE_TRK+:ZM_MU_SHIFT_W], ad_bl_side_t0[0]}),
      .dl_out(ad_bl_side_pair)
  );

  // tracker step
  wire ad_trk_step_valid;
  wire [4*27-1:0] ad_trk_step;
  wire [3:0] ad_trk_step_up;
  wire [4*20-1:0] ad_trk_corr;
  wire [4*16-1:0] ad_trk_view;

  zm_adapt_trk #(
      .NADAPT(NADAPT)
  ) u_trk (
      .clk          (clk),
      .rst_n        (rst_n),
      .tk_valid     (ad_bl_pair_valid && ad_bl_side_pair[0]),
      .tk_mu        (ad_bl_side_pair[ZM_MU_SHIFT_W:1]),
      .tk_dp        (ad_bl_dp),
      .tk_w_re      (ad_bl_w_re),
      .tk_w_im      (ad_bl_w_im),
      .tk_a         (ad_trk_view[0+:32]),
      .tk_b         (ad_trk_view[32+:32]),
      .tk_step_valid(ad_trk_step_valid),
      .tk_step      (ad_trk_step),
      .tk_step_up   (ad_trk_step_up)
  );

  zm_adapt_norm u_trk_norm (
      .clk      (clk),
      .nm_a     (ad_trk_view[0+:32]),
      .nm_b     (ad_trk_view[32+:32]),
      .nm_corr_a(ad_trk_corr[0+:40]),
      .nm_corr_b(ad_trk_corr[40+:40])
  );

  assign ad_trk_we = ad_trk_step_valid && ad_adapt_en && ad_trk_en && !ad_suspended;

  // rotation step with Q = (M G)^H
  wire [4*MM_W-1:0] ad_mg_re;
  wire [4*MM_W-1:0] ad_mg_im;
  reg [4*16-1:0] ad_back_re;
  reg [4*16-1:0] ad_back_im;
  wire ad_rot_step_valid;
  wire [4*27-1:0] ad_rot_step;
  wire [3:0] ad_rot_step_up;
  wire [4*20-1:0] ad_rot_corr;
  wire [4*16-1:0] ad_rot_view;
  wire [4*LANES_W-1:0] ad_centre_reg;
  wire [4*LANES_W-1:0] ad_centre_reg_now;

  zm_adapt_matmul u_mg (
      .clk    (clk),
      .mm_a_re(ad_trk_re),
      .mm_a_im(ad_trk_im),
      .mm_b_re(ad_gain_re),
      .mm_b_im(ad_gain_im),
      .mm_p_re(ad_mg_re),
      .mm_p_im(ad_mg_im)
  );

  genvar element;
  generate
    for (element = 0; element < 4; element = element + 1) begin : g_back
      localparam integer TRANSPOSED = 2 * (element % 2) + element / 2;
      always @(posedge clk) begin
        ad_back_re[element*16+:16] <= back_round($signed(ad_mg_re[TRANSPOSED*MM_W+:MM_W]));
        ad_back_im[element*16+:16] <= back_round(-$signed(ad_mg_im[TRANSPOSED*MM_W+:MM_W]));
      end
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_centre
      localparam integer SLOT = (lane * NTAPS + CENTRE) * SW;
      assign ad_centre_reg_now[0*LANES_W+lane*SW+:SW] = mi_reg_xi[SLOT+:SW];
      assign ad_centre_reg_now[1*LANES_W+lane*SW+:SW] = mi_reg_xq[SLOT+:SW];
      assign ad_centre_reg_now[2*LANES_W+lane*SW+:SW] = mi_reg_yi[SLOT+:SW];
      assign ad_centre_reg_now[3*LANES_W+lane*SW+:SW] = mi_reg_yq[SLOT+:SW];
    end
  endgenerate

  zm_delay #(
      .WIDTH(4 * LANES_W),
      .DEPTH(CENTRE_REG_LAT)
  ) u_centre_delay (
      .clk   (clk),
      .dl_in (ad_centre_reg_now),
      .dl_out(ad_centre_reg)
  );

  zm_adapt_rot #(
      .P     (P),
      .NADAPT(NADAPT)
  ) u_rot (
      .clk           (clk),
      .rst_n         (rst_n),
      .rt_rate_we    (ad_rot_we),
      .rt_rate_double(ad_trk_en && !ad_state_locking),
      .rt_rate_clear (ad_exec_clear || !ad_adapt_en || !ad_rot_en),
      .rt_valid      (ad_bl_err_valid && ad_bl_side_err[0]),
      .rt_mu         (ad_bl_side_err[SIDE_TRK+:ZM_MU_SHIFT_W]),
      .rt_ex_re      (ad_bl_cx_re),
      .rt_ex_im      (ad_bl_cx_im),
      .rt_ey_re      (ad_bl_cy_re),
      .rt_ey_im      (ad_bl_cy_im),
      .rt_ux_re      (ad_centre_reg[0*LANES_W+:LANES_W]),
      .rt_ux_im      (ad_centre_reg[1*LANES_W+:LANES_W]),
      .rt_uy_re      (ad_centre_reg[2*LANES_W+:LANES_W]),
      .rt_uy_im      (ad_centre_reg[3*LANES_W+:LANES_W]),
      .rt_back_re    (ad_back_re),
      .rt_back_im    (ad_back_im),
      .rt_c          (ad_rot_view[0+:32]),
      .rt_d          (ad_rot_view[32+:32]),
      .rt_step_valid (ad_rot_step_valid),
      .rt_step       (ad_rot_step),
      .rt_step_up    (ad_rot_step_up)
  );

  zm_adapt_norm u_rot_norm (
      .clk      (clk),
      .nm_a     (ad_rot_view[0+:32]),
      .nm_b     (ad_rot_view[32+:32]),
      .nm_corr_a(ad_rot_corr[0+:40]),
      .nm_corr_b(ad_rot_corr[40+:40])
  );

  assign ad_rot_we = ad_rot_step_valid && ad_adapt_en && ad_rot_en && !ad_suspended;

  // decision-directed error from the cpr beat before the hold
  wire ad_dd_err_valid;
  wire [LANES_W-1:0] ad_dd_ex_re;
  wire [LANES_W-1:0] ad_dd_ex_im;
  wire [LANES_W-1:0] ad_dd_ey_re;
  wire [LANES_W-1:0] ad_dd_ey_im;
  wire [PTR_W+ZM_MU_SHIFT_W-1:0] ad_dd_side;

  zm_adapt_dd #(
      .NADAPT(NADAPT)
  ) u_dd (
      .clk         (clk),
      .rst_n       (rst_n),
      .dd_fo_valid (fo_valid),
      .dd_fo_phase (fo_phase),
      .dd_valid    (cp_pre_valid),
      .dd_qam      (ad_cp_fields[ZM_MU_W]),
      .dd_plt      (cp_pre_tag[ZM_TAG_PLT]),
      .dd_ref_en   (ad_state_ref),
      .dd_ref_x    (cp_pre_tag[ZM_TAG_REFX+:2]),
      .dd_ref_y    (cp_pre_tag[ZM_TAG_REFY+:2]),
      .dd_xi       (cp_pre_xi[LANES_W-1:0]),
      .dd_xq       (cp_pre_xq[LANES_W-1:0]),
      .dd_yi       (cp_pre_yi[LANES_W-1:0]),
      .dd_yq       (cp_pre_yq[LANES_W-1:0]),
      .dd_phase_x  (cp_pre_phase_x[NADAPT*10-1:0]),
      .dd_phase_y  (cp_pre_phase_y[NADAPT*10-1:0]),
      .dd_err_valid(ad_dd_err_valid),
      .dd_ex_re    (ad_dd_ex_re),
      .dd_ex_im    (ad_dd_ex_im),
      .dd_ey_re    (ad_dd_ey_re),
      .dd_ey_im    (ad_dd_ey_im)
  );

  zm_delay #(
      .WIDTH(PTR_W + ZM_MU_SHIFT_W),
      .DEPTH(DD_ERR_LAT)
  ) u_dd_side (
      .clk   (clk),
      .dl_in ({ad_cp_count_q, ad_cp_fields[ZM_MU_DD+:ZM_MU_SHIFT_W]}),
      .dl_out(ad_dd_side)
  );

  // FIR error source, chosen by the state when the error is ready
  wire ad_src_dd = ad_state_fir_dd && ad_dd_err_valid;
  wire ad_src_blind = ad_state_fir_blind && ad_bl_err_valid;
  wire ad_src_valid = ad_src_dd || ad_src_blind;
  wire [1:0] ad_src_mode = ad_src_dd ? MODE_DD : ad_bl_side_err[1] ? MODE_RDE : MODE_CMA;
  wire [3:0] ad_src_mu = ad_src_dd ? ad_dd_side[ZM_MU_SHIFT_W-1:0] :
      ad_bl_side_err[1] ? ad_bl_side_err[SIDE_RDE+:ZM_MU_SHIFT_W] :
      ad_bl_side_err[SIDE_CMA+:ZM_MU_SHIFT_W];
  wire [PTR_W-1:0] ad_src_ptr = ad_src_dd ? ad_dd_side[ZM_MU_SHIFT_W+:PTR_W] :
      ad_bl_side_err[SIDE_PTR+:PTR_W];
  wire ad_src_floor = !ad_src_dd && !ad_bl_side_err[1] && ad_bl_side_err[SIDE_QAM];

  wire [LANES_W-1:0] ad_fx_re;
  wire [LANES_W-1:0] ad_fx_im;
  wire [LANES_W-1:0] ad_fy_re;
  wire [LANES_W-1:0] ad_fy_im;

  zm_adapt_back #(
      .NADAPT(NADAPT)
  ) u_back (
      .clk      (clk),
      .bk_trk_re(ad_trk_re),
      .bk_trk_im(ad_trk_im),
      .bk_ex_re (ad_src_dd ? ad_dd_ex_re : ad_bl_ex_re),
      .bk_ex_im (ad_src_dd ? ad_dd_ex_im : ad_bl_ex_im),
      .bk_ey_re (ad_src_dd ? ad_dd_ey_re : ad_bl_ey_re),
      .bk_ey_im (ad_src_dd ? ad_dd_ey_im : ad_bl_ey_im),
      .bk_fx_re (ad_fx_re),
      .bk_fx_im (ad_fx_im),
      .bk_fy_re (ad_fy_re),
      .bk_fy_im (ad_fy_im)
  );

  reg [BACK_LAT-1:0] ad_src_valid_q;
  reg [2*BACK_LAT-1:0] ad_src_mode_q;
  reg [4*BACK_LAT-1:0] ad_src_mu_q;
  reg [BACK_LAT-1:0] ad_src_floor_q;
  reg [PTR_W*(BACK_LAT-1)-1:0] ad_src_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_src_valid_q <= {BACK_LAT{1'b0}};
    end else begin
      ad_src_valid_q <= {ad_src_valid_q[BACK_LAT-2:0], ad_src_valid};
    end
  end

  always @(posedge clk) begin
    ad_src_mode_q  <= {ad_src_mode_q[2*(BACK_LAT-1)-1:0], ad_src_mode};
    ad_src_mu_q    <= {ad_src_mu_q[4*(BACK_LAT-1)-1:0], ad_src_mu};
    ad_src_floor_q <= {ad_src_floor_q[BACK_LAT-2:0], ad_src_floor};
    ad_src_ptr_q   <= {ad_src_ptr_q[PTR_W*(BACK_LAT-2)-1:0], ad_src_ptr};
  end

  // regressors of the beat whose error is ready
  localparam REG_W = NADAPT * NTAPS * SW;
  wire [REG_W-1:0] ad_rd_xi;
  wire [REG_W-1:0] ad_rd_xq;
  wire [REG_W-1:0] ad_rd_yi;
  wire [REG_W-1:0] ad_rd_yq;

  zm_adapt_hist #(
      .NADAPT(NADAPT),
      .NTAPS (NTAPS)
  ) u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .hs_wr    (mi_reg_valid),
      .hs_xi    (mi_reg_xi),
      .hs_xq    (mi_reg_xq),
      .hs_yi    (mi_reg_yi),
      .hs_yq    (mi_reg_yq),
      .hs_rd_ptr(ad_src_ptr_q[PTR_W*(BACK_LAT-1)-1-:PTR_W]),
      .hs_rd_xi (ad_rd_xi),
      .hs_rd_xq (ad_rd_xq),
      .hs_rd_yi (ad_rd_yi),
      .hs_rd_yq (ad_rd_yq)
  );

  // FIR gradient, block sums and convergence
  wire ad_grad_clear = ad_suspended || seq_clear || !ad_adapt_en;
  wire ad_grad_end;
  wire [1:0] ad_grad_mode;
  wire [4*NTAPS*BLK_W-1:0] ad_delta_re;
  wire [4*NTAPS*BLK_W-1:0] ad_delta_im;
  wire [15:0] ad_power;
  wire [7:0] ad_conv_count;

  zm_adapt_grad #(
      .NADAPT(NADAPT),
      .NTAPS (NTAPS)
  ) u_grad (
      .clk        (clk),
      .rst_n      (rst_n),
      .gr_valid   (ad_src_valid_q[BACK_LAT-1]),
      .gr_mode    (ad_src_mode_q[2*BACK_LAT-1-:2]),
      .gr_mu      (ad_src_mu_q[4*BACK_LAT-1-:4]),
      .gr_floor   (ad_src_floor_q[BACK_LAT-1]),
      .gr_fx_re   (ad_fx_re),
      .gr_fx_im   (ad_fx_im),
      .gr_fy_re   (ad_fy_re),
      .gr_fy_im   (ad_fy_im),
      .gr_rx_re   (ad_rd_xi),
      .gr_rx_im   (ad_rd_xq),
      .gr_ry_re   (ad_rd_yi),
      .gr_ry_im   (ad_rd_yq),
      .gr_clear   (ad_grad_clear),
      .gr_block   (ad_block),
      .gr_thr     (cfg_adapt_thr[ZM_ADAPT_THR_CMA+:ZM_ADAPT_THR_W]),
      .gr_dd_thr  (cfg_adapt_thr[ZM_ADAPT_THR_DD+:ZM_ADAPT_THR_W]),
      .gr_end     (ad_grad_end),
      .gr_end_mode(ad_grad_mode),
      .gr_delta_re(ad_delta_re),
      .gr_delta_im(ad_delta_im),
      .gr_power   (ad_power),
      .gr_count   (ad_conv_count)
  );

  assign ad_fir_we = ad_grad_end && ad_adapt_en && ad_fir_en && !ad_suspended;

  // coefficient accumulators
  zm_adapt_store #(
      .P    (P),
      .NTAPS(NTAPS),
      .BLK_W(BLK_W)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .st_exec_clear  (ad_exec_clear),
      .st_exec_reseed (ad_exec_reseed),
      .st_exec_swap   (ad_exec_swap),
      .st_exec_yshift (ad_exec_yshift),
      .st_yshift_step (ad_yshift_step_q),
      .st_exec_center (ad_exec_center),
      .st_center_late (ad_center_late_q),
      .st_win_tap_we  (ad_win_write && ad_win_is_tap),
      .st_win_trk_we  (ad_win_write && ad_win_is_trk),
      .st_win_rot_we  (ad_win_write && ad_win_is_rot),
      .st_win_filter  (ad_win_filter),
      .st_win_tap     (ad_win_tap),
      .st_win_element (ad_win_element),
      .st_win_wdata   (ad_win_wdata),
      .st_fir_we      (ad_fir_we),
      .st_fir_delta_re(ad_delta_re),
      .st_fir_delta_im(ad_delta_im),
      .st_fir_leak    (ad_leak),
      .st_active_mask (ad_active_mask),
      .st_trk_we      (ad_trk_we),
      .st_trk_step    (ad_trk_step),
      .st_trk_up      (ad_trk_step_up),
      .st_trk_corr    (ad_trk_corr),
      .st_rot_we      (ad_rot_we),
      .st_rot_step    (ad_rot_step),
      .st_rot_up      (ad_rot_step_up),
      .st_rot_corr    (ad_rot_corr),
      .st_taps_re     (ad_taps_re),
      .st_taps_im     (ad_taps_im),
      .st_trk_re      (ad_trk_re),
      .st_trk_im      (ad_trk_im),
      .st_rot_re      (ad_rot_re),
      .st_rot_im      (ad_rot_im),
      .st_trk_view    (ad_trk_view),
      .st_rot_view    (ad_rot_view)
  );

  // tap centroid
  zm_adapt_cent #(
      .NTAPS(NTAPS)
  ) u_cent (
      .clk       (clk),
      .rst_n     (rst_n),
      .ct_taps_re(ad_taps_re),
      .ct_taps_im(ad_taps_im),
      .ct_moment (ad_moment),
      .ct_energy (ad_energy),
      .ct_late   (ad_cent_late),
      .ct_early  (ad_cent_early)
  );

  // active tap count, switched by the mimo output token
  generate
    for (element = 0; element < NTAPS; element = element + 1) begin : g_mask
      localparam integer DISTANCE = (element > CENTRE) ? element - CENTRE : CENTRE - element;
      if (DISTANCE == 0) begin : g_centre
        assign ad_pend_mask[element] = 1'b1;
      end else begin : g_outer
        assign ad_pend_mask[element] = (cm_pend_taps[ZM_TAPS_W-1:1] >= DISTANCE[ZM_TAPS_W-2:0]);
      end
    end
  endgenerate

  zm_commit_stage #(
      .WIDTH      (NTAPS),
      .LAT        (0),
      .RESET_VALUE({NTAPS{1'b1}})
  ) u_taps_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(mi_valid),
      .cs_tok  (mi_tag[ZM_TAG_TOK]),
      .cs_pend (ad_pend_mask),
      .cs_value(ad_active_mask)
  );

  // singular 2x2 response
  zm_adapt_det #(
      .NTAPS(NTAPS)
  ) u_det (
      .clk             (clk),
      .rst_n           (rst_n),
      .dt_taps_re      (ad_taps_re),
      .dt_taps_im      (ad_taps_im),
      .dt_mask         (ad_active_mask),
      .dt_enable       (ad_adapt_en),
      .dt_threshold    (cfg_adapt_ctrl[ZM_ADAPT_SING_THR+:ZM_ADAPT_SING_THR_W]),
      .dt_singular     (ad_det_singular),
      .dt_singular_rise(ad_singular),
      .dt_mag          (ad_det_mag),
      .dt_gain_re      (ad_gain_re),
      .dt_gain_im      (ad_gain_im)
  );

  // Above P = 8 the decision-directed blocks of the count must also span
  // DD_SETTLE_BEATS, so DD and LOCKED follow a settled FIR however short
  // CPR was.
  wire ad_dd_settled;
  generate
    if (P > 8) begin : g_dd_settle
      wire [2:0] ad_block_log = (ad_block > 3'd4) ? 3'd4 : ad_block;
      assign ad_dd_settled = ad_conv_count >= (DD_SETTLE_BEATS >> ad_block_log);
    end else begin : g_no_dd_settle
      assign ad_dd_settled = 1'b1;
    end
  endgenerate

  // convergence level and status words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_converged <= 1'b0;
      ad_owner_q   <= 1'b0;
    end else begin
      ad_owner_q <= ad_adapt_en;
      ad_converged <= !ad_adapt_en || (ad_state_blind && (ad_conv_count >= ad_conv_blocks) &&
          ((ad_grad_mode != MODE_DD) || ad_dd_settled));
    end
  end

  assign ad_status[ZM_AD_STATUS_OWNER] = ad_owner_q;
  assign ad_status[ZM_AD_STATUS_SINGULAR] = ad_det_singular;
  assign ad_status[ZM_AD_STATUS_BUSY] = ad_busy;
  assign ad_status[ZM_AD_STATUS_YSHIFT-1] = 1'b0;
  assign ad_status[ZM_AD_STATUS_YSHIFT+:YSHIFT_W] = ad_yshift_count_q;
  assign ad_status[ZM_AD_STATUS_DET-1:ZM_AD_STATUS_YSHIFT+YSHIFT_W] = 8'd0;
  assign ad_status[ZM_AD_STATUS_DET+:16] = ad_det_mag;

  assign ad_err[ZM_AD_ERR_POWER+:16] = ad_power;
  assign ad_err[ZM_AD_ERR_COUNT+:8] = ad_conv_count;
  assign ad_err[ZM_AD_ERR_MODE+:2] = ad_grad_mode;
  assign ad_err[ZM_AD_ERR_CSHIFT-1:ZM_AD_ERR_MODE+2] = 2'd0;
  assign ad_err[ZM_AD_ERR_CSHIFT+:YSHIFT_W] = ad_center_count_q;

  assign ad_centroid[ZM_AD_CENTROID_MOMENT+:16] = sat16(
      $signed({{6{ad_moment[27]}}, ad_moment}) >>> 4
  );
  assign ad_centroid[ZM_AD_CENTROID_ENERGY+:16] = (ad_energy[27:4] > 24'd65535) ? 16'hFFFF :
      ad_energy[19:4];


  // rne_12 and saturation of M G
  function [15:0] back_round;
    input signed [MM_W-1:0] value;
    reg up;
    reg signed [MM_W-1:0] shifted;
    begin
      up = value[11] && (value[12] || (value[10:0] != 0));
      shifted = (value >>> 12) + $signed({{(MM_W - 1) {1'b0}}, up});
      back_round = sat16(shifted);
    end
  endfunction

  function [15:0] sat16;
    input signed [MM_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16 = 16'h7FFF;
      end else if (value < -32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

endmodule

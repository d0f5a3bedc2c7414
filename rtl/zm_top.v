// Zermatt-DSP top level

module zm_top #(
    parameter P = 64,
    parameter NTAPS = 15,
    parameter NPHASES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire adc_valid,
    input wire [2*P*8-1:0] adc_xi,
    input wire [2*P*8-1:0] adc_xq,
    input wire [2*P*8-1:0] adc_yi,
    input wire [2*P*8-1:0] adc_yq,

    output wire [16:0] synth_freq,
    output wire synth_valid,

    output wire llr_valid,
    output wire llr_sof,
    output wire llr_format,
    output wire [2*P*4*6-1:0] llr_data,

    input wire [15:0] paddr,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,

    output wire irq
);

  // The shared include files declare constants for every unit, and the top
  // level uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "zm_params.vh"
  `include "zm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire rst_sync_n;

  // static configuration
  wire [31:0] cfg_ctrl;
  wire [31:0] cfg_ing_skew;
  wire [31:0] cfg_ing_dc;
  wire [31:0] cfg_ing_gsop;
  wire [31:0] cfg_ing_agc;
  wire [31:0] cfg_tr_ctrl;
  wire [31:0] cfg_tr_path;
  wire [31:0] cfg_adapt_ctrl;
  wire [31:0] cfg_adapt_thr;
  wire [31:0] cfg_sync_ctrl;
  wire [31:0] cfg_sync_seed_x;
  wire [31:0] cfg_sync_seed_y;
  wire [31:0] cfg_foe_ctrl;
  wire [31:0] cfg_cpr_ctrl;
  wire [31:0] cfg_demap_ctrl;
  wire [31:0] cfg_mon_los;
  wire [31:0] cfg_mon_watchdog;
  wire [31:0] cfg_mon_lol;
  wire [31:0] cfg_mon_meas;
  wire [31:0] cfg_mon_cap_ctrl;
  wire [ZM_MON_CMD_W-1:0] cfg_mon_cap_cmd;

  // pending bank and token
  wire [ZM_FMT_W-1:0] cm_pend_format;
  wire [ZM_BANK_W-1:0] cm_pend_cd_bank;
  wire [ZM_TAPS_W-1:0] cm_pend_taps;
  wire [ZM_MU_W-1:0] cm_pend_mu;
  wire [ZM_GAIN_W-1:0] cm_pend_tr_gain;
  wire [ZM_GAIN_W-1:0] cm_pend_foe_gain;
  wire [ZM_NPH_W-1:0] cm_pend_nphase;
  wire cm_tok;
  wire [ZM_SB_LANE_W-1:0] cm_tok_lane;
  wire cm_bank_lock;

  // sequencer
  wire [ZM_SEQ_W-1:0] seq_state;
  wire seq_clear;
  wire seq_reseed;

  // unit windows
  wire cd_win_req;
  wire cd_win_we;
  wire [ZM_WIN_AW-1:0] cd_win_addr;
  wire [31:0] cd_win_wdata;
  wire cd_win_ack;
  wire [31:0] cd_win_rdata;
  wire cd_win_err;
  wire ad_win_req;
  wire ad_win_we;
  wire [ZM_WIN_AW-1:0] ad_win_addr;
  wire [31:0] ad_win_wdata;
  wire ad_win_ack;
  wire [31:0] ad_win_rdata;
  wire ad_win_err;
  wire mo_win_req;
  wire mo_win_we;
  wire [ZM_WIN_AW-1:0] mo_win_addr;
  wire [31:0] mo_win_wdata;
  wire mo_win_ack;
  wire [31:0] mo_win_rdata;
  wire mo_win_err;

  // ingress output
  wire ig_valid;
  wire [ZM_SAMP_BUS-1:0] ig_xi;
  wire [ZM_SAMP_BUS-1:0] ig_xq;
  wire [ZM_SAMP_BUS-1:0] ig_yi;
  wire [ZM_SAMP_BUS-1:0] ig_yq;
  wire [ZM_SB_W-1:0] ig_sb;
  wire ig_stat_valid;
  wire [31:0] ig_power_x;
  wire [31:0] ig_power_y;
  wire [15:0] ig_clip_x;
  wire [15:0] ig_clip_y;

  // cdeq output
  wire cd_valid;
  wire [ZM_SAMP_BUS-1:0] cd_xi;
  wire [ZM_SAMP_BUS-1:0] cd_xq;
  wire [ZM_SAMP_BUS-1:0] cd_yi;
  wire [ZM_SAMP_BUS-1:0] cd_yq;
  wire [ZM_SB_W-1:0] cd_sb;

  // timing recovery output
  wire tr_valid;
  wire [ZM_SAMP_BUS-1:0] tr_xi;
  wire [ZM_SAMP_BUS-1:0] tr_xq;
  wire [ZM_SAMP_BUS-1:0] tr_yi;
  wire [ZM_SAMP_BUS-1:0] tr_yq;
  wire [ZM_SB_W-1:0] tr_sb;
  wire tr_lock;
  wire [15:0] tr_slip_count;
  wire [31:0] tr_status;

  // equalizer output
  wire mi_valid;
  wire [ZM_SYM_BUS-1:0] mi_xi;
  wire [ZM_SYM_BUS-1:0] mi_xq;
  wire [ZM_SYM_BUS-1:0] mi_yi;
  wire [ZM_SYM_BUS-1:0] mi_yq;
  wire [ZM_TAG_W-1:0] mi_tag;
  wire [ZM_LANE_W-1:0] mi_shift;
  wire mi_reg_valid;
  wire [ZM_NADAPT*NTAPS*ZM_SW-1:0] mi_reg_xi;
  wire [ZM_NADAPT*NTAPS*ZM_SW-1:0] mi_reg_xq;
  wire [ZM_NADAPT*NTAPS*ZM_SW-1:0] mi_reg_yi;
  wire [ZM_NADAPT*NTAPS*ZM_SW-1:0] mi_reg_yq;

  // adaptation
  wire [4*NTAPS*ZM_TAP_W-1:0] ad_taps_re;
  wire [4*NTAPS*ZM_TAP_W-1:0] ad_taps_im;
  wire ad_taps_load;
  wire ad_taps_mark;
  wire [4*ZM_TAP_W-1:0] ad_trk_re;
  wire [4*ZM_TAP_W-1:0] ad_trk_im;
  wire ad_trk_load;
  wire [4*ZM_TAP_W-1:0] ad_rot_re;
  wire [4*ZM_TAP_W-1:0] ad_rot_im;
  wire ad_rot_load;
  wire ad_converged;
  wire ad_singular;
  wire ad_reseed_done;
  wire [31:0] ad_status;
  wire [31:0] ad_err;
  wire [31:0] ad_centroid;

  // frame synchronization
  wire sy_valid;
  wire [ZM_SYM_BUS-1:0] sy_xi;
  wire [ZM_SYM_BUS-1:0] sy_xq;
  wire [ZM_SYM_BUS-1:0] sy_yi;
  wire [ZM_SYM_BUS-1:0] sy_yq;
  wire [ZM_TAG_W-1:0] sy_tag;
  wire [ZM_LANE_W-1:0] sy_shift;
  wire sy_shift_req;
  wire sy_swap_req;
  wire [2:0] sy_yshift;
  wire sy_yshift_req;
  wire sy_corr_valid;
  wire [31:0] sy_corr_re;
  wire [31:0] sy_corr_im;
  wire [1:0] sy_quad_x;
  wire [1:0] sy_quad_y;
  wire sy_quad_valid;
  wire sy_found;
  wire sy_frame_ok;
  wire sy_frame_miss;
  wire sy_rebase;
  wire [31:0] sy_status;
  wire [31:0] sy_misses;

  // frequency offset
  wire fo_valid;
  wire [ZM_SYM_BUS-1:0] fo_xi;
  wire [ZM_SYM_BUS-1:0] fo_xq;
  wire [ZM_SYM_BUS-1:0] fo_yi;
  wire [ZM_SYM_BUS-1:0] fo_yq;
  wire [ZM_TAG_W-1:0] fo_tag;
  wire fo_coarse_done;
  wire fo_lock;
  wire [31:0] fo_freq;
  wire [ZM_NADAPT*ZM_PHASE_W-1:0] fo_phase;

  // cpr beat before the hold, for the decision-directed error
  wire cp_pre_valid;
  wire [ZM_SYM_BUS-1:0] cp_pre_xi;
  wire [ZM_SYM_BUS-1:0] cp_pre_xq;
  wire [ZM_SYM_BUS-1:0] cp_pre_yi;
  wire [ZM_SYM_BUS-1:0] cp_pre_yq;
  wire [P*ZM_PHASE_W-1:0] cp_pre_phase_x;
  wire [P*ZM_PHASE_W-1:0] cp_pre_phase_y;
  wire [ZM_TAG_W-1:0] cp_pre_tag;

  // phase recovery
  wire cp_valid;
  wire [ZM_SYM_BUS-1:0] cp_xi;
  wire [ZM_SYM_BUS-1:0] cp_xq;
  wire [ZM_SYM_BUS-1:0] cp_yi;
  wire [ZM_SYM_BUS-1:0] cp_yq;
  wire [ZM_TAG_W-1:0] cp_tag;
  wire cp_lock;
  wire cp_uncorrectable;
  wire [31:0] cp_status;

  // demapper
  wire dm_tok;
  wire [31:0] dm_sigma_x;
  wire [31:0] dm_sigma_y;

  // monitor
  wire mo_los;
  wire mo_watchdog;
  wire mo_lol;
  wire [31:0] mo_status;
  wire [32*ZM_MON_RO_N-1:0] mo_regs;

  // reset release
  zm_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  zm_ctl #(
      .P(P),
      .NTAPS(NTAPS),
      .NPHASES(NPHASES)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg_ctrl(cfg_ctrl),
      .cfg_ing_skew(cfg_ing_skew),
      .cfg_ing_dc(cfg_ing_dc),
      .cfg_ing_gsop(cfg_ing_gsop),
      .cfg_ing_agc(cfg_ing_agc),
      .cfg_tr_ctrl(cfg_tr_ctrl),
      .cfg_tr_path(cfg_tr_path),
      .cfg_adapt_ctrl(cfg_adapt_ctrl),
      .cfg_adapt_thr(cfg_adapt_thr),
      .cfg_sync_ctrl(cfg_sync_ctrl),
      .cfg_sync_seed_x(cfg_sync_seed_x),
      .cfg_sync_seed_y(cfg_sync_seed_y),
      .cfg_foe_ctrl(cfg_foe_ctrl),
      .cfg_cpr_ctrl(cfg_cpr_ctrl),
      .cfg_demap_ctrl(cfg_demap_ctrl),
      .cfg_mon_los(cfg_mon_los),
      .cfg_mon_watchdog(cfg_mon_watchdog),
      .cfg_mon_lol(cfg_mon_lol),
      .cfg_mon_meas(cfg_mon_meas),
      .cfg_mon_cap_ctrl(cfg_mon_cap_ctrl),
      .cfg_mon_cap_cmd(cfg_mon_cap_cmd),
      .cm_pend_format(cm_pend_format),
      .cm_pend_cd_bank(cm_pend_cd_bank),
      .cm_pend_taps(cm_pend_taps),
      .cm_pend_mu(cm_pend_mu),
      .cm_pend_tr_gain(cm_pend_tr_gain),
      .cm_pend_foe_gain(cm_pend_foe_gain),
      .cm_pend_nphase(cm_pend_nphase),
      .cm_tok(cm_tok),
      .cm_tok_lane(cm_tok_lane),
      .cm_bank_lock(cm_bank_lock),
      .adc_valid(adc_valid),
      .mi_valid(mi_valid),
      .mi_tag(mi_tag),
      .mi_shift(mi_shift),
      .sy_valid(sy_valid),
      .sy_tag(sy_tag),
      .dm_tok(dm_tok),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .seq_reseed(seq_reseed),
      .cd_win_req(cd_win_req),
      .cd_win_we(cd_win_we),
      .cd_win_addr(cd_win_addr),
      .cd_win_wdata(cd_win_wdata),
      .cd_win_ack(cd_win_ack),
      .cd_win_rdata(cd_win_rdata),
      .cd_win_err(cd_win_err),
      .ad_win_req(ad_win_req),
      .ad_win_we(ad_win_we),
      .ad_win_addr(ad_win_addr),
      .ad_win_wdata(ad_win_wdata),
      .ad_win_ack(ad_win_ack),
      .ad_win_rdata(ad_win_rdata),
      .ad_win_err(ad_win_err),
      .mo_win_req(mo_win_req),
      .mo_win_we(mo_win_we),
      .mo_win_addr(mo_win_addr),
      .mo_win_wdata(mo_win_wdata),
      .mo_win_ack(mo_win_ack),
      .mo_win_rdata(mo_win_rdata),
      .mo_win_err(mo_win_err),
      .ig_power_x(ig_power_x),
      .ig_power_y(ig_power_y),
      .ig_clip_x(ig_clip_x),
      .ig_clip_y(ig_clip_y),
      .tr_lock(tr_lock),
      .tr_slip_count(tr_slip_count),
      .tr_status(tr_status),
      .synth_freq(synth_freq),
      .ad_converged(ad_converged),
      .ad_singular(ad_singular),
      .ad_reseed_done(ad_reseed_done),
      .ad_status(ad_status),
      .ad_err(ad_err),
      .ad_centroid(ad_centroid),
      .sy_found(sy_found),
      .sy_frame_ok(sy_frame_ok),
      .sy_frame_miss(sy_frame_miss),
      .sy_rebase(sy_rebase),
      .sy_status(sy_status),
      .sy_misses(sy_misses),
      .fo_coarse_done(fo_coarse_done),
      .fo_lock(fo_lock),
      .fo_freq(fo_freq),
      .cp_lock(cp_lock),
      .cp_uncorrectable(cp_uncorrectable),
      .cp_status(cp_status),
      .dm_sigma_x(dm_sigma_x),
      .dm_sigma_y(dm_sigma_y),
      .mo_los(mo_los),
      .mo_watchdog(mo_watchdog),
      .mo_lol(mo_lol),
      .mo_status(mo_status),
      .mo_regs(mo_regs)
  );

  zm_ingress #(
      .P(P)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .cm_tok(cm_tok),
      .cm_tok_lane(cm_tok_lane),
      .cfg_ing_skew(cfg_ing_skew),
      .cfg_ing_dc(cfg_ing_dc),
      .cfg_ing_gsop(cfg_ing_gsop),
      .cfg_ing_agc(cfg_ing_agc),
      .seq_clear(seq_clear),
      .ig_valid(ig_valid),
      .ig_xi(ig_xi),
      .ig_xq(ig_xq),
      .ig_yi(ig_yi),
      .ig_yq(ig_yq),
      .ig_sb(ig_sb),
      .ig_stat_valid(ig_stat_valid),
      .ig_power_x(ig_power_x),
      .ig_power_y(ig_power_y),
      .ig_clip_x(ig_clip_x),
      .ig_clip_y(ig_clip_y)
  );

  zm_cdeq #(
      .P(P)
  ) u_cdeq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ig_valid(ig_valid),
      .ig_xi(ig_xi),
      .ig_xq(ig_xq),
      .ig_yi(ig_yi),
      .ig_yq(ig_yq),
      .ig_sb(ig_sb),
      .cm_pend_cd_bank(cm_pend_cd_bank),
      .cm_bank_lock(cm_bank_lock),
      .cd_win_req(cd_win_req),
      .cd_win_we(cd_win_we),
      .cd_win_addr(cd_win_addr),
      .cd_win_wdata(cd_win_wdata),
      .cd_win_ack(cd_win_ack),
      .cd_win_rdata(cd_win_rdata),
      .cd_win_err(cd_win_err),
      .cd_valid(cd_valid),
      .cd_xi(cd_xi),
      .cd_xq(cd_xq),
      .cd_yi(cd_yi),
      .cd_yq(cd_yq),
      .cd_sb(cd_sb)
  );

  zm_tr #(
      .P(P)
  ) u_tr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cd_valid(cd_valid),
      .cd_xi(cd_xi),
      .cd_xq(cd_xq),
      .cd_yi(cd_yi),
      .cd_yq(cd_yq),
      .cd_sb(cd_sb),
      .cm_pend_tr_gain(cm_pend_tr_gain),
      .cfg_tr_ctrl(cfg_tr_ctrl),
      .cfg_tr_path(cfg_tr_path),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .tr_valid(tr_valid),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .tr_sb(tr_sb),
      .synth_freq(synth_freq),
      .synth_valid(synth_valid),
      .tr_lock(tr_lock),
      .tr_slip_count(tr_slip_count),
      .tr_status(tr_status)
  );

  zm_mimo #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_mimo (
      .clk(clk),
      .rst_n(rst_sync_n),
      .tr_valid(tr_valid),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .tr_sb(tr_sb),
      .cm_pend_taps(cm_pend_taps),
      .sy_shift(sy_shift),
      .sy_shift_req(sy_shift_req),
      .ad_taps_re(ad_taps_re),
      .ad_taps_im(ad_taps_im),
      .ad_taps_load(ad_taps_load),
      .ad_taps_mark(ad_taps_mark),
      .ad_trk_re(ad_trk_re),
      .ad_trk_im(ad_trk_im),
      .ad_trk_load(ad_trk_load),
      .ad_rot_re(ad_rot_re),
      .ad_rot_im(ad_rot_im),
      .ad_rot_load(ad_rot_load),
      .mi_valid(mi_valid),
      .mi_xi(mi_xi),
      .mi_xq(mi_xq),
      .mi_yi(mi_yi),
      .mi_yq(mi_yq),
      .mi_tag(mi_tag),
      .mi_shift(mi_shift),
      .mi_reg_valid(mi_reg_valid),
      .mi_reg_xi(mi_reg_xi),
      .mi_reg_xq(mi_reg_xq),
      .mi_reg_yi(mi_reg_yi),
      .mi_reg_yq(mi_reg_yq)
  );

  zm_adapt #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .mi_valid(mi_valid),
      .mi_xi(mi_xi),
      .mi_xq(mi_xq),
      .mi_yi(mi_yi),
      .mi_yq(mi_yq),
      .mi_tag(mi_tag),
      .mi_reg_valid(mi_reg_valid),
      .mi_reg_xi(mi_reg_xi),
      .mi_reg_xq(mi_reg_xq),
      .mi_reg_yi(mi_reg_yi),
      .mi_reg_yq(mi_reg_yq),
      .fo_valid(fo_valid),
      .fo_phase(fo_phase),
      .cp_pre_valid(cp_pre_valid),
      .cp_pre_xi(cp_pre_xi),
      .cp_pre_xq(cp_pre_xq),
      .cp_pre_yi(cp_pre_yi),
      .cp_pre_yq(cp_pre_yq),
      .cp_pre_phase_x(cp_pre_phase_x),
      .cp_pre_phase_y(cp_pre_phase_y),
      .cp_pre_tag(cp_pre_tag),
      .cm_pend_taps(cm_pend_taps),
      .cm_pend_mu(cm_pend_mu),
      .cm_pend_format(cm_pend_format),
      .cfg_ctrl(cfg_ctrl),
      .cfg_adapt_ctrl(cfg_adapt_ctrl),
      .cfg_adapt_thr(cfg_adapt_thr),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .seq_reseed(seq_reseed),
      .sy_swap_req(sy_swap_req),
      .sy_yshift(sy_yshift),
      .sy_yshift_req(sy_yshift_req),
      .ad_win_req(ad_win_req),
      .ad_win_we(ad_win_we),
      .ad_win_addr(ad_win_addr),
      .ad_win_wdata(ad_win_wdata),
      .ad_win_ack(ad_win_ack),
      .ad_win_rdata(ad_win_rdata),
      .ad_win_err(ad_win_err),
      .ad_taps_re(ad_taps_re),
      .ad_taps_im(ad_taps_im),
      .ad_taps_load(ad_taps_load),
      .ad_taps_mark(ad_taps_mark),
      .ad_trk_re(ad_trk_re),
      .ad_trk_im(ad_trk_im),
      .ad_trk_load(ad_trk_load),
      .ad_rot_re(ad_rot_re),
      .ad_rot_im(ad_rot_im),
      .ad_rot_load(ad_rot_load),
      .ad_converged(ad_converged),
      .ad_singular(ad_singular),
      .ad_reseed_done(ad_reseed_done),
      .ad_status(ad_status),
      .ad_err(ad_err),
      .ad_centroid(ad_centroid)
  );

  zm_sync #(
      .P(P)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_sync_n),
      .mi_valid(mi_valid),
      .mi_xi(mi_xi),
      .mi_xq(mi_xq),
      .mi_yi(mi_yi),
      .mi_yq(mi_yq),
      .mi_tag(mi_tag),
      .mi_shift(mi_shift),
      .cp_valid(cp_valid),
      .cp_xi(cp_xi),
      .cp_xq(cp_xq),
      .cp_yi(cp_yi),
      .cp_yq(cp_yq),
      .cp_tag(cp_tag),
      .cfg_sync_ctrl(cfg_sync_ctrl),
      .cfg_sync_seed_x(cfg_sync_seed_x),
      .cfg_sync_seed_y(cfg_sync_seed_y),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .sy_valid(sy_valid),
      .sy_xi(sy_xi),
      .sy_xq(sy_xq),
      .sy_yi(sy_yi),
      .sy_yq(sy_yq),
      .sy_tag(sy_tag),
      .sy_shift(sy_shift),
      .sy_shift_req(sy_shift_req),
      .sy_swap_req(sy_swap_req),
      .sy_yshift(sy_yshift),
      .sy_yshift_req(sy_yshift_req),
      .sy_corr_valid(sy_corr_valid),
      .sy_corr_re(sy_corr_re),
      .sy_corr_im(sy_corr_im),
      .sy_quad_x(sy_quad_x),
      .sy_quad_y(sy_quad_y),
      .sy_quad_valid(sy_quad_valid),
      .sy_found(sy_found),
      .sy_frame_ok(sy_frame_ok),
      .sy_frame_miss(sy_frame_miss),
      .sy_rebase(sy_rebase),
      .sy_status(sy_status),
      .sy_misses(sy_misses)
  );

  zm_foe #(
      .P(P)
  ) u_foe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sy_valid(sy_valid),
      .sy_xi(sy_xi),
      .sy_xq(sy_xq),
      .sy_yi(sy_yi),
      .sy_yq(sy_yq),
      .sy_tag(sy_tag),
      .sy_corr_valid(sy_corr_valid),
      .sy_corr_re(sy_corr_re),
      .sy_corr_im(sy_corr_im),
      .cm_pend_foe_gain(cm_pend_foe_gain),
      .cfg_foe_ctrl(cfg_foe_ctrl),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .fo_valid(fo_valid),
      .fo_xi(fo_xi),
      .fo_xq(fo_xq),
      .fo_yi(fo_yi),
      .fo_yq(fo_yq),
      .fo_tag(fo_tag),
      .fo_coarse_done(fo_coarse_done),
      .fo_lock(fo_lock),
      .fo_freq(fo_freq),
      .fo_phase(fo_phase)
  );

  zm_cpr #(
      .P(P),
      .NPHASES(NPHASES)
  ) u_cpr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fo_valid(fo_valid),
      .fo_xi(fo_xi),
      .fo_xq(fo_xq),
      .fo_yi(fo_yi),
      .fo_yq(fo_yq),
      .fo_tag(fo_tag),
      .cm_pend_format(cm_pend_format),
      .cm_pend_nphase(cm_pend_nphase),
      .sy_quad_x(sy_quad_x),
      .sy_quad_y(sy_quad_y),
      .sy_quad_valid(sy_quad_valid),
      .cfg_cpr_ctrl(cfg_cpr_ctrl),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .cp_valid(cp_valid),
      .cp_xi(cp_xi),
      .cp_xq(cp_xq),
      .cp_yi(cp_yi),
      .cp_yq(cp_yq),
      .cp_tag(cp_tag),
      .cp_lock(cp_lock),
      .cp_uncorrectable(cp_uncorrectable),
      .cp_status(cp_status),
      // pre-hold path for the decision-directed update of zm_adapt
      .cp_pre_valid(cp_pre_valid),
      .cp_pre_xi(cp_pre_xi),
      .cp_pre_xq(cp_pre_xq),
      .cp_pre_yi(cp_pre_yi),
      .cp_pre_yq(cp_pre_yq),
      .cp_pre_phase_x(cp_pre_phase_x),
      .cp_pre_phase_y(cp_pre_phase_y),
      .cp_pre_tag(cp_pre_tag)
  );

  zm_demap #(
      .P(P)
  ) u_demap (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cp_valid(cp_valid),
      .cp_xi(cp_xi),
      .cp_xq(cp_xq),
      .cp_yi(cp_yi),
      .cp_yq(cp_yq),
      .cp_tag(cp_tag),
      .cm_pend_format(cm_pend_format),
      .cfg_demap_ctrl(cfg_demap_ctrl),
      .seq_state(seq_state),
      .llr_valid(llr_valid),
      .llr_sof(llr_sof),
      .llr_format(llr_format),
      .llr_data(llr_data),
      .dm_tok(dm_tok),
      .dm_sigma_x(dm_sigma_x),
      .dm_sigma_y(dm_sigma_y)
  );

  zm_mon #(
      .P(P)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_sync_n),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .ig_stat_valid(ig_stat_valid),
      .ig_power_x(ig_power_x),
      .ig_power_y(ig_power_y),
      .ig_clip_x(ig_clip_x),
      .ig_clip_y(ig_clip_y),
      .sy_frame_miss(sy_frame_miss),
      .sy_frame_ok(sy_frame_ok),
      .sy_corr_valid(sy_corr_valid),
      .cp_valid(cp_valid),
      .cp_xi(cp_xi),
      .cp_xq(cp_xq),
      .cp_yi(cp_yi),
      .cp_yq(cp_yq),
      .cp_tag(cp_tag),
      .cp_uncorrectable(cp_uncorrectable),
      .dm_tok(dm_tok),
      .fo_freq(fo_freq),
      .cm_pend_format(cm_pend_format),
      .cfg_mon_los(cfg_mon_los),
      .cfg_mon_watchdog(cfg_mon_watchdog),
      .cfg_mon_lol(cfg_mon_lol),
      .cfg_mon_meas(cfg_mon_meas),
      .cfg_mon_cap_ctrl(cfg_mon_cap_ctrl),
      .cfg_mon_cap_cmd(cfg_mon_cap_cmd),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .mo_win_req(mo_win_req),
      .mo_win_we(mo_win_we),
      .mo_win_addr(mo_win_addr),
      .mo_win_wdata(mo_win_wdata),
      .mo_win_ack(mo_win_ack),
      .mo_win_rdata(mo_win_rdata),
      .mo_win_err(mo_win_err),
      .mo_los(mo_los),
      .mo_watchdog(mo_watchdog),
      .mo_lol(mo_lol),
      .mo_status(mo_status),
      .mo_regs(mo_regs)
  );

endmodule

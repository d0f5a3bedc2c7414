// Register file

module zm_ctl_regs #(
    parameter P = 64,
    parameter NTAPS = 15,
    parameter NPHASES = 32
) (
    clk,
    rst_n,
    ap_reg_req,
    ap_write,
    ap_addr,
    ap_wdata,
    ap_strb,
    rg_rdata,
    rg_err,
    cm_commit_req,
    cm_commit_sf,
    cm_cancel_req,
    cm_busy,
    cm_cancel_block,
    cm_accept,
    cm_done,
    cm_defer,
    cm_refuse,
    cm_armed,
    cm_inflight,
    cm_flag_done,
    cm_flag_deferred,
    cm_flag_refused,
    cm_flag_unlocked,
    cm_flag_offbound,
    cm_flag_cancelled,
    cm_target_sf,
    cm_flight,
    sq_enable,
    sq_restart,
    sq_timeouts,
    sq_fmt_16qam,
    seq_state,
    sq_cause_valid,
    sq_cause,
    sq_cause_state,
    sq_locked_enter,
    sy_valid,
    sy_sf,
    sy_beat,
    sy_rebase,
    ig_power_x,
    ig_power_y,
    ig_clip_x,
    ig_clip_y,
    tr_lock,
    tr_slip_count,
    tr_status,
    synth_freq,
    ad_converged,
    ad_status,
    ad_err,
    ad_centroid,
    sy_found,
    sy_status,
    sy_misses,
    fo_lock,
    fo_freq,
    cp_lock,
    cp_status,
    dm_sigma_x,
    dm_sigma_y,
    mo_los,
    mo_watchdog,
    mo_lol,
    mo_status,
    mo_regs,
    cfg_ctrl,
    cfg_ing_skew,
    cfg_ing_dc,
    cfg_ing_gsop,
    cfg_ing_agc,
    cfg_tr_ctrl,
    cfg_tr_path,
    cfg_adapt_ctrl,
    cfg_adapt_thr,
    cfg_sync_ctrl,
    cfg_sync_seed_x,
    cfg_sync_seed_y,
    cfg_foe_ctrl,
    cfg_cpr_ctrl,
    cfg_demap_ctrl,
    cfg_mon_los,
    cfg_mon_watchdog,
    cfg_mon_lol,
    cfg_mon_meas,
    cfg_mon_cap_ctrl,
    cm_pend_format,
    cm_pend_cd_bank,
    cm_pend_taps,
    cm_pend_mu,
    cm_pend_tr_gain,
    cm_pend_foe_gain,
    cm_pend_nphase,
    irq
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  input wire clk;
  input wire rst_n;

  // APB access
  input wire ap_reg_req;
  input wire ap_write;
  input wire [15:0] ap_addr;
  input wire [31:0] ap_wdata;
  input wire [3:0] ap_strb;
  output reg [31:0] rg_rdata;
  output reg rg_err;

  // commit engine
  output wire cm_commit_req;
  output wire [ZM_SF_W-1:0] cm_commit_sf;
  output wire cm_cancel_req;
  input wire cm_busy;
  input wire cm_cancel_block;
  input wire cm_accept;
  input wire cm_done;
  input wire cm_defer;
  input wire cm_refuse;
  input wire cm_armed;
  input wire cm_inflight;
  input wire cm_flag_done;
  input wire cm_flag_deferred;
  input wire cm_flag_refused;
  input wire cm_flag_unlocked;
  input wire cm_flag_offbound;
  input wire cm_flag_cancelled;
  input wire [ZM_SF_W-1:0] cm_target_sf;
  input wire [ZM_FLIGHT_W-1:0] cm_flight;

  // sequencer
  output wire sq_enable;
  output wire sq_restart;
  output wire [ZM_SEQ_TO_COUNT*ZM_SEQ_TO_W-1:0] sq_timeouts;
  output wire sq_fmt_16qam;
  input wire [ZM_SEQ_W-1:0] seq_state;
  input wire sq_cause_valid;
  input wire [ZM_CAUSE_W-1:0] sq_cause;
  input wire [ZM_SEQ_W-1:0] sq_cause_state;
  input wire sq_locked_enter;

  // frame position
  input wire sy_valid;
  input wire [ZM_SF_W-1:0] sy_sf;
  input wire [ZM_BEAT_W-1:0] sy_beat;
  input wire sy_rebase;

  // unit status
  input wire [31:0] ig_power_x;
  input wire [31:0] ig_power_y;
  input wire [15:0] ig_clip_x;
  input wire [15:0] ig_clip_y;
  input wire tr_lock;
  input wire [15:0] tr_slip_count;
  input wire [31:0] tr_status;
  input wire [ZM_SYNTH_W-1:0] synth_freq;
  input wire ad_converged;
  input wire [31:0] ad_status;
  input wire [31:0] ad_err;
  input wire [31:0] ad_centroid;
  input wire sy_found;
  input wire [31:0] sy_status;
  input wire [31:0] sy_misses;
  input wire fo_lock;
  input wire [31:0] fo_freq;
  input wire cp_lock;
  input wire [31:0] cp_status;
  input wire [31:0] dm_sigma_x;
  input wire [31:0] dm_sigma_y;
  input wire mo_los;
  input wire mo_watchdog;
  input wire mo_lol;
  input wire [31:0] mo_status;
  input wire [32*ZM_MON_RO_N-1:0] mo_regs;

  // configuration, pending bank and interrupt
  output wire [31:0] cfg_ctrl;
  output wire [31:0] cfg_ing_skew;
  output wire [31:0] cfg_ing_dc;
  output wire [31:0] cfg_ing_gsop;
  output wire [31:0] cfg_ing_agc;
  output wire [31:0] cfg_tr_ctrl;
  output wire [31:0] cfg_tr_path;
  output wire [31:0] cfg_adapt_ctrl;
  output wire [31:0] cfg_adapt_thr;
  output wire [31:0] cfg_sync_ctrl;
  output wire [31:0] cfg_sync_seed_x;
  output wire [31:0] cfg_sync_seed_y;
  output wire [31:0] cfg_foe_ctrl;
  output wire [31:0] cfg_cpr_ctrl;
  output wire [31:0] cfg_demap_ctrl;
  output wire [31:0] cfg_mon_los;
  output wire [31:0] cfg_mon_watchdog;
  output wire [31:0] cfg_mon_lol;
  output wire [31:0] cfg_mon_meas;
  output wire [31:0] cfg_mon_cap_ctrl;
  output wire [ZM_FMT_W-1:0] cm_pend_format;
  output wire [ZM_BANK_W-1:0] cm_pend_cd_bank;
  output wire [ZM_TAPS_W-1:0] cm_pend_taps;
  output wire [ZM_MU_W-1:0] cm_pend_mu;
  output wire [ZM_GAIN_W-1:0] cm_pend_tr_gain;
  output wire [ZM_GAIN_W-1:0] cm_pend_foe_gain;
  output wire [ZM_NPH_W-1:0] cm_pend_nphase;
  output reg irq;

  localparam REBASE_W = 4;
  localparam CTRL_HELD_W = ZM_CTRL_RESTART;
  localparam [15:0] GAIN_MASK = {3'b000, {ZM_GAIN_SHIFT_W{1'b1}}, 3'b000, {ZM_GAIN_SHIFT_W{1'b1}}};
  localparam [31:0] SKEW_MASK = 32'h1F1F_1F1F;
  localparam [ZM_TAPS_W-1:0] TAPS_MAX = NTAPS[ZM_TAPS_W-1:0];
  localparam [ZM_NPH_W-1:0] NPH_MAX = NPHASES[ZM_NPH_W-1:0];
  localparam [31:0] BUILD_VALUE = (P << ZM_BUILD_P) | (NTAPS << ZM_BUILD_NTAPS) |
      (NPHASES << ZM_BUILD_NPHASES);
  localparam [31:0] RST_TR_CTRL = (P == 64) ? ZM_RST_TR_CTRL_P64 : ZM_RST_TR_CTRL;
  localparam [31:0] RST_TR_PATH = (P == 64) ? ZM_RST_TR_PATH_P64 : (P == 16) ? ZM_RST_TR_PATH_P16 :
      (P == 4) ? ZM_RST_TR_PATH_P4 : ZM_RST_TR_PATH;

  // register state
  reg [CTRL_HELD_W-1:0] rg_ctrl_q;
  reg [ZM_IRQ_W-1:0] rg_irq_status_q;
  reg [ZM_IRQ_W-1:0] rg_irq_enable_q;
  reg [ZM_SF_W-1:0] rg_frame_sf_q;
  reg [ZM_BEAT_W-1:0] rg_frame_beat_q;
  reg [REBASE_W-1:0] rg_rebases_q;
  reg rg_capture_q;
  reg [ZM_SEQ_TO_COUNT*ZM_SEQ_TO_W-1:0] rg_seq_to_q;
  reg [ZM_CAUSE_COUNT_W-1:0] rg_cause_count_q;

  // static configuration words
  reg [31:0] rg_ing_skew_q;
  reg [31:0] rg_ing_dc_q;
  reg [31:0] rg_ing_gsop_q;
  reg [31:0] rg_ing_agc_q;
  reg [31:0] rg_tr_ctrl_q;
  reg [31:0] rg_tr_path_q;
  reg [31:0] rg_adapt_ctrl_q;
  reg [31:0] rg_adapt_thr_q;
  reg [31:0] rg_sync_ctrl_q;
  reg [31:0] rg_seed_x_q;
  reg [31:0] rg_seed_y_q;
  reg [31:0] rg_foe_ctrl_q;
  reg [31:0] rg_cpr_ctrl_q;
  reg [31:0] rg_demap_ctrl_q;
  reg [31:0] rg_mon_los_q;
  reg [31:0] rg_mon_watchdog_q;
  reg [31:0] rg_mon_lol_q;
  reg [31:0] rg_mon_meas_q;
  reg [31:0] rg_mon_cap_ctrl_q;

  // shadow, pending and active banks
  reg [ZM_FMT_W-1:0] rg_sh_format_q;
  reg [ZM_BANK_W-1:0] rg_sh_cd_bank_q;
  reg [ZM_TAPS_W-1:0] rg_sh_taps_q;
  reg [ZM_MU_W-1:0] rg_sh_mu_q;
  reg [ZM_GAIN_W-1:0] rg_sh_tr_gain_q;
  reg [ZM_GAIN_W-1:0] rg_sh_foe_gain_q;
  reg [ZM_NPH_W-1:0] rg_sh_nphase_q;
  reg [ZM_FMT_W-1:0] rg_pd_format_q;
  reg [ZM_BANK_W-1:0] rg_pd_cd_bank_q;
  reg [ZM_TAPS_W-1:0] rg_pd_taps_q;
  reg [ZM_MU_W-1:0] rg_pd_mu_q;
  reg [ZM_GAIN_W-1:0] rg_pd_tr_gain_q;
  reg [ZM_GAIN_W-1:0] rg_pd_foe_gain_q;
  reg [ZM_NPH_W-1:0] rg_pd_nphase_q;
  reg [ZM_FMT_W-1:0] rg_ac_format_q;
  reg [ZM_BANK_W-1:0] rg_ac_cd_bank_q;
  reg [ZM_TAPS_W-1:0] rg_ac_taps_q;
  reg [ZM_MU_W-1:0] rg_ac_mu_q;
  reg [ZM_GAIN_W-1:0] rg_ac_tr_gain_q;
  reg [ZM_GAIN_W-1:0] rg_ac_foe_gain_q;
  reg [ZM_NPH_W-1:0] rg_ac_nphase_q;

  // access decode
  wire [31:0] rg_mask;
  reg [31:0] rg_old;
  reg rg_mapped;
  reg rg_writable;
  reg rg_range_ok;
  wire [31:0] rg_merged;
  wire rg_wr;
  wire [ZM_IRQ_W-1:0] rg_irq_set;
  wire rg_capture_rise;
  wire [ZM_TAPS_W-1:0] rg_new_taps;
  wire [ZM_NPH_W-1:0] rg_new_nphase;
  wire [ZM_MU_W-1:0] rg_new_mu;
  wire [ZM_GAIN_W-1:0] rg_new_gain;
  wire rg_taps_ok;
  wire rg_nphase_ok;
  wire rg_mu_ok;
  wire rg_gain_ok;
  wire rg_skew_ok;
  wire rg_seed_ok;
  wire cm_locked;

  // merge the strobed byte lanes
  assign rg_mask = {{8{ap_strb[3]}}, {8{ap_strb[2]}}, {8{ap_strb[1]}}, {8{ap_strb[0]}}};
  assign rg_merged = (rg_old & ~rg_mask) | (ap_wdata & rg_mask);

  // check ranges on the merged word
  assign rg_new_taps = rg_merged[ZM_TAPS_W-1:0];
  assign rg_new_nphase = rg_merged[ZM_NPH_W-1:0];
  assign rg_new_mu = rg_merged[ZM_MU_W-1:0];
  assign rg_new_gain = rg_merged[ZM_GAIN_W-1:0];
  assign rg_taps_ok = (rg_merged[31:ZM_TAPS_W] == 0) && rg_new_taps[0] &&
      (rg_new_taps >= ZM_TAPS_MIN) && (rg_new_taps <= TAPS_MAX);
  assign rg_nphase_ok = (rg_merged[31:ZM_NPH_W] == 0) && (rg_new_nphase <= NPH_MAX) &&
      ((rg_new_nphase == 7'd16) || (rg_new_nphase == 7'd32) || (rg_new_nphase == 7'd64));
  assign rg_mu_ok = (rg_merged[31:ZM_MU_W] == 0) &&
      (rg_new_mu[ZM_MU_CMA+:ZM_MU_SHIFT_W] >= ZM_MU_SHIFT_MIN) &&
      (rg_new_mu[ZM_MU_RDE+:ZM_MU_SHIFT_W] >= ZM_MU_SHIFT_MIN) &&
      (rg_new_mu[ZM_MU_DD+:ZM_MU_SHIFT_W] >= ZM_MU_SHIFT_MIN) &&
      (rg_new_mu[ZM_MU_TRK+:ZM_MU_SHIFT_W] >= ZM_MU_SHIFT_MIN);
  assign rg_gain_ok = (rg_merged[31:ZM_GAIN_W] == 0) && ((rg_new_gain & ~GAIN_MASK) == 0) &&
      (rg_new_gain[ZM_GAIN_KP+:ZM_GAIN_SHIFT_W] >= ZM_GAIN_SHIFT_MIN) &&
      (rg_new_gain[ZM_GAIN_KI+:ZM_GAIN_SHIFT_W] >= ZM_GAIN_SHIFT_MIN);
  assign rg_skew_ok = ((rg_merged & ~SKEW_MASK) == 0) &&
      (rg_merged[ZM_SKEW_XI+:ZM_SKEW_W] <= ZM_SKEW_MAX) &&
      (rg_merged[ZM_SKEW_XQ+:ZM_SKEW_W] <= ZM_SKEW_MAX) &&
      (rg_merged[ZM_SKEW_YI+:ZM_SKEW_W] <= ZM_SKEW_MAX) &&
      (rg_merged[ZM_SKEW_YQ+:ZM_SKEW_W] <= ZM_SKEW_MAX);
  assign rg_seed_ok = (rg_merged[31:ZM_LFSR_W] == 0) && (rg_merged[ZM_LFSR_W-1:0] != 0);

  // decode the address, current value and access type
  always @(*) begin
    rg_mapped = 1'b1;
    rg_writable = 1'b0;
    rg_range_ok = 1'b1;
    rg_old = 32'd0;
    case (ap_addr)
      ZM_REG_ID: rg_old = ZM_ID_VALUE;
      ZM_REG_BUILD: rg_old = BUILD_VALUE;
      ZM_REG_CTRL: begin
        rg_old = {{(32 - CTRL_HELD_W) {1'b0}}, rg_ctrl_q};
        rg_writable = 1'b1;
      end
      ZM_REG_STATUS: begin
        rg_old = 32'd0;
        rg_old[ZM_STATUS_STATE+:ZM_SEQ_W] = seq_state;
        rg_old[ZM_STATUS_LOCKED] = cm_locked;
        rg_old[ZM_STATUS_LOS] = mo_los;
        rg_old[ZM_STATUS_LOL] = mo_lol;
        rg_old[ZM_STATUS_TR_LOCK] = tr_lock;
        rg_old[ZM_STATUS_FOUND] = sy_found;
        rg_old[ZM_STATUS_WATCHDOG] = mo_watchdog;
        rg_old[ZM_STATUS_FO_LOCK] = fo_lock;
        rg_old[ZM_STATUS_CP_LOCK] = cp_lock;
        rg_old[ZM_STATUS_CONVERGED] = ad_converged;
        rg_old[ZM_STATUS_ARMED] = cm_armed;
        rg_old[ZM_STATUS_INFLIGHT] = cm_inflight;
      end
      ZM_REG_CAUSE: begin
        rg_old = 32'd0;
        rg_old[ZM_CAUSE_CODE+:ZM_CAUSE_W] = sq_cause;
        rg_old[ZM_CAUSE_STATE+:ZM_SEQ_W] = sq_cause_state;
        rg_old[ZM_CAUSE_COUNT+:ZM_CAUSE_COUNT_W] = rg_cause_count_q;
      end
      ZM_REG_IRQ_STATUS: begin
        rg_old = {{(32 - ZM_IRQ_W) {1'b0}}, rg_irq_status_q};
        rg_writable = 1'b1;
      end
      ZM_REG_IRQ_ENABLE: begin
        rg_old = {{(32 - ZM_IRQ_W) {1'b0}}, rg_irq_enable_q};
        rg_writable = 1'b1;
      end
      ZM_REG_FRAME: begin
        rg_old = 32'd0;
        rg_old[ZM_FRAME_SF+:ZM_SF_W] = rg_frame_sf_q;
        rg_old[ZM_FRAME_BEAT+:ZM_BEAT_W] = rg_frame_beat_q;
        rg_old[ZM_FRAME_REBASES+:REBASE_W] = rg_rebases_q;
      end
      ZM_REG_COMMIT: begin
        rg_old = {{(32 - ZM_SF_W) {1'b0}}, cm_target_sf};
        rg_writable = 1'b1;
      end
      ZM_REG_COMMIT_CANCEL: begin
        rg_old = 32'd0;
        rg_writable = 1'b1;
      end
      ZM_REG_COMMIT_STATUS: begin
        rg_old = 32'd0;
        rg_old[ZM_COMMIT_ARMED] = cm_armed;
        rg_old[ZM_COMMIT_INFLIGHT] = cm_inflight;
        rg_old[ZM_COMMIT_DONE] = cm_flag_done;
        rg_old[ZM_COMMIT_DEFERRED] = cm_flag_deferred;
        rg_old[ZM_COMMIT_REFUSED] = cm_flag_refused;
        rg_old[ZM_COMMIT_UNLOCKED] = cm_flag_unlocked;
        rg_old[ZM_COMMIT_OFFBOUND] = cm_flag_offbound;
        rg_old[ZM_COMMIT_CANCELLED] = cm_flag_cancelled;
        rg_old[ZM_COMMIT_SF+:ZM_SF_W] = cm_target_sf;
      end
      ZM_REG_COMMIT_LEAD: rg_old = {{(32 - ZM_FLIGHT_W) {1'b0}}, cm_flight};
      ZM_REG_SH_FORMAT: begin
        rg_old = {{(32 - ZM_FMT_W) {1'b0}}, rg_sh_format_q};
        rg_writable = 1'b1;
        rg_range_ok = (rg_merged[31:ZM_FMT_W] == 0);
      end
      ZM_REG_SH_CD_BANK: begin
        rg_old = {{(32 - ZM_BANK_W) {1'b0}}, rg_sh_cd_bank_q};
        rg_writable = 1'b1;
        rg_range_ok = (rg_merged[31:ZM_BANK_W] == 0);
      end
      ZM_REG_SH_TAPS: begin
        rg_old = {{(32 - ZM_TAPS_W) {1'b0}}, rg_sh_taps_q};
        rg_writable = 1'b1;
        rg_range_ok = rg_taps_ok;
      end
      ZM_REG_SH_MU: begin
        rg_old = {{(32 - ZM_MU_W) {1'b0}}, rg_sh_mu_q};
        rg_writable = 1'b1;
        rg_range_ok = rg_mu_ok;
      end
      ZM_REG_SH_TR_GAIN: begin
        rg_old = {{(32 - ZM_GAIN_W) {1'b0}}, rg_sh_tr_gain_q};
        rg_writable = 1'b1;
        rg_range_ok = rg_gain_ok;
      end
      ZM_REG_SH_FOE_GAIN: begin
        rg_old = {{(32 - ZM_GAIN_W) {1'b0}}, rg_sh_foe_gain_q};
        rg_writable = 1'b1;
        rg_range_ok = rg_gain_ok;
      end
      ZM_REG_SH_NPHASE: begin
        rg_old = {{(32 - ZM_NPH_W) {1'b0}}, rg_sh_nphase_q};
        rg_writable = 1'b1;
        rg_range_ok = rg_nphase_ok;
      end
      ZM_REG_ACT_FORMAT: rg_old = {{(32 - ZM_FMT_W) {1'b0}}, rg_ac_format_q};
      ZM_REG_ACT_CD_BANK: rg_old = {{(32 - ZM_BANK_W) {1'b0}}, rg_ac_cd_bank_q};
      ZM_REG_ACT_TAPS: rg_old = {{(32 - ZM_TAPS_W) {1'b0}}, rg_ac_taps_q};
      ZM_REG_ACT_MU: rg_old = {{(32 - ZM_MU_W) {1'b0}}, rg_ac_mu_q};
      ZM_REG_ACT_TR_GAIN: rg_old = {{(32 - ZM_GAIN_W) {1'b0}}, rg_ac_tr_gain_q};
      ZM_REG_ACT_FOE_GAIN: rg_old = {{(32 - ZM_GAIN_W) {1'b0}}, rg_ac_foe_gain_q};
      ZM_REG_ACT_NPHASE: rg_old = {{(32 - ZM_NPH_W) {1'b0}}, rg_ac_nphase_q};
      ZM_REG_ING_SKEW: begin
        rg_old = rg_ing_skew_q;
        rg_writable = 1'b1;
        rg_range_ok = rg_skew_ok;
      end
      ZM_REG_ING_DC: begin
        rg_old = rg_ing_dc_q;
        rg_writable = 1'b1;
      end
      ZM_REG_ING_GSOP: begin
        rg_old = rg_ing_gsop_q;
        rg_writable = 1'b1;
      end
      ZM_REG_ING_AGC: begin
        rg_old = rg_ing_agc_q;
        rg_writable = 1'b1;
      end
      ZM_REG_ING_POWER_X: rg_old = ig_power_x;
      ZM_REG_ING_POWER_Y: rg_old = ig_power_y;
      ZM_REG_ING_CLIP: rg_old = {ig_clip_y, ig_clip_x};
      ZM_REG_TR_CTRL: begin
        rg_old = rg_tr_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_TR_STATUS: rg_old = tr_status;
      ZM_REG_TR_SLIPS: rg_old = {16'd0, tr_slip_count};
      ZM_REG_TR_FREQ: rg_old = {{(32 - ZM_SYNTH_W) {synth_freq[ZM_SYNTH_W-1]}}, synth_freq};
      ZM_REG_TR_PATH: begin
        rg_old = rg_tr_path_q;
        rg_writable = 1'b1;
      end
      ZM_REG_ADAPT_CTRL: begin
        rg_old = rg_adapt_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_ADAPT_STATUS: rg_old = ad_status;
      ZM_REG_ADAPT_THR: begin
        rg_old = rg_adapt_thr_q;
        rg_writable = 1'b1;
      end
      ZM_REG_ADAPT_ERR: rg_old = ad_err;
      ZM_REG_ADAPT_CENTROID: rg_old = ad_centroid;
      ZM_REG_SYNC_CTRL: begin
        rg_old = rg_sync_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_SYNC_SEED_X: begin
        rg_old = rg_seed_x_q;
        rg_writable = 1'b1;
        rg_range_ok = rg_seed_ok;
      end
      ZM_REG_SYNC_SEED_Y: begin
        rg_old = rg_seed_y_q;
        rg_writable = 1'b1;
        rg_range_ok = rg_seed_ok;
      end
      ZM_REG_SYNC_STATUS: rg_old = sy_status;
      ZM_REG_SYNC_MISSES: rg_old = sy_misses;
      ZM_REG_FOE_CTRL: begin
        rg_old = rg_foe_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_FOE_FREQ: rg_old = fo_freq;
      ZM_REG_CPR_CTRL: begin
        rg_old = rg_cpr_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_CPR_STATUS: rg_old = cp_status;
      ZM_REG_DEMAP_CTRL: begin
        rg_old = rg_demap_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_DEMAP_SIGMA_X: rg_old = dm_sigma_x;
      ZM_REG_DEMAP_SIGMA_Y: rg_old = dm_sigma_y;
      ZM_REG_MON_LOS: begin
        rg_old = rg_mon_los_q;
        rg_writable = 1'b1;
      end
      ZM_REG_MON_WATCHDOG: begin
        rg_old = rg_mon_watchdog_q;
        rg_writable = 1'b1;
      end
      ZM_REG_MON_LOL: begin
        rg_old = rg_mon_lol_q;
        rg_writable = 1'b1;
      end
      ZM_REG_MON_STATUS: rg_old = mo_status;
      ZM_REG_MON_FREQ: rg_old = fo_freq;
      ZM_REG_MON_MEAS: begin
        rg_old = rg_mon_meas_q;
        rg_writable = 1'b1;
      end
      ZM_REG_MON_SNR_X: rg_old = mo_regs[ZM_MON_RO_SNR_X*32+:32];
      ZM_REG_MON_SNR_Y: rg_old = mo_regs[ZM_MON_RO_SNR_Y*32+:32];
      ZM_REG_MON_EVM: rg_old = mo_regs[ZM_MON_RO_EVM*32+:32];
      ZM_REG_MON_MSE_X: rg_old = mo_regs[ZM_MON_RO_MSE_X*32+:32];
      ZM_REG_MON_MSE_Y: rg_old = mo_regs[ZM_MON_RO_MSE_Y*32+:32];
      ZM_REG_MON_MEAS_STATUS: rg_old = mo_regs[ZM_MON_RO_MEAS_STATUS*32+:32];
      ZM_REG_MON_BER_X: rg_old = mo_regs[ZM_MON_RO_BER_X*32+:32];
      ZM_REG_MON_BER_Y: rg_old = mo_regs[ZM_MON_RO_BER_Y*32+:32];
      ZM_REG_MON_BER_BITS: rg_old = mo_regs[ZM_MON_RO_BER_BITS*32+:32];
      ZM_REG_MON_FREQ_COARSE: rg_old = mo_regs[ZM_MON_RO_FREQ_COARSE*32+:32];
      ZM_REG_MON_FREQ_FINE: rg_old = mo_regs[ZM_MON_RO_FREQ_FINE*32+:32];
      ZM_REG_MON_CAP_CTRL: begin
        rg_old = rg_mon_cap_ctrl_q;
        rg_writable = 1'b1;
      end
      ZM_REG_MON_CAP_CMD: begin
        rg_old = 32'd0;
        rg_writable = 1'b1;
      end
      ZM_REG_MON_CAP_STATUS: rg_old = mo_regs[ZM_MON_RO_CAP_STATUS*32+:32];
      ZM_REG_MON_CAP_FRAME: rg_old = mo_regs[ZM_MON_RO_CAP_FRAME*32+:32];
      ZM_REG_SEQ_TO_WAIT: begin
        rg_old = {16'd0, rg_seq_to_q[0*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      ZM_REG_SEQ_TO_CMA: begin
        rg_old = {16'd0, rg_seq_to_q[1*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      ZM_REG_SEQ_TO_FRAME: begin
        rg_old = {16'd0, rg_seq_to_q[2*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      ZM_REG_SEQ_TO_FOE: begin
        rg_old = {16'd0, rg_seq_to_q[3*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      ZM_REG_SEQ_TO_CPR: begin
        rg_old = {16'd0, rg_seq_to_q[4*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      ZM_REG_SEQ_TO_RDE: begin
        rg_old = {16'd0, rg_seq_to_q[5*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      ZM_REG_SEQ_TO_DD: begin
        rg_old = {16'd0, rg_seq_to_q[6*ZM_SEQ_TO_W+:ZM_SEQ_TO_W]};
        rg_writable = 1'b1;
      end
      default: rg_mapped = 1'b0;
    endcase
  end

  // refuse or answer the access
  always @(*) begin
    rg_err   = 1'b0;
    rg_rdata = 32'd0;
    if (!rg_mapped) begin
      rg_err = 1'b1;
    end else if (ap_write) begin
      rg_err = !rg_writable || !rg_range_ok ||
          ((ap_addr == ZM_REG_COMMIT) && cm_busy) ||
          ((ap_addr == ZM_REG_COMMIT_CANCEL) && cm_cancel_block);
    end else if ((ap_addr != ZM_REG_COMMIT_CANCEL) && (ap_addr != ZM_REG_MON_CAP_CMD)) begin
      rg_rdata = rg_old;
    end
  end

  // A refused commit still reaches the engine so that it flags the refusal,
  // but a write without strobes is no request and flags nothing.
  assign rg_wr = ap_reg_req && ap_write && !rg_err;
  assign cm_commit_req = ap_reg_req && ap_write && (ap_strb != 4'd0) && (ap_addr == ZM_REG_COMMIT);
  assign cm_cancel_req = rg_wr && (ap_addr == ZM_REG_COMMIT_CANCEL) &&
      rg_merged[ZM_COMMIT_CANCEL_REQ];
  assign sq_restart = rg_wr && (ap_addr == ZM_REG_CTRL) && rg_merged[ZM_CTRL_RESTART];

  // write control, interrupt enable and timeouts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctrl_q <= ZM_RST_CTRL[CTRL_HELD_W-1:0];
      rg_irq_enable_q <= ZM_RST_IRQ_ENABLE[ZM_IRQ_W-1:0];
      rg_seq_to_q <= {ZM_SEQ_TO_COUNT{ZM_RST_SEQ_TO}};
    end else if (rg_wr) begin
      case (ap_addr)
        ZM_REG_CTRL: rg_ctrl_q <= rg_merged[CTRL_HELD_W-1:0];
        ZM_REG_IRQ_ENABLE: rg_irq_enable_q <= rg_merged[ZM_IRQ_W-1:0];
        ZM_REG_SEQ_TO_WAIT: rg_seq_to_q[0*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        ZM_REG_SEQ_TO_CMA: rg_seq_to_q[1*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        ZM_REG_SEQ_TO_FRAME: rg_seq_to_q[2*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        ZM_REG_SEQ_TO_FOE: rg_seq_to_q[3*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        ZM_REG_SEQ_TO_CPR: rg_seq_to_q[4*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        ZM_REG_SEQ_TO_RDE: rg_seq_to_q[5*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        ZM_REG_SEQ_TO_DD: rg_seq_to_q[6*ZM_SEQ_TO_W+:ZM_SEQ_TO_W] <= rg_merged[ZM_SEQ_TO_W-1:0];
        default: ;
      endcase
    end
  end

  // write the unit configuration words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ing_skew_q <= ZM_RST_ING_SKEW;
      rg_ing_dc_q <= ZM_RST_ING_DC;
      rg_ing_gsop_q <= ZM_RST_ING_GSOP;
      rg_ing_agc_q <= ZM_RST_ING_AGC;
      rg_tr_ctrl_q <= RST_TR_CTRL;
      rg_tr_path_q <= RST_TR_PATH;
      rg_adapt_ctrl_q <= ZM_RST_ADAPT_CTRL;
      rg_adapt_thr_q <= ZM_RST_ADAPT_THR;
      rg_sync_ctrl_q <= ZM_RST_SYNC_CTRL;
      rg_seed_x_q <= ZM_RST_SYNC_SEED_X;
      rg_seed_y_q <= ZM_RST_SYNC_SEED_Y;
      rg_foe_ctrl_q <= ZM_RST_FOE_CTRL;
      rg_cpr_ctrl_q <= ZM_RST_CPR_CTRL;
      rg_demap_ctrl_q <= ZM_RST_DEMAP_CTRL;
      rg_mon_los_q <= ZM_RST_MON_LOS;
      rg_mon_watchdog_q <= ZM_RST_MON_WATCHDOG;
      rg_mon_lol_q <= ZM_RST_MON_LOL;
      rg_mon_meas_q <= ZM_RST_MON_MEAS;
      rg_mon_cap_ctrl_q <= ZM_RST_MON_CAP_CTRL;
    end else if (rg_wr) begin
      case (ap_addr)
        ZM_REG_ING_SKEW: rg_ing_skew_q <= rg_merged;
        ZM_REG_ING_DC: rg_ing_dc_q <= rg_merged;
        ZM_REG_ING_GSOP: rg_ing_gsop_q <= rg_merged;
        ZM_REG_ING_AGC: rg_ing_agc_q <= rg_merged;
        ZM_REG_TR_CTRL: rg_tr_ctrl_q <= rg_merged;
        ZM_REG_TR_PATH: rg_tr_path_q <= rg_merged;
        ZM_REG_ADAPT_CTRL: rg_adapt_ctrl_q <= rg_merged;
        ZM_REG_ADAPT_THR: rg_adapt_thr_q <= rg_merged;
        ZM_REG_SYNC_CTRL: rg_sync_ctrl_q <= rg_merged;
        ZM_REG_SYNC_SEED_X: rg_seed_x_q <= rg_merged;
        ZM_REG_SYNC_SEED_Y: rg_seed_y_q <= rg_merged;
        ZM_REG_FOE_CTRL: rg_foe_ctrl_q <= rg_merged;
        ZM_REG_CPR_CTRL: rg_cpr_ctrl_q <= rg_merged;
        ZM_REG_DEMAP_CTRL: rg_demap_ctrl_q <= rg_merged;
        ZM_REG_MON_LOS: rg_mon_los_q <= rg_merged;
        ZM_REG_MON_WATCHDOG: rg_mon_watchdog_q <= rg_merged;
        ZM_REG_MON_LOL: rg_mon_lol_q <= rg_merged;
        ZM_REG_MON_MEAS: rg_mon_meas_q <= rg_merged;
        ZM_REG_MON_CAP_CTRL: rg_mon_cap_ctrl_q <= rg_merged;
        default: ;
      endcase
    end
  end

  // write the shadow bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_sh_format_q <= ZM_RST_FORMAT;
      rg_sh_cd_bank_q <= ZM_RST_CD_BANK;
      rg_sh_taps_q <= TAPS_MAX;
      rg_sh_mu_q <= ZM_RST_MU;
      rg_sh_tr_gain_q <= ZM_RST_TR_GAIN;
      rg_sh_foe_gain_q <= ZM_RST_FOE_GAIN;
      rg_sh_nphase_q <= NPH_MAX;
    end else if (rg_wr) begin
      case (ap_addr)
        ZM_REG_SH_FORMAT: rg_sh_format_q <= rg_merged[ZM_FMT_W-1:0];
        ZM_REG_SH_CD_BANK: rg_sh_cd_bank_q <= rg_merged[ZM_BANK_W-1:0];
        ZM_REG_SH_TAPS: rg_sh_taps_q <= rg_new_taps;
        ZM_REG_SH_MU: rg_sh_mu_q <= rg_new_mu;
        ZM_REG_SH_TR_GAIN: rg_sh_tr_gain_q <= rg_new_gain;
        ZM_REG_SH_FOE_GAIN: rg_sh_foe_gain_q <= rg_new_gain;
        ZM_REG_SH_NPHASE: rg_sh_nphase_q <= rg_new_nphase;
        default: ;
      endcase
    end
  end

  // freeze the shadow on acceptance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_pd_format_q <= ZM_RST_FORMAT;
      rg_pd_cd_bank_q <= ZM_RST_CD_BANK;
      rg_pd_taps_q <= TAPS_MAX;
      rg_pd_mu_q <= ZM_RST_MU;
      rg_pd_tr_gain_q <= ZM_RST_TR_GAIN;
      rg_pd_foe_gain_q <= ZM_RST_FOE_GAIN;
      rg_pd_nphase_q <= NPH_MAX;
    end else if (cm_accept) begin
      rg_pd_format_q <= rg_sh_format_q;
      rg_pd_cd_bank_q <= rg_sh_cd_bank_q;
      rg_pd_taps_q <= rg_sh_taps_q;
      rg_pd_mu_q <= rg_sh_mu_q;
      rg_pd_tr_gain_q <= rg_sh_tr_gain_q;
      rg_pd_foe_gain_q <= rg_sh_foe_gain_q;
      rg_pd_nphase_q <= rg_sh_nphase_q;
    end
  end

  // activate the pending bank when the token leaves demap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ac_format_q <= ZM_RST_FORMAT;
      rg_ac_cd_bank_q <= ZM_RST_CD_BANK;
      rg_ac_taps_q <= TAPS_MAX;
      rg_ac_mu_q <= ZM_RST_MU;
      rg_ac_tr_gain_q <= ZM_RST_TR_GAIN;
      rg_ac_foe_gain_q <= ZM_RST_FOE_GAIN;
      rg_ac_nphase_q <= NPH_MAX;
    end else if (cm_done) begin
      rg_ac_format_q <= rg_pd_format_q;
      rg_ac_cd_bank_q <= rg_pd_cd_bank_q;
      rg_ac_taps_q <= rg_pd_taps_q;
      rg_ac_mu_q <= rg_pd_mu_q;
      rg_ac_tr_gain_q <= rg_pd_tr_gain_q;
      rg_ac_foe_gain_q <= rg_pd_foe_gain_q;
      rg_ac_nphase_q <= rg_pd_nphase_q;
    end
  end

  // hold the position of the last sync beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_frame_sf_q <= {ZM_SF_W{1'b0}};
      rg_frame_beat_q <= {ZM_BEAT_W{1'b0}};
      rg_rebases_q <= {REBASE_W{1'b0}};
    end else begin
      if (sy_valid) begin
        rg_frame_sf_q   <= sy_sf;
        rg_frame_beat_q <= sy_beat;
      end
      if (sy_rebase) begin
        rg_rebases_q <= rg_rebases_q + {{(REBASE_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // collect the interrupt sources
  assign rg_capture_rise = mo_status[ZM_MON_ST_CAPTURE] && !rg_capture_q;
  assign rg_irq_set[ZM_IRQ_LOCKED] = sq_locked_enter;
  assign rg_irq_set[ZM_IRQ_LOS] = sq_cause_valid &&
      ((sq_cause == ZM_CAUSE_LOS) || (sq_cause == ZM_CAUSE_WATCHDOG));
  assign rg_irq_set[ZM_IRQ_LOL] = sq_cause_valid && (sq_cause == ZM_CAUSE_EVM);
  assign rg_irq_set[ZM_IRQ_SLIP] = sq_cause_valid && (sq_cause == ZM_CAUSE_SLIP);
  assign rg_irq_set[ZM_IRQ_SINGULAR] = sq_cause_valid && (sq_cause == ZM_CAUSE_SINGULAR);
  assign rg_irq_set[ZM_IRQ_FRAME_LOSS] = sq_cause_valid && (sq_cause == ZM_CAUSE_FRAME);
  assign rg_irq_set[ZM_IRQ_TIMEOUT] = sq_cause_valid && (sq_cause == ZM_CAUSE_TIMEOUT);
  assign rg_irq_set[ZM_IRQ_COMMIT_DONE] = cm_done;
  assign rg_irq_set[ZM_IRQ_COMMIT_DEFER] = cm_defer;
  assign rg_irq_set[ZM_IRQ_COMMIT_REFUSE] = cm_refuse;
  assign rg_irq_set[ZM_IRQ_CAPTURE] = rg_capture_rise;

  // A new event wins over a clear of the same bit in the same clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_irq_status_q <= {ZM_IRQ_W{1'b0}};
      rg_capture_q <= 1'b0;
      irq <= 1'b0;
    end else begin
      rg_capture_q <= mo_status[ZM_MON_ST_CAPTURE];
      if (rg_wr && (ap_addr == ZM_REG_IRQ_STATUS)) begin
        rg_irq_status_q <= (rg_irq_status_q & ~(ap_wdata[ZM_IRQ_W-1:0] & rg_mask[ZM_IRQ_W-1:0])) |
            rg_irq_set;
      end else begin
        rg_irq_status_q <= rg_irq_status_q | rg_irq_set;
      end
      irq <= |(rg_irq_status_q & rg_irq_enable_q);
    end
  end

  // count restarts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_cause_count_q <= {ZM_CAUSE_COUNT_W{1'b0}};
    end else if (sq_cause_valid && (rg_cause_count_q != {ZM_CAUSE_COUNT_W{1'b1}})) begin
      rg_cause_count_q <= rg_cause_count_q + {{(ZM_CAUSE_COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // drive the outputs
  assign cfg_ctrl = {{(32 - CTRL_HELD_W) {1'b0}}, rg_ctrl_q};
  assign cfg_ing_skew = rg_ing_skew_q;
  assign cfg_ing_dc = rg_ing_dc_q;
  assign cfg_ing_gsop = rg_ing_gsop_q;
  assign cfg_ing_agc = rg_ing_agc_q;
  assign cfg_tr_ctrl = rg_tr_ctrl_q;
  assign cfg_tr_path = rg_tr_path_q;
  assign cfg_adapt_ctrl = rg_adapt_ctrl_q;
  assign cfg_adapt_thr = rg_adapt_thr_q;
  assign cfg_sync_ctrl = rg_sync_ctrl_q;
  assign cfg_sync_seed_x = rg_seed_x_q;
  assign cfg_sync_seed_y = rg_seed_y_q;
  assign cfg_foe_ctrl = rg_foe_ctrl_q;
  assign cfg_cpr_ctrl = rg_cpr_ctrl_q;
  assign cfg_demap_ctrl = rg_demap_ctrl_q;
  assign cfg_mon_los = rg_mon_los_q;
  assign cfg_mon_watchdog = rg_mon_watchdog_q;
  assign cfg_mon_lol = rg_mon_lol_q;
  assign cfg_mon_meas = rg_mon_meas_q;
  assign cfg_mon_cap_ctrl = rg_mon_cap_ctrl_q;
  assign cm_pend_format = rg_pd_format_q;
  assign cm_pend_cd_bank = rg_pd_cd_bank_q;
  assign cm_pend_taps = rg_pd_taps_q;
  assign cm_pend_mu = rg_pd_mu_q;
  assign cm_pend_tr_gain = rg_pd_tr_gain_q;
  assign cm_pend_foe_gain = rg_pd_foe_gain_q;
  assign cm_pend_nphase = rg_pd_nphase_q;

  // drive the sequencer controls
  assign cm_locked = (seq_state == ZM_SEQ_LOCKED);
  assign cm_commit_sf = rg_merged[ZM_COMMIT_TARGET+:ZM_SF_W];
  assign sq_enable = rg_ctrl_q[ZM_CTRL_SEQ_EN];
  assign sq_timeouts = rg_seq_to_q;
  assign sq_fmt_16qam = (rg_ac_format_q == ZM_FMT_16QAM);

endmodule

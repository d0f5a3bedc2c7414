// Control unit and register file

module zm_ctl #(
    parameter P = 64,
    parameter NTAPS = 15,
    parameter NPHASES = 32
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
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
    cfg_mon_cap_cmd,
    cm_pend_format,
    cm_pend_cd_bank,
    cm_pend_taps,
    cm_pend_mu,
    cm_pend_tr_gain,
    cm_pend_foe_gain,
    cm_pend_nphase,
    cm_tok,
    cm_tok_lane,
    cm_bank_lock,
    adc_valid,
    mi_valid,
    mi_tag,
    mi_shift,
    sy_valid,
    sy_tag,
    dm_tok,
    seq_state,
    seq_clear,
    seq_reseed,
    cd_win_req,
    cd_win_we,
    cd_win_addr,
    cd_win_wdata,
    cd_win_ack,
    cd_win_rdata,
    cd_win_err,
    ad_win_req,
    ad_win_we,
    ad_win_addr,
    ad_win_wdata,
    ad_win_ack,
    ad_win_rdata,
    ad_win_err,
    mo_win_req,
    mo_win_we,
    mo_win_addr,
    mo_win_wdata,
    mo_win_ack,
    mo_win_rdata,
    mo_win_err,
    ig_power_x,
    ig_power_y,
    ig_clip_x,
    ig_clip_y,
    tr_lock,
    tr_slip_count,
    tr_status,
    synth_freq,
    ad_converged,
    ad_singular,
    ad_reseed_done,
    ad_status,
    ad_err,
    ad_centroid,
    sy_found,
    sy_frame_ok,
    sy_frame_miss,
    sy_rebase,
    sy_status,
    sy_misses,
    fo_coarse_done,
    fo_lock,
    fo_freq,
    cp_lock,
    cp_uncorrectable,
    cp_status,
    dm_sigma_x,
    dm_sigma_y,
    mo_los,
    mo_watchdog,
    mo_lol,
    mo_status,
    mo_regs
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  // clock, reset and APB
  input wire clk;
  input wire rst_n;
  input wire [15:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // static configuration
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
  output wire [ZM_MON_CMD_W-1:0] cfg_mon_cap_cmd;

  // pending bank and token
  output wire [ZM_FMT_W-1:0] cm_pend_format;
  output wire [ZM_BANK_W-1:0] cm_pend_cd_bank;
  output wire [ZM_TAPS_W-1:0] cm_pend_taps;
  output wire [ZM_MU_W-1:0] cm_pend_mu;
  output wire [ZM_GAIN_W-1:0] cm_pend_tr_gain;
  output wire [ZM_GAIN_W-1:0] cm_pend_foe_gain;
  output wire [ZM_NPH_W-1:0] cm_pend_nphase;
  output wire cm_tok;
  output wire [ZM_SB_LANE_W-1:0] cm_tok_lane;
  output wire cm_bank_lock;

  // stream positions
  input wire adc_valid;
  input wire mi_valid;
  input wire [ZM_TAG_W-1:0] mi_tag;
  input wire [ZM_LANE_W-1:0] mi_shift;
  input wire sy_valid;
  input wire [ZM_TAG_W-1:0] sy_tag;
  input wire dm_tok;

  // sequencer
  output wire [ZM_SEQ_W-1:0] seq_state;
  output wire seq_clear;
  output wire seq_reseed;

  // unit windows
  output wire cd_win_req;
  output wire cd_win_we;
  output wire [ZM_WIN_AW-1:0] cd_win_addr;
  output wire [31:0] cd_win_wdata;
  input wire cd_win_ack;
  input wire [31:0] cd_win_rdata;
  input wire cd_win_err;
  output wire ad_win_req;
  output wire ad_win_we;
  output wire [ZM_WIN_AW-1:0] ad_win_addr;
  output wire [31:0] ad_win_wdata;
  input wire ad_win_ack;
  input wire [31:0] ad_win_rdata;
  input wire ad_win_err;
  output wire mo_win_req;
  output wire mo_win_we;
  output wire [ZM_WIN_AW-1:0] mo_win_addr;
  output wire [31:0] mo_win_wdata;
  input wire mo_win_ack;
  input wire [31:0] mo_win_rdata;
  input wire mo_win_err;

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
  input wire ad_singular;
  input wire ad_reseed_done;
  input wire [31:0] ad_status;
  input wire [31:0] ad_err;
  input wire [31:0] ad_centroid;
  input wire sy_found;
  input wire sy_frame_ok;
  input wire sy_frame_miss;
  input wire sy_rebase;
  input wire [31:0] sy_status;
  input wire [31:0] sy_misses;
  input wire fo_coarse_done;
  input wire fo_lock;
  input wire [31:0] fo_freq;
  input wire cp_lock;
  input wire cp_uncorrectable;
  input wire [31:0] cp_status;
  input wire [31:0] dm_sigma_x;
  input wire [31:0] dm_sigma_y;
  input wire mo_los;
  input wire mo_watchdog;
  input wire mo_lol;
  input wire [31:0] mo_status;
  input wire [32*ZM_MON_RO_N-1:0] mo_regs;


  // APB to register file
  wire ap_reg_req;
  wire ap_write;
  wire [15:0] ap_addr;
  wire [31:0] ap_wdata;
  wire [3:0] ap_strb;
  wire [31:0] rg_rdata;
  wire rg_err;

  // commit engine
  wire cm_commit_req;
  wire cm_cancel_req;
  wire cm_busy;
  wire cm_cancel_block;
  wire cm_accept;
  wire cm_done;
  wire cm_defer;
  wire cm_refuse;
  wire cm_armed;
  wire cm_inject;
  reg cm_tok_q;
  reg [ZM_LANE_W-1:0] cm_tok_lane_q;
  wire cm_inflight;
  wire cm_flag_done;
  wire cm_flag_deferred;
  wire cm_flag_refused;
  wire cm_flag_unlocked;
  wire cm_flag_offbound;
  wire cm_flag_cancelled;
  wire [ZM_SF_W-1:0] cm_target_sf;
  wire [ZM_FLIGHT_W-1:0] cm_flight;
  wire [ZM_SF_W-1:0] cm_commit_sf;
  wire cm_locked;

  // sequencer
  wire sq_enable;
  wire sq_restart;
  wire [ZM_SEQ_TO_COUNT*ZM_SEQ_TO_W-1:0] sq_timeouts;
  wire sq_fmt_16qam;
  wire sq_cause_valid;
  wire [ZM_CAUSE_W-1:0] sq_cause;
  wire [ZM_SEQ_W-1:0] sq_cause_state;
  wire sq_locked_enter;
  wire sq_slip;
  wire ctl_unused;


  zm_ctl_apb #(
      .WIN_AW(ZM_WIN_AW)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ap_reg_req(ap_reg_req),
      .ap_write(ap_write),
      .ap_addr(ap_addr),
      .ap_wdata(ap_wdata),
      .ap_strb(ap_strb),
      .ap_cap_cmd(cfg_mon_cap_cmd),
      .rg_rdata(rg_rdata),
      .rg_err(rg_err),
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
      .mo_win_err(mo_win_err)
  );

  zm_ctl_regs #(
      .P(P),
      .NTAPS(NTAPS),
      .NPHASES(NPHASES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .ap_reg_req(ap_reg_req),
      .ap_write(ap_write),
      .ap_addr(ap_addr),
      .ap_wdata(ap_wdata),
      .ap_strb(ap_strb),
      .rg_rdata(rg_rdata),
      .rg_err(rg_err),
      .cm_commit_req(cm_commit_req),
      .cm_commit_sf(cm_commit_sf),
      .cm_cancel_req(cm_cancel_req),
      .cm_busy(cm_busy),
      .cm_cancel_block(cm_cancel_block),
      .cm_accept(cm_accept),
      .cm_done(cm_done),
      .cm_defer(cm_defer),
      .cm_refuse(cm_refuse),
      .cm_armed(cm_armed),
      .cm_inflight(cm_inflight),
      .cm_flag_done(cm_flag_done),
      .cm_flag_deferred(cm_flag_deferred),
      .cm_flag_refused(cm_flag_refused),
      .cm_flag_unlocked(cm_flag_unlocked),
      .cm_flag_offbound(cm_flag_offbound),
      .cm_flag_cancelled(cm_flag_cancelled),
      .cm_target_sf(cm_target_sf),
      .cm_flight(cm_flight),
      .sq_enable(sq_enable),
      .sq_restart(sq_restart),
      .sq_timeouts(sq_timeouts),
      .sq_fmt_16qam(sq_fmt_16qam),
      .seq_state(seq_state),
      .sq_cause_valid(sq_cause_valid),
      .sq_cause(sq_cause),
      .sq_cause_state(sq_cause_state),
      .sq_locked_enter(sq_locked_enter),
      .sy_valid(sy_valid),
      .sy_sf(sy_tag[ZM_TAG_SF+:ZM_SF_W]),
      .sy_beat(sy_tag[ZM_TAG_BEAT+:ZM_BEAT_W]),
      .sy_rebase(sy_rebase),
      .ig_power_x(ig_power_x),
      .ig_power_y(ig_power_y),
      .ig_clip_x(ig_clip_x),
      .ig_clip_y(ig_clip_y),
      .tr_lock(tr_lock),
      .tr_slip_count(tr_slip_count),
      .tr_status(tr_status),
      .synth_freq(synth_freq),
      .ad_converged(ad_converged),
      .ad_status(ad_status),
      .ad_err(ad_err),
      .ad_centroid(ad_centroid),
      .sy_found(sy_found),
      .sy_status(sy_status),
      .sy_misses(sy_misses),
      .fo_lock(fo_lock),
      .fo_freq(fo_freq),
      .cp_lock(cp_lock),
      .cp_status(cp_status),
      .dm_sigma_x(dm_sigma_x),
      .dm_sigma_y(dm_sigma_y),
      .mo_los(mo_los),
      .mo_watchdog(mo_watchdog),
      .mo_lol(mo_lol),
      .mo_status(mo_status),
      .mo_regs(mo_regs),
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
      .cm_pend_format(cm_pend_format),
      .cm_pend_cd_bank(cm_pend_cd_bank),
      .cm_pend_taps(cm_pend_taps),
      .cm_pend_mu(cm_pend_mu),
      .cm_pend_tr_gain(cm_pend_tr_gain),
      .cm_pend_foe_gain(cm_pend_foe_gain),
      .cm_pend_nphase(cm_pend_nphase),
      .irq(irq)
  );

  zm_ctl_commit #(
      .P(P),
      .SF_W(ZM_SF_W),
      .BEAT_W(ZM_BEAT_W),
      .FLIGHT_W(ZM_FLIGHT_W)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .cm_commit_req(cm_commit_req),
      .cm_commit_sf(cm_commit_sf),
      .cm_cancel_req(cm_cancel_req),
      .cm_busy(cm_busy),
      .cm_cancel_block(cm_cancel_block),
      .adc_valid(adc_valid),
      .sy_valid(sy_valid),
      .sy_sf(sy_tag[ZM_TAG_SF+:ZM_SF_W]),
      .sy_beat(sy_tag[ZM_TAG_BEAT+:ZM_BEAT_W]),
      .sy_tok(sy_tag[ZM_TAG_TOK]),
      .mi_valid(mi_valid),
      .mi_tok(mi_tag[ZM_TAG_TOK]),
      .mi_moved(mi_tag[ZM_TAG_MOVED]),
      .dm_tok(dm_tok),
      .cm_locked(cm_locked),
      .cm_tok(cm_inject),
      .cm_accept(cm_accept),
      .cm_done(cm_done),
      .cm_defer(cm_defer),
      .cm_refuse(cm_refuse),
      .cm_armed(cm_armed),
      .cm_inflight(cm_inflight),
      .cm_flag_done(cm_flag_done),
      .cm_flag_deferred(cm_flag_deferred),
      .cm_flag_refused(cm_flag_refused),
      .cm_flag_unlocked(cm_flag_unlocked),
      .cm_flag_offbound(cm_flag_offbound),
      .cm_flag_cancelled(cm_flag_cancelled),
      .cm_target_sf(cm_target_sf),
      .cm_flight(cm_flight)
  );

  assign cm_locked = (seq_state == ZM_SEQ_LOCKED);
  assign cm_bank_lock = cm_busy;

  // Register the token and the lane shift of the beat that it marks.
  // zm_ingress joins them to that beat after its input register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_tok_q <= 1'b0;
      cm_tok_lane_q <= {ZM_LANE_W{1'b0}};
    end else begin
      cm_tok_q <= cm_inject;
      cm_tok_lane_q <= mi_shift;
    end
  end

  assign cm_tok = cm_tok_q;
  assign cm_tok_lane = {{(ZM_SB_LANE_W - ZM_LANE_W) {1'b0}}, cm_tok_lane_q};

  assign sq_slip = sy_valid && sy_tag[ZM_TAG_SLIP];

  // Frame checks and uncorrectable slips reach the sequencer through the
  // loss-of-lock causes in mo_status, so their pulses are not used here.
  assign ctl_unused = &{
    1'b0,
    pprot,
    mi_tag[ZM_TAG_W-1:ZM_TAG_MOVED+1],
    mi_tag[ZM_TAG_MOVED-1:1],
    sy_tag[ZM_TAG_W-1:ZM_TAG_BEAT+ZM_BEAT_W],
    sy_tag[ZM_TAG_SF-1:ZM_TAG_SLIP+1],
    sy_frame_ok,
    sy_frame_miss,
    cp_uncorrectable
  };

  zm_ctl_seq #(
      .P(P),
      .SEQ_W(ZM_SEQ_W),
      .CAUSE_W(ZM_CAUSE_W),
      .TO_W(ZM_SEQ_TO_W),
      .TO_COUNT(ZM_SEQ_TO_COUNT)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .sq_enable(sq_enable),
      .sq_restart(sq_restart),
      .sq_timeouts(sq_timeouts),
      .sq_fmt_16qam(sq_fmt_16qam),
      .mo_los(mo_los),
      .mo_watchdog(mo_watchdog),
      .mo_lol(mo_lol),
      .tr_lock(tr_lock),
      .ad_converged(ad_converged),
      .ad_singular(ad_singular),
      .ad_reseed_done(ad_reseed_done),
      .sy_found(sy_found),
      .sy_slip(sq_slip),
      .fo_coarse_done(fo_coarse_done),
      .fo_lock(fo_lock),
      .cp_lock(cp_lock),
      .mo_lol_miss(mo_status[ZM_MON_ST_LOL_MISS]),
      .mo_lol_slip(mo_status[ZM_MON_ST_LOL_SLIP]),
      .mo_evm_valid(mo_status[ZM_MON_ST_EVM_VALID]),
      .seq_state(seq_state),
      .seq_clear(seq_clear),
      .seq_reseed(seq_reseed),
      .sq_cause_valid(sq_cause_valid),
      .sq_cause(sq_cause),
      .sq_cause_state(sq_cause_state),
      .sq_locked_enter(sq_locked_enter)
  );


endmodule

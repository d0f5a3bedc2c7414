`verilator_config
// cdeq: overlap-save discards the first half of every inverse transform
lint_off -rule UNUSEDSIGNAL -file "*rtl/cdeq/zm_cdeq.v" -match "*cd_?_out_??'*"
// cdeq: bits 15:12 and 31:28 of a coefficient word are ignored on write
lint_off -rule UNUSEDSIGNAL -file "*rtl/cdeq/zm_cdeq_bank.v" -match "*cd_win_wdata*"
// ctl: the shared include files declare constants that ctl uses only in part
lint_off -rule UNUSEDPARAM -file "*ctl/zm_ctl*.v"
// cdeq: the shared include files declare constants that cdeq uses only in part
lint_off -rule UNUSEDPARAM -file "*cdeq/zm_cdeq*.v"
// mimo: the active tap count is odd, so its low bit does not change the tap mask
lint_off -rule UNUSEDSIGNAL -file "*rtl/mimo/zm_mimo.v" -match "*cm_pend_taps*"
// mimo: the tap mask is used only at the product stage, the earlier commit slices are not
lint_off -rule UNUSEDSIGNAL -file "*rtl/mimo/zm_mimo.v" -match "*mi_mask_slices*"
// sync and foe: the shared and unit include files declare constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*sync/zm_sync*"
lint_off -rule UNUSEDPARAM -file "*foe/zm_foe*"
// sync: the LFSR seed registers use bits 22:0
lint_off -rule UNUSEDSIGNAL -file "*sync/zm_sync.v" -match "*cfg_sync_seed_*"
// sync: the peak lane index is six bits wide for every P, only the lane bits of the build are used
lint_off -rule UNUSEDSIGNAL -file "*sync/zm_sync.v" -match "*sy_cr_lane*"
// sync: only the bound checker reads whether a kept peak has its full precision sum
lint_off -rule UNUSEDSIGNAL -file "*sync/zm_sync.v" -match "*sy_kept_sum*"
// adapt: only the adaptation lanes of the mimo output and the cpr pre-hold streams are read, all lanes when P is 16 or less
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt.v" -match "*'mi_x?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt.v" -match "*'mi_y?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt.v" -match "*'cp_pre_*"
// adapt: the active tap count is odd, so its low bit does not change the tap mask
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt.v" -match "*'cm_pend_taps'*"
// foe: the correlation sum fits 18 bits, the upper port bits are sign copies
lint_off -rule UNUSEDSIGNAL -file "*foe/zm_foe.v" -match "*sy_corr_*"
// foe: the gains are used only at the pilot update stage, the earlier commit slices are not
lint_off -rule UNUSEDSIGNAL -file "*foe/zm_foe.v" -match "*fo_gain_*"
// foe: the table index is the top ten bits of a lane phase
lint_off -rule UNUSEDSIGNAL -file "*foe/zm_foe_lane.v" -match "*'fl_phase_f1'*"
// cpr, demap and mon: the shared include files declare constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*cpr/zm_cpr*"
// cpr: test phases 0 and 128 have no mirror on the grid, so their pairs' mirror outputs go unused
lint_off -rule UNUSEDSIGNAL -file "*cpr/zm_cpr_dist.v" -match "*ds_mirror_*"
lint_off -rule UNUSEDPARAM -file "*demap/zm_demap*"
lint_off -rule UNUSEDPARAM -file "*mon/zm_mon*"
// demap: DEMAP_CTRL uses GAIN and SIGMA_SHIFT only
lint_off -rule UNUSEDSIGNAL -file "*demap/zm_demap.v" -match "*'cfg_demap_ctrl'*"
// demap: the reciprocal busy flags are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*demap/zm_demap.v" -match "*dm_rc_busy_*"
// mon: the low-power limit compares the upper half of the power readout
lint_off -rule UNUSEDSIGNAL -file "*mon/zm_mon.v" -match "*'ig_power_?'*"
// mon: MON_WATCHDOG and MON_LOL leave their upper bits unused
lint_off -rule UNUSEDSIGNAL -file "*mon/zm_mon.v" -match "*'cfg_mon_*"
// ingress and tr: the shared and unit include files declare constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*ingress/zm_ingress*"
lint_off -rule UNUSEDPARAM -file "*tr/zm_tr*"
// tr: the gains are used only at the block update, the earlier commit slices are not
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr.v" -match "*tr_gain_pipe*"
// ingress: the estimators follow the front end and ignore the sequencer restart
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress.v" -match "*'seq_clear'*"
// tr: the Horner products drop their low eight bits, and the offset bits below the fraction are not interpolated
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_farrow_lane.v" -match "*'fl_m?_s?'*"
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr.v" -match "*'tr_entry_t'*"
// tr: the preset flag of the update stage is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_loop.v" -match "*'lp_preset_u2'*"
// tr: TR_PATH holds CLOCKS in bits 9:0 only
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr.v" -match "*'cfg_tr_path'*"
// tr: the word phase is bits 29:16 of its product, which never reaches the upper bits
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_loop.v" -match "*'lp_phase_product'*"
// tr: the detector uses the first lanes of each beat only
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_ted.v" -match "*'te_comp_?'*"
// tr: the loop terms are clamped in a wide word and then fit the state width
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_loop.v" -match "*'lp_step_u2'*"
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_loop.v" -match "*'lp_f_clamped'*"
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_loop.v" -match "*'lp_gain'*"
// tr: the aid angle reads bits 29:4 of the block sums, which their range bounds
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_angle.v" -match "*'an_level'*"
lint_off -rule UNUSEDSIGNAL -file "*tr/zm_tr_angle.v" -match "*'an_err'*"
// ingress: block sums and means are kept wide, and only the bits that their range allows are read
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_pol.v" -match "*'pl_*_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_pol.v" -match "*'pl_*_mean*'*"
// ingress: the products of the block means drop their fraction bits
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_pol.v" -match "*'pl_*_bias_product'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_sample.v" -match "*'sa_gsop_shift'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_lane.v" -match "*'ln_dc_*'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_lane.v" -match "*'ln_dcr_wide'*"
// ingress: only the field bits of the configuration registers are read
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress.v" -match "*'cfg_ing_*'*"
// ingress: the busy flags are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress.v" -match "*'ig_*_busy_?'*"
// ingress: the stage flag vectors hold every stage, and only the stages that load or measure are read
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress.v" -match "*'ig_*_st'*"
// ingress: clamped and normalized values fit the narrower field that is read
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_pol.v" -match "*_clamped'*"
// ingress: sample lanes past the statistics lanes form no block-sum terms
lint_off -rule PINCONNECTEMPTY -file "*ingress/zm_ingress_pol.v" -match "*'sa_*'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_ratio.v" -match "*'rt_den_norm'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_ratio.v" -match "*'rt_num_clamp'*"
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_ratio.v" -match "*'rt_product'*"
// top: the shared include files declare constants for every unit, the top uses few of them
lint_off -rule UNUSEDPARAM -file "*rtl/zm_top.v"
// reset synchronizer: its output is the asynchronous reset of every unit by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/zm_rst_sync.v"
// mon: MON_FREQ is served by ctl from fo_freq, so mon does not read it
lint_off -rule UNUSEDSIGNAL -file "*mon/zm_mon.v" -match "*'fo_freq'*"
// sync: the seed expansion is used for its output bits, its end state is left open
lint_off -rule PINCONNECTEMPTY -file "*sync/zm_sync.v" -match "*lfsr_next*"
// mimo and adapt: the shared include files declare constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*mimo/zm_mimo*"
lint_off -rule UNUSEDPARAM -file "*adapt/zm_adapt*"
// refpow: the shared include files declare constants that it uses only in part
lint_off -rule UNUSEDPARAM -file "*common/zm_refpow*"
// adapt: lanes two samples apart share regressor samples, so the history keeps one copy of each
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt_hist.v" -match "*hs_??'*"
// adapt: only the top eight bits of each tap enter the centroid energy
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt_cent.v" -match "*ct_taps_??'*"
// adapt: the reported energy drops its four low bits, and the odd tap count makes bit 0 redundant
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt.v" -match "*ad_energy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt.v" -match "*cm_pend_taps*"
// adapt: the shared include files declare constants that the row operation controller uses only in part
lint_off -rule UNUSEDPARAM -file "*rtl/adapt/zm_adapt_ops.v"
// adapt: the tracker takes the floor of each power, so their low bits are dropped on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt_blind.v" -match "*'power'*"
// checkers: a check deeper than a few clocks looks back up to a unit latency, at a cost in simulation only
lint_off -rule TICKCOUNT -file "*_chk.sv"
lint_off -rule TICKCOUNT -file "*_sva.sv"
// checkers: a bound checker takes the whole bus of a port and checks only the bits its rule names
lint_off -rule UNUSEDSIGNAL -file "*ingress/zm_ingress_chk.sv" -match "*'ig_*_st'*"
lint_off -rule UNUSEDSIGNAL -file "*foe/zm_foe_chk.sv" -match "*'fo_freq'*"
lint_off -rule UNUSEDSIGNAL -file "*mimo/zm_mimo_token_chk.sv" -match "*'tr_sb'*"
// checkers: a token checker with its valid or token check turned off leaves that part of its reference unread
lint_off -rule UNUSEDSIGNAL -file "*common/zm_token_unit_chk.sv" -match "*'ref_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*common/zm_token_unit_chk.sv" -match "*'out_tok'*"
lint_off -rule UNUSEDSIGNAL -file "*common/zm_token_unit_chk.sv" -match "*'out_field'*"
// checkers: the DD loop bound is stated at P = 8, so other builds leave its bookkeeping unread
lint_off -rule UNUSEDSIGNAL -file "*adapt/zm_adapt_sva.sv" -match "*'ad_grad_mode'*"
lint_off -rule UNUSEDSIGNAL -file "*adapt/zm_adapt_sva.sv" -match "*'ad_cp_count_q'*"
lint_off -rule UNUSEDSIGNAL -file "*adapt/zm_adapt_sva.sv" -match "*'last_gap'*"
lint_off -rule UNUSEDSIGNAL -file "*adapt/zm_adapt_sva.sv" -match "*'stamp'*"
// checkers: the decision settling count of zm_adapt exists above P = 8 only
lint_off -rule UNUSEDSIGNAL -file "*adapt/zm_adapt_sva.sv" -match "*'ad_conv*'*"
// adapt: up to P = 8 the rotation loop has no rate path, so its write and clear inputs and its zero rate sums go unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/zm_adapt_rot.v" -match "*'rt_rate_*"

+incdir+../include
zm_cpr_prefix.v
zm_cpr_argmin.v
zm_cpr_quarter.v
zm_cpr_dist_lane.v
zm_cpr_dist_pair.v
zm_cpr_dist.v
zm_cpr_window_phase.v
zm_cpr_window.v
zm_cpr_unwrap.v
zm_cpr_hold.v
zm_cpr_score.v
zm_cpr.v

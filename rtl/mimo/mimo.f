+incdir+../include
zm_mimo_recode.v
zm_mimo_dot.v
zm_mimo_mat.v
zm_mimo_sum.v
zm_mimo_lane.v
zm_mimo_align.v
zm_mimo.v

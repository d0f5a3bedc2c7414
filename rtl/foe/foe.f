+incdir+../include
+incdir+.
zm_foe_sum.v
zm_foe_quarter.v
zm_foe_atan.v
zm_foe_trn_lane.v
zm_foe_trn.v
zm_foe_lane.v
zm_foe.v

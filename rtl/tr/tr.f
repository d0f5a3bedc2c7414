+incdir+../include
+incdir+.
zm_tr_farrow_lane.v
zm_tr_farrow.v
zm_tr_ted.v
zm_tr_angle.v
zm_tr_aid.v
zm_tr_loop.v
zm_tr.v

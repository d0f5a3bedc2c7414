+incdir+../include
+incdir+.
zm_sync_sum.v
zm_sync_lane.v
zm_sync_peak.v
zm_sync_exact.v
zm_sync_corr.v
zm_sync_check.v
zm_sync.v

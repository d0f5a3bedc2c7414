+incdir+../include
+incdir+.
zm_ingress_stat.v
zm_ingress_ratio.v
zm_ingress_lane.v
zm_ingress_sample.v
zm_ingress_pol.v
zm_ingress.v

+incdir+include
-F common/common.f
-F ctl/ctl.f
-F ingress/ingress.f
-F cdeq/cdeq.f
-F tr/tr.f
-F mimo/mimo.f
-F adapt/adapt.f
-F sync/sync.f
-F foe/foe.f
-F cpr/cpr.f
-F demap/demap.f
-F mon/mon.f
zm_top.v

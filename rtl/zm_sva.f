-F common/sva.f
-F ctl/sva.f
-F ingress/sva.f
-F cdeq/sva.f
-F tr/sva.f
-F mimo/sva.f
-F adapt/sva.f
-F sync/sva.f
-F foe/sva.f
-F cpr/sva.f
-F demap/sva.f
-F mon/sva.f
zm_token_chk.sv

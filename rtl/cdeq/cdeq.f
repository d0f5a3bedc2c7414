+incdir+../include
zm_cdeq.v

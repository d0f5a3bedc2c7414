+incdir+../include
zm_sync.v
